"""Scoreboard of the coefficient stream: every beat against the reference
model's expected beats, tile by tile, with the first mismatches reported
field by field and an end-of-test check for missing or extra beats.
"""

from dataclasses import dataclass, field

from cocotb.triggers import Event

from arbor_dwt.model.dwt_model import abort_marker

BEAT_FIELDS = ("data", "lanes", "level", "band", "row", "col", "last", "abort")

# Kinds of expected tile streams.
FULL = "full"  # the whole expected stream, ending with coef_last
MARKER = "marker"  # a discarded tile: the abort marker is its only beat
ABORTED = "aborted"  # a prefix of the expected stream, then the marker
CUT_BY_RESET = "reset"  # a prefix of the expected stream, ended by rst_n


def normalize(beat):
    """Plain-int field tuple of a model or decoded Beat."""
    return (
        tuple(int(value) for value in beat.data),
        int(beat.lanes),
        int(beat.level),
        int(beat.band),
        int(beat.row),
        int(beat.col),
        int(beat.last),
        int(beat.abort),
    )


def describe(values):
    return "(" + ", ".join(f"{name}={value}" for name, value in zip(BEAT_FIELDS, values, strict=True)) + ")"


@dataclass
class ExpectedTile:
    kind: str
    label: str
    beats: list
    received: int = 0
    closed: bool = False
    errors: list = field(default_factory=list)


class Scoreboard:
    def __init__(self, log, max_report=10):
        self.log = log
        self.max_report = max_report
        self.tiles = []
        self.current = 0  # index of the tile the next beat belongs to
        self.errors = []
        self.beat_count = 0
        self.marker = normalize(abort_marker())
        self._done = Event()
        self._done.set()

    # Expectations ---------------------------------------------------------------
    def expect(self, kind, beats, label):
        self.tiles.append(ExpectedTile(kind, label, [normalize(beat) for beat in beats]))
        self._done.clear()

    def expect_tile(self, beats, label):
        self.expect(FULL, beats, label)

    def expect_marker(self, label):
        self.expect(MARKER, [], label)

    def expect_aborted(self, beats, label):
        self.expect(ABORTED, beats, label)

    def close_at_reset(self, label):
        """rst_n cut the open tile: what arrived must be a prefix; drop later expectations."""
        for tile in self.tiles[self.current :]:
            if tile.received:
                tile.kind = CUT_BY_RESET
                tile.closed = True
                self.current += 1
            else:
                break
        if self.current < len(self.tiles):
            dropped = [tile.label for tile in self.tiles[self.current :]]
            self.log.info(f"{label}: expectations dropped at reset: {dropped}")
            del self.tiles[self.current :]
        self._update_done()

    @property
    def pending(self):
        return [tile for tile in self.tiles if not tile.closed]

    async def wait_done(self):
        await self._done.wait()

    def _update_done(self):
        if all(tile.closed for tile in self.tiles):
            self._done.set()
        else:
            self._done.clear()

    # Checking -------------------------------------------------------------------
    def _mismatch(self, tile, message):
        text = f"tile '{tile.label}' ({tile.kind}): {message}"
        tile.errors.append(text)
        self.errors.append(text)
        if len(self.errors) <= self.max_report:
            self.log.error(text)

    def on_beat(self, beat, cycle):
        self.beat_count += 1
        got = normalize(beat)
        if self.current >= len(self.tiles):
            text = f"unexpected beat at cycle {cycle} (no tile expected): {describe(got)}"
            self.errors.append(text)
            if len(self.errors) <= self.max_report:
                self.log.error(text)
            return
        tile = self.tiles[self.current]
        position = tile.received
        tile.received += 1
        is_marker = bool(got[7])
        ends_tile = bool(got[6]) or is_marker

        if tile.kind == MARKER:
            expected = self.marker
        elif tile.kind == ABORTED and is_marker:
            expected = self.marker
        elif position < len(tile.beats):
            expected = tile.beats[position]
        else:
            expected = None

        if expected is None:
            self._mismatch(
                tile, f"beat {position} at cycle {cycle} beyond the {len(tile.beats)} expected: {describe(got)}"
            )
        elif got != expected:
            differing = [name for name, exp, act in zip(BEAT_FIELDS, expected, got, strict=True) if exp != act]
            self._mismatch(
                tile,
                f"beat {position} at cycle {cycle}: fields {', '.join(differing)} differ\n"
                f"    expected {describe(expected)}\n"
                f"    got      {describe(got)}",
            )

        if ends_tile:
            if tile.kind == FULL and tile.received != len(tile.beats):
                self._mismatch(tile, f"ended after {tile.received} beats, expected {len(tile.beats)}")
            if tile.kind == ABORTED and not is_marker:
                self._mismatch(tile, "completed without the abort marker")
            if tile.kind == MARKER and tile.received != 1:
                self._mismatch(tile, f"{tile.received} beats instead of the marker alone")
            tile.closed = True
            self.current += 1
            self._update_done()

    def summary(self):
        lines = [f"{self.beat_count} beats received, {len(self.errors)} mismatches"]
        for tile in self.tiles:
            state = "closed" if tile.closed else "OPEN"
            expected = "marker" if tile.kind == MARKER else f"{len(tile.beats)}"
            lines.append(f"  {tile.label}: {tile.kind}, {tile.received} of {expected} beats, {state}")
        return "\n".join(lines)

    def check(self):
        """End of test: every expected tile complete, no mismatch, nothing extra."""
        problems = list(self.errors)
        for tile in self.tiles:
            if not tile.closed:
                problems.append(f"tile '{tile.label}' ({tile.kind}): missing beats, {tile.received} received")
        if problems:
            shown = "\n".join(problems[: self.max_report])
            raise AssertionError(
                f"scoreboard: {len(problems)} problems, first ones:\n{shown}\n{self.summary()}"
            )
