"""Scoreboard of the pixel stream: every pixel and marker against the expected
stream of each tile, tile by tile, with the first mismatches reported lane by
lane and an end-of-test check for missing or extra pixels.

An expected pixel is (data, last, abort): data the three raw lane codes of
pix_data, last and abort the flags. The kinds of expected tile:

FULL     the whole tile, pix_last on its final pixel, no marker
MARKER   a tile discarded before its passes: the marker alone
ABORTED  an ABORT during the passes: a prefix of the tile's stream in whole
         pairs (possibly empty, never with pix_last), then the marker; with
         allow_whole the whole tile with pix_last may come before the marker
CUT      a tile cut by reset: what arrived must be a prefix
"""

from dataclasses import dataclass, field

from arbor_dwt.tb.scoreboard import CUT_BY_RESET
from arbor_dwt.tb.scoreboard import Scoreboard as StreamScoreboard

FULL = "full"
MARKER = "marker"
ABORTED = "aborted"
CUT = CUT_BY_RESET

MARKER_PIXEL = ((0, 0, 0), 1, 1)


def pixel_entry(transfer):
    return (tuple(int(code) for code in transfer.data), int(transfer.last), int(transfer.abort))


def describe(entry):
    data, last, abort = entry
    return f"(data={list(data)}, last={last}, abort={abort})"


@dataclass
class ExpectedTile:
    kind: str
    label: str
    pixels: list
    allow_whole: bool = False
    width: int = 1  # tile width, for the row and column of a report
    received: int = 0
    body: int = 0  # pixels before the marker
    saw_last: bool = False
    closed: bool = False
    first_cycle: int = None
    last_cycle: int = None
    errors: list = field(default_factory=list)


class Scoreboard(StreamScoreboard):
    """arbor-dwt's stream scoreboard (tile bookkeeping, reset cut, done
    event) on the pixel stream: the expectations and the per-pixel checks
    are this block's."""

    def __init__(self, log, max_report=10):
        super().__init__(log, max_report)
        self.pixel_count = 0

    # Expectations -------------------------------------------------------------
    def expect(self, kind, pixels, label, allow_whole=False, width=1):
        tile = ExpectedTile(kind, label, [tuple(entry) for entry in pixels], allow_whole, width)
        self.tiles.append(tile)
        self._done.clear()
        return tile

    def expect_tile(self, pixels, label, width=1):
        return self.expect(FULL, pixels, label, width=width)

    def expect_marker(self, label):
        return self.expect(MARKER, [], label)

    def expect_aborted(self, pixels, label, allow_whole=False, width=1):
        return self.expect(ABORTED, pixels, label, allow_whole, width)

    def tile(self, label):
        """The expected tile of that label (None once a reset dropped it)."""
        return next((tile for tile in self.tiles if tile.label == label), None)

    # Checking -------------------------------------------------------------------
    def _error(self, text):
        self.errors.append(text)
        if len(self.errors) <= self.max_report:
            self.log.error(text)

    def _compare(self, tile, position, got, cycle):
        if position >= len(tile.pixels):
            self._mismatch(tile, f"pixel {position} at cycle {cycle} beyond the {len(tile.pixels)} expected: {describe(got)}")
            return
        expected = tile.pixels[position]
        if got != expected:
            lanes = [lane for lane in range(3) if got[0][lane] != expected[0][lane]]
            self._mismatch(
                tile,
                f"pixel {position} (row {position // tile.width}, column {position % tile.width}) at cycle {cycle}: "
                f"lanes {lanes} / flags differ\n    expected {describe(expected)}\n    got      {describe(got)}",
            )

    def on_pixel(self, transfer):
        self.pixel_count += 1
        got = pixel_entry(transfer)
        cycle = transfer.cycle
        if self.current >= len(self.tiles):
            self._error(f"unexpected pixel at cycle {cycle} (no tile expected): {describe(got)}")
            return
        tile = self.tiles[self.current]
        if tile.first_cycle is None:
            tile.first_cycle = cycle
        tile.last_cycle = cycle
        position = tile.received
        tile.received += 1
        _, last, abort = got
        if abort:
            if got != MARKER_PIXEL:
                self._mismatch(tile, f"marker at cycle {cycle} is not (zero data, last, abort): {describe(got)}")
            if tile.kind == FULL:
                self._mismatch(tile, f"marker at cycle {cycle} after {position} pixels of a tile that should complete")
            elif tile.kind == ABORTED:
                if position % 2:
                    self._mismatch(tile, f"marker after {position} pixels, not a whole number of pairs")
                if tile.saw_last and not tile.allow_whole:
                    self._mismatch(tile, "the whole tile came before the marker")
            elif tile.kind == MARKER and position:
                self._mismatch(tile, f"{position} pixels before the marker of a discarded tile")
            tile.body = position
            self._close(tile)
            return
        if tile.kind == MARKER:
            self._mismatch(tile, f"pixel at cycle {cycle} where only the marker was expected: {describe(got)}")
            return
        if tile.saw_last:
            self._mismatch(tile, f"pixel {position} at cycle {cycle} after pix_last; only the marker may follow")
            return
        self._compare(tile, position, got, cycle)
        if last:
            tile.saw_last = True
            tile.body = position + 1
            if position + 1 != len(tile.pixels):
                self._mismatch(tile, f"pix_last on pixel {position}, expected on pixel {len(tile.pixels) - 1}")
            if tile.kind == FULL:
                self._close(tile)
            elif tile.kind == ABORTED and not tile.allow_whole:
                self._mismatch(tile, "pix_last of an aborted tile that may only send a prefix")

    def _close(self, tile):
        tile.closed = True
        self.current += 1
        self._update_done()

    def summary(self):
        lines = [f"{self.pixel_count} pixels received, {len(self.errors)} mismatches"]
        for tile in self.tiles:
            state = "closed" if tile.closed else "OPEN"
            lines.append(f"  {tile.label}: {tile.kind}, {tile.received} of {len(tile.pixels)} pixels, {state}")
        return "\n".join(lines)

    def check(self):
        """End of test: every expected tile complete, no mismatch, nothing extra."""
        problems = list(self.errors)
        for tile in self.tiles:
            if not tile.closed:
                problems.append(f"tile '{tile.label}' ({tile.kind}): open, {tile.received} pixels received")
        if problems:
            shown = "\n".join(problems[: self.max_report])
            raise AssertionError(f"scoreboard: {len(problems)} problems, first ones:\n{shown}\n{self.summary()}")
