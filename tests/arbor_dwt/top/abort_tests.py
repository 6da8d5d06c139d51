"""Top-level cocotb tests of arbor-dwt's ABORT command: with no tile in flight,
during LOAD and on its last pixels, in every pass phase, swept over the end of
the load, over the last read of the first column pass and over the last read
of a tile.
"""

import cocotb

from arbor_dwt.model import dwt_model
from arbor_dwt.model.dwt_model import TileConfig, abort_marker
from arbor_dwt.tb.apb_regs import (
    CMD_ABORT,
    PHASE_COL,
    PHASE_DISCARD,
    PHASE_DRAIN,
    PHASE_LOAD,
    PHASE_MARK,
    PHASE_NAMES,
    PHASE_ROW,
    REG_CMD,
    STICKY_ABORT_DONE,
    STICKY_TILE_DONE,
)
from arbor_dwt.tb.pixels import tile_segment
from arbor_dwt.tb.scoreboard import normalize
from arbor_dwt.top.common import (
    PhaseTrace,
    check_counts,
    describe_phase,
    entered,
    expected_tile,
    final_beat_after,
    image,
    place_held_pixel_and_writes,
    start_env,
    tile_cycles,
    wait_beats_of,
    wait_closed,
    wait_for_phase,
    wait_pixels,
    wait_until,
    write_now,
    write_on_held_pixel,
)

# ---------------------------------------------------------------------------
# ABORT in LOAD and in the passes
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_abort_in_load(dut):
    """ABORT with no tile in flight has no effect; ABORT during LOAD discards
    the tile (marker only, the rest dropped through pix_last), also with the
    command pulse on the last pixel, just after it, or on the pixel before it."""
    cfg = TileConfig(32, 32, 2)
    total = cfg.width * cfg.height
    env = await start_env(dut, 12 * tile_cycles(cfg, 2) + 20000)

    await env.regs.cmd_abort()  # IDLE
    await env.cycles(10)
    await env.begin(cfg)
    await env.regs.wait_phase(lambda status: status.phase == PHASE_LOAD)
    await env.regs.cmd_abort()  # LOAD before the first pixel
    await env.cycles(10)
    status = await env.regs.read_status()
    assert status.phase == PHASE_LOAD, f"ABORT before the first pixel left LOAD ({status})"

    plain = env.tile(image(env, "noise", cfg, seed=101), cfg, "after ABORT with nothing in flight")
    mid_pixels = image(env, "noise", cfg, seed=102)
    env.expected(mid_pixels, cfg)
    mid = tile_segment(mid_pixels, env.pix_w, "ABORT mid-load", gap_prob=0.5, seed=7)
    env.scoreboard.expect_marker(mid.label)
    after_mid = env.tile(image(env, "ramp_h", cfg, seed=103), cfg, "after mid-load ABORT")
    segments = [plain, mid, after_mid]
    # The command pulses one cycle after its access phase: in the cycle of the
    # last pixel (access one cycle before it), in the cycle after the last
    # pixel (access on its edge), and in the cycle of the next-to-last pixel
    # (the last two pixels held back, access one cycle before the first).
    edge_cases = [
        ("pulse with the last pixel", 1, 1),
        ("pulse after the last pixel", 1, 0),
        ("pulse with the pixel before last", 2, 1),
    ]
    edge_segments = []
    for index, (label, hold, offset) in enumerate(edge_cases):
        held_pixels = image(env, "noise", cfg, seed=110 + index)
        env.expected(held_pixels, cfg)
        held = tile_segment(held_pixels, env.pix_w, label, hold_tail=hold)
        env.scoreboard.expect_marker(label)
        good = env.tile(image(env, "checker_4", cfg, seed=120 + index), cfg, f"after {label}")
        segments += [held, good]
        edge_segments.append((held, offset))
    env.source.start(segments)

    await wait_closed(env, plain.label)
    await wait_pixels(env, total + 300)
    await env.regs.cmd_abort()
    await env.regs.wait_phase(lambda status: status.phase == PHASE_DISCARD)
    await env.regs.cmd_abort()  # DISCARD: no tile in flight, no second marker
    await wait_closed(env, mid.label)
    await env.check_sticky(STICKY_TILE_DONE | STICKY_ABORT_DONE, "mid-load ABORT")
    await wait_closed(env, after_mid.label)
    await check_counts(env, 2, 1, "mid-load ABORT")

    for held, offset in edge_segments:
        await write_on_held_pixel(env, held, REG_CMD, CMD_ABORT, pixel_offset=offset)
        await wait_closed(env, held.label)
        await wait_closed(env, f"after {held.label}")
        await env.check_sticky(STICKY_TILE_DONE | STICKY_ABORT_DONE, held.label)
    await env.finish()
    await check_counts(env, 2 + len(edge_cases), 1 + len(edge_cases), "ABORT in LOAD")


@cocotb.test()
async def test_abort_in_passes(dut):
    """ABORT in ROW, COL and both kinds of DRAIN (with and without backpressure),
    each written as the sequencer's phase trace shows the wanted phase and
    checked on the trace to pulse in it: the beats before the marker are a
    prefix of the expected stream, every one checked by the scoreboard, then
    the marker; their number is the model's (dwt_model.aborted_prefix_range):
    exact in COL and DRAIN (none in and after COL(1), all of level 1 in COL(2)
    and in the DRAIN after ROW(1)), and in ROW(1) from the beats out at the
    pulse plus those certainly in flight to the beats out a cycle later plus
    the 32 credits; a pending UPDATE applies at the boundary after it; the
    next tile is correct."""
    cfg = TileConfig(32, 32, 3)
    changed = TileConfig(32, 16, 2, rct=False, signed=True)
    env = await start_env(dut, 12 * tile_cycles(cfg, 2) + 30000)
    trace = PhaseTrace(env)
    await env.begin(cfg)

    # (label, set of the tile, set of the tile after it, phase wanted at the
    # ABORT pulse, its level, the phase it is entered from (any when None),
    # beats of the tile to wait for, coef_ready low before the ABORT)
    scenarios = [
        # Each level is a column pass (no beats) then a row pass (the beats).
        ("ABORT in COL(1), UPDATE pending", cfg, changed, PHASE_COL, 1, None, 0, False),
        ("ABORT in ROW(1) after 40 beats", changed, changed, PHASE_ROW, 1, None, 40, False),
        ("ABORT in the DRAIN after COL(1)", changed, cfg, PHASE_DRAIN, 1, PHASE_COL, 0, False),
        ("ABORT in COL(2)", cfg, cfg, PHASE_COL, 2, None, 0, False),
        ("ABORT in ROW(1), coef_ready low", cfg, cfg, PHASE_ROW, 1, None, 20, True),
        ("ABORT in the DRAIN after ROW(1)", cfg, cfg, PHASE_DRAIN, 1, PHASE_ROW, 100, False),
    ]
    segments = []
    for index, (label, tile_cfg, next_cfg, *_) in enumerate(scenarios):
        pixels = image(env, "noise", tile_cfg, seed=130 + index)
        segments.append(tile_segment(pixels, env.pix_w, label))
        env.scoreboard.expect_aborted(env.expected(pixels, tile_cfg), label)
        segments.append(env.tile(image(env, "ramp_d", next_cfg, seed=140 + index), next_cfg, f"after {label}"))
    env.source.start(segments)

    for index, (label, tile_cfg, next_cfg, phase, level, after, beats, stalled) in enumerate(scenarios):
        aborted = env.scoreboard.tiles[2 * index]
        # Every tile before this one has closed: the beats from here on are this tile's.
        first_beat = len(env.monitor.beats)
        taken = sum(len(segment.words) for segment in segments[: 2 * index + 1])
        await wait_pixels(env, taken)
        if next_cfg != tile_cfg:
            await env.regs.write_shadow(next_cfg)
            await env.regs.cmd_update()
        if beats:
            await wait_beats_of(env, label, beats)
        if stalled:
            # Long enough for the reads to spend the free credits: with credits
            # a row-pass read goes out in every read slot and takes at least one
            # beat (word 0 of a row none), so the 32 credits are spent within
            # about 70 cycles; then fewer than BEATS_PER_READ_MAX are free and
            # the reads wait (READY_STALLED of aborted_prefix_range).
            env.sink.hold_low()
            await env.cycles(100)
        await wait_for_phase(env, entered(phase, level, after), label)
        access_cycle = await write_now(env, REG_CMD, CMD_ABORT)
        # The command pulses in the cycle after its access phase.
        pulse_cycle = access_cycle + 1
        await env.cycles(2)
        pulse_phase, pulse_level = trace.at(pulse_cycle)
        entered_from = trace.phase_before(pulse_cycle)
        wanted = describe_phase(phase, level) + ("" if after is None else f" after {PHASE_NAMES[after]}")
        got = describe_phase(pulse_phase, pulse_level) + (
            "" if entered_from is None else f" after {PHASE_NAMES[entered_from]}"
        )
        assert (pulse_phase, pulse_level) == (phase, level) and after in (None, entered_from), (
            f"{label}: ABORT pulsed in cycle {pulse_cycle} in {got}, wanted {wanted}"
        )
        env.log.info(f"{label}: ABORT pulsed in {got}, {aborted.received} beats out")
        if stalled:
            await env.cycles(300)
            env.sink.always_ready()
        await wait_closed(env, label)
        # The scoreboard has checked every beat before the marker against the
        # expected stream (an ABORTED tile: a prefix, then the marker); here
        # the prefix's length against the specification's.
        tile_beats = env.monitor.beats[first_beat:]
        prefix = aborted.received - 1
        assert tile_beats[-1][1].abort and len(tile_beats) == prefix + 1, f"{label}: bench lost the tile's beats"
        out_by_pulse = sum(1 for cycle, _ in tile_beats[:-1] if cycle <= pulse_cycle)
        out_by_next = sum(1 for cycle, _ in tile_beats[:-1] if cycle <= pulse_cycle + 1)
        ready = dwt_model.READY_STALLED if stalled else dwt_model.READY_HIGH
        fewest, most = dwt_model.aborted_prefix_range(
            tile_cfg, phase, level, entered_from, out_by_pulse, out_by_next, ready
        )
        env.log.info(
            f"{label}: {prefix} beats before the marker, {out_by_pulse} out by the pulse, "
            f"{out_by_next} a cycle later (specification: {fewest} .. {most})"
        )
        assert fewest <= prefix <= most, (
            f"{label}: {prefix} beats before the marker, the specification allows {fewest} .. {most} "
            f"({out_by_pulse} beats out by the ABORT pulse, {out_by_next} one cycle later, {ready})"
        )
        await wait_closed(env, f"after {label}")
        await env.check_active(next_cfg, f"tile after {label}")
        await env.check_sticky(STICKY_TILE_DONE | STICKY_ABORT_DONE, label)
    await env.finish()
    await check_counts(env, len(scenarios), len(scenarios), "ABORT in the passes")


# ---------------------------------------------------------------------------
# ABORT on the cycle of an internal event
# ---------------------------------------------------------------------------
#
# The end of a tile's load and its last read cannot be seen at the ports.
# Each test below therefore sweeps the command's access phase over cycles that
# surely contain the event, one tile per cycle offset, every swept tile with
# the timing of a reference tile (see SWEEP_PIXEL_PARITY).

# The access phase of the ABORT write, in cycles after the transfer of the
# tile's last pixel: the command pulses one cycle after it, and the load ends
# when the ingest has written the last pixel's word.
LOAD_DONE_SWEEP = range(0, 13)
TAKEN_IN_LOAD = "LOAD"
TAKEN_IN_PASSES = "passes"


@cocotb.test()
async def test_abort_on_load_done(dut):
    """ABORT swept over the end of a tile's load, one tile per offset from the
    last pixel to 12 cycles after it: either the ABORT is taken in LOAD (phases
    LOAD, MARK; the marker is the tile's only beat) or the passes have begun
    (LOAD, COL, DRAIN, MARK; the ABORT fell in COL(1) or the DRAIN after it,
    which make no beat: again the marker alone, dwt_model.aborted_prefix_range).
    Every offset counts one marker and sets ABORT_DONE, the good tile after it
    is bit-exact, and the sweep shows both outcomes."""
    cfg = TileConfig(16, 16, 2)
    env = await start_env(dut, 2 * len(LOAD_DONE_SWEEP) * tile_cycles(cfg) + 20000)
    trace = PhaseTrace(env)
    await env.begin(cfg)
    runs = []
    segments = []
    for offset in LOAD_DONE_SWEEP:
        label = f"ABORT {offset} cycles after the last pixel"
        pixels = image(env, "noise", cfg, seed=300 + offset)
        swept = tile_segment(pixels, env.pix_w, label, hold_tail=1)
        env.scoreboard.expect_aborted(env.expected(pixels, cfg), label)
        kind = "ramp_d" if offset % 2 else "checker_4"
        good = env.tile(image(env, kind, cfg, seed=320 + offset), cfg, f"after {label}")
        segments += [swept, good]
        runs.append((offset, swept, good))
    env.source.start(segments)

    outcomes = {}
    for index, (offset, swept, good) in enumerate(runs):
        pixel_cycle, (access_cycle,) = await place_held_pixel_and_writes(
            env, swept, [(offset, [(REG_CMD, CMD_ABORT)])]
        )
        assert access_cycle - pixel_cycle == offset, (
            f"bench: ABORT access in cycle {access_cycle}, last pixel in {pixel_cycle}, wanted offset {offset}"
        )
        await wait_closed(env, swept.label)
        tile = expected_tile(env, swept.label)
        marker_cycle = next(cycle for cycle, beat in env.monitor.beats if cycle > pixel_cycle and beat.abort)
        phases = trace.runs(pixel_cycle, marker_cycle)
        assert PHASE_MARK in phases, f"{swept.label}: marker without MARK phase ({phases})"
        to_mark = phases[: phases.index(PHASE_MARK) + 1]
        names = ", ".join(PHASE_NAMES[phase] for phase in to_mark)
        if to_mark == [PHASE_LOAD, PHASE_MARK]:
            taken = TAKEN_IN_LOAD
            assert tile.received == 1, (
                f"{swept.label}: ABORT taken in LOAD, yet {tile.received - 1} beats before the marker"
            )
        elif to_mark == [PHASE_LOAD, PHASE_COL, PHASE_DRAIN, PHASE_MARK]:
            taken = TAKEN_IN_PASSES
            # The ABORT pulsed in COL(1) or in the DRAIN after it: the column
            # pass makes no beat, so the marker is the tile's only beat.
            fewest, most = dwt_model.aborted_prefix_range(cfg, PHASE_COL, 1)
            assert (fewest, most) == dwt_model.aborted_prefix_range(
                cfg, PHASE_DRAIN, 1, entered_from=PHASE_COL
            )
            assert fewest <= tile.received - 1 <= most, (
                f"{swept.label}: ABORT taken in the first column pass, yet {tile.received - 1} beats before "
                f"the marker, expected {fewest} .. {most}"
            )
        else:
            raise AssertionError(
                f"{swept.label}: phases {names} from the last pixel to the marker; the tile FSM allows "
                f"LOAD, MARK (ABORT in LOAD) or LOAD, COL, DRAIN, MARK (ABORT in the first column pass)"
            )
        outcomes[offset] = taken
        env.log.info(
            f"{swept.label}: taken in {taken} (phases {names}), {tile.received - 1} beats before the marker "
            f"{marker_cycle - access_cycle} cycles after the access phase"
        )
        await wait_closed(env, good.label)
        await env.check_sticky(STICKY_TILE_DONE | STICKY_ABORT_DONE, swept.label)
        await check_counts(env, index + 1, index + 1, swept.label)
    await env.finish()
    summary = ", ".join(f"{offset}: {taken}" for offset, taken in outcomes.items())
    env.log.info(f"ABORT offset after the last pixel -> taken in: {summary}")
    assert TAKEN_IN_LOAD in outcomes.values() and TAKEN_IN_PASSES in outcomes.values(), (
        f"the sweep did not cross the end of the load: {outcomes}"
    )


# The access phase of the ABORT write, in cycles from the transfer of the
# reference tile's final beat.
AFTER_LAST_READ_SWEEP = range(-30, 1)
OUTCOME_PREFIX = "a prefix, then the marker"
OUTCOME_WHOLE_AND_MARKER = "the whole tile, then the marker"
OUTCOME_WHOLE = "the whole tile, no marker"
# The order in which the outcomes follow one another as the ABORT comes later.
OUTCOME_ORDER = (OUTCOME_PREFIX, OUTCOME_WHOLE_AND_MARKER, OUTCOME_WHOLE)
# Cycles waited after a tile's final beat for a marker that may follow it.
MARKER_SETTLE_CYCLES = 100


class BeatCapture:
    """Keeps the beats of a swept tile from the scoreboard while capturing: its
    legal outcomes differ in how the stream ends, which the scoreboard's kinds
    fix in advance. Other beats go to the scoreboard as before."""

    def __init__(self, env):
        self.forward = env.scoreboard.on_beat
        listeners = env.monitor.beat_listeners
        listeners[listeners.index(self.forward)] = self.on_beat
        self.capturing = False
        self.beats = []

    def start(self):
        self.capturing = True
        self.beats = []

    def stop(self):
        self.capturing = False
        return self.beats

    def on_beat(self, beat, cycle):
        if self.capturing:
            self.beats.append((cycle, beat))
        else:
            self.forward(beat, cycle)


async def reference_tile(env, cfg, seed):
    """A good tile whose last pixel is held for the sweeps' timing: sent, its
    last pixel placed, its beats closed. Returns the tile and the cycle of its
    last pixel."""
    reference = env.tile(image(env, "noise", cfg, seed=seed), cfg, "reference", hold_tail=1)
    env.source.start([reference])
    pixel_cycle, _ = await place_held_pixel_and_writes(env, reference, [])
    await wait_closed(env, reference.label)
    return reference, pixel_cycle


def classify_aborted_stream(beats, expected, label):
    """Outcome and prefix length of one swept tile's beats; fails on an illegal stream."""
    got = [normalize(beat) for _, beat in beats]
    want = [normalize(beat) for beat in expected]
    marker = normalize(abort_marker())
    with_marker = bool(got) and got[-1] == marker
    body = got[:-1] if with_marker else got
    for position, values in enumerate(body):
        assert position < len(want), f"{label}: beat {position} beyond the {len(want)} of the tile"
        assert values == want[position], (
            f"{label}: beat {position} is not the expected one\n    expected {want[position]}\n    got      {values}"
        )
    if with_marker:
        return (OUTCOME_WHOLE_AND_MARKER if len(body) == len(want) else OUTCOME_PREFIX), len(body)
    assert len(body) == len(want), f"{label}: {len(body)} of {len(want)} beats and no marker"
    return OUTCOME_WHOLE, len(body)


@cocotb.test()
async def test_abort_after_last_read(dut):
    """ABORT swept over the last 30 cycles before the final beat of a tile leaves
    (measured on a reference tile of the same timing, coef_ready high). Every
    outcome is legal: a prefix then the marker, the whole tile with coef_last
    then the marker (ABORT after the last read, before the final beat enters the
    FIFO), or, once the final beat is in the FIFO, the whole tile and no marker;
    the outcomes follow in that order, TILE_CNT and ABORT_CNT count each, and
    the whole-tile-then-marker outcome occurs."""
    cfg = TileConfig(16, 16, 2)
    env = await start_env(dut, (2 * len(AFTER_LAST_READ_SWEEP) + 1) * tile_cycles(cfg) + 40000)
    capture = BeatCapture(env)
    await env.begin(cfg)

    reference, pixel_cycle = await reference_tile(env, cfg, seed=400)
    latency = final_beat_after(env, pixel_cycle) - pixel_cycle
    env.log.info(f"reference: final beat {latency} cycles after the last pixel")
    await env.check_sticky(STICKY_TILE_DONE, reference.label)
    tiles, aborts = 1, 0

    results = []
    for index, offset in enumerate(AFTER_LAST_READ_SWEEP):
        label = f"ABORT {offset:+d} cycles from the final beat"
        pixels = image(env, "noise", cfg, seed=401 + index)
        expected = env.expected(pixels, cfg)
        swept = tile_segment(pixels, env.pix_w, label, hold_tail=1)
        capture.start()
        env.source.start([swept])
        pixel_cycle, (access_cycle,) = await place_held_pixel_and_writes(
            env, swept, [(latency + offset, [(REG_CMD, CMD_ABORT)])]
        )
        assert access_cycle - (pixel_cycle + latency) == offset, f"bench: ABORT access in cycle {access_cycle}"
        await wait_until(
            env, lambda: any(beat.last for _, beat in capture.beats), tile_cycles(cfg), f"end of '{label}'"
        )
        await env.cycles(MARKER_SETTLE_CYCLES)
        beats = capture.stop()
        outcome, prefix = classify_aborted_stream(beats, expected, label)
        whole = outcome != OUTCOME_PREFIX
        marker = outcome != OUTCOME_WHOLE
        if whole:
            final_cycle = next(cycle for cycle, beat in beats if beat.last and not beat.abort)
            # The command pulses the cycle after its access phase: after a final
            # beat that has left, no tile is in flight and ABORT has no effect.
            assert access_cycle < final_cycle or outcome == OUTCOME_WHOLE, (
                f"{label}: ABORT pulsed after the final beat transferred (cycle {final_cycle}), yet {outcome}"
            )
            timing = f", final beat in cycle {final_cycle - pixel_cycle - latency:+d} of the reference timing"
        else:
            timing = ""
        env.log.info(f"{label}: {outcome}, {prefix} beats before the marker or the end{timing}")
        results.append((offset, outcome, prefix))
        tiles += int(whole)
        aborts += int(marker)
        sticky = (STICKY_TILE_DONE if whole else 0) | (STICKY_ABORT_DONE if marker else 0)
        await env.check_sticky(sticky, f"{label}: {outcome}")
        await check_counts(env, tiles, aborts, f"{label}: {outcome}")

        good = env.tile(image(env, "ramp_d", cfg, seed=460 + index), cfg, f"after {label}")
        env.source.start([good])
        await wait_closed(env, good.label)
        tiles += 1
        await env.check_sticky(STICKY_TILE_DONE, good.label)
    await env.finish()
    await check_counts(env, tiles, aborts, "end of the sweep")

    summary = "; ".join(f"{offset:+d}: {outcome} ({prefix})" for offset, outcome, prefix in results)
    env.log.info(f"ABORT offset -> outcome (beats before the marker or the end): {summary}")
    ranks = [OUTCOME_ORDER.index(outcome) for _, outcome, _ in results]
    prefixes = [prefix for _, outcome, prefix in results if outcome == OUTCOME_PREFIX]
    assert ranks == sorted(ranks) and prefixes == sorted(prefixes), (
        f"a later ABORT gave an earlier outcome (the tiles have the same timing): {results}"
    )
    assert OUTCOME_WHOLE_AND_MARKER in [outcome for _, outcome, _ in results], (
        f"no ABORT fell after the last read and before the final beat entered the FIFO: {results}"
    )


# The access phase of the sweeping UPDATE, in cycles from the transfer of the


# The ABORT pulse, in cycles from the last cycle of COL(1) on a reference tile
# of the same timing: the cycle in which the pass's last read is decided (the
# pass ends when its last read is issued, and STATUS.PHASE shows DRAIN from
# the next cycle). The command pulses the cycle after its access phase.
LAST_COLUMN_READ_SWEEP = range(-3, 4)
TAKEN_IN_COL = "COL(1)"
TAKEN_IN_DRAIN = "the DRAIN after COL(1)"


# Cycles searched after a tile's last pixel for its first column pass.
PHASE_SEARCH_CYCLES = 1000


def first_cycle_of(trace, first, phase, level):
    """The first cycle in `phase` at `level` within PHASE_SEARCH_CYCLES of
    cycle `first`."""
    for cycle in range(first, first + PHASE_SEARCH_CYCLES):
        if trace.at(cycle) == (phase, level):
            return cycle
    raise AssertionError(f"no cycle in phase {phase} at level {level} within {PHASE_SEARCH_CYCLES} of {first}")


def last_cycle_of(trace, first, phase, level):
    """The last cycle of the first run of `phase` at `level` from cycle `first` on."""
    cycle = first
    while trace.at(cycle) != (phase, level):
        cycle += 1
    while trace.at(cycle + 1) == (phase, level):
        cycle += 1
    return cycle


@cocotb.test()
async def test_abort_on_last_column_read(dut):
    """ABORT swept over the last read of the first column pass, one tile per
    offset from three cycles before the cycle in which a reference tile's COL(1)
    decides its last read to three after it. Every pulse falls in COL(1) or in
    the DRAIN after it, and both occur; neither makes a beat, so the marker is
    the tile's only beat (dwt_model.aborted_prefix_range); every offset counts
    one marker and sets ABORT_DONE, and the good tile after it is bit-exact.
    Every swept tile enters COL(1) as many cycles after its last pixel as the
    reference does, so offset 0 is the cycle of the last read."""
    cfg = TileConfig(8, 8, 2)
    env = await start_env(dut, (2 * len(LAST_COLUMN_READ_SWEEP) + 1) * tile_cycles(cfg) + 20000)
    trace = PhaseTrace(env)
    await env.begin(cfg)

    _, pixel_cycle = await reference_tile(env, cfg, seed=500)
    await env.cycles(2)
    col_start = first_cycle_of(trace, pixel_cycle, PHASE_COL, 1)
    last_read = last_cycle_of(trace, col_start, PHASE_COL, 1)
    assert trace.at(last_read + 1) == (PHASE_DRAIN, 1), f"reference: {trace.at(last_read + 1)} after COL(1)"
    col_delay, last_read_delay = col_start - pixel_cycle, last_read - pixel_cycle
    env.log.info(f"reference: COL(1) from {col_delay} to {last_read_delay} cycles after the last pixel")

    runs = []
    segments = []
    for index, offset in enumerate(LAST_COLUMN_READ_SWEEP):
        label = f"ABORT {offset:+d} cycles from the last read of COL(1)"
        pixels = image(env, "noise", cfg, seed=510 + index)
        swept = tile_segment(pixels, env.pix_w, label, hold_tail=1)
        env.scoreboard.expect_aborted(env.expected(pixels, cfg), label)
        good = env.tile(image(env, "ramp_d", cfg, seed=530 + index), cfg, f"after {label}")
        segments += [swept, good]
        runs.append((offset, swept, good))
    env.source.start(segments)

    outcomes = {}
    fewest, most = dwt_model.aborted_prefix_range(cfg, PHASE_COL, 1)
    assert (fewest, most) == dwt_model.aborted_prefix_range(cfg, PHASE_DRAIN, 1, entered_from=PHASE_COL)
    for index, (offset, swept, good) in enumerate(runs):
        pulse_delay = last_read_delay + offset
        pixel_cycle, (access_cycle,) = await place_held_pixel_and_writes(
            env, swept, [(pulse_delay - 1, [(REG_CMD, CMD_ABORT)])]
        )
        pulse_cycle = access_cycle + 1
        assert pulse_cycle - pixel_cycle == pulse_delay, f"bench: ABORT pulse in cycle {pulse_cycle}"
        await wait_closed(env, swept.label)
        tile = expected_tile(env, swept.label)
        swept_col_start = first_cycle_of(trace, pixel_cycle, PHASE_COL, 1)
        assert swept_col_start - pixel_cycle == col_delay, (
            f"{swept.label}: COL(1) entered {swept_col_start - pixel_cycle} cycles after the last pixel, "
            f"the reference {col_delay}: the tiles' timings differ"
        )
        pulse_phase = trace.at(pulse_cycle)
        if pulse_phase == (PHASE_COL, 1):
            taken = TAKEN_IN_COL
        elif pulse_phase == (PHASE_DRAIN, 1) and trace.phase_before(pulse_cycle) == PHASE_COL:
            taken = TAKEN_IN_DRAIN
        else:
            raise AssertionError(
                f"{swept.label}: ABORT pulsed in {describe_phase(*pulse_phase)}, wanted COL(1) or the DRAIN after it"
            )
        assert fewest <= tile.received - 1 <= most, (
            f"{swept.label}: ABORT in {taken}, yet {tile.received - 1} beats before the marker, "
            f"expected {fewest} .. {most}"
        )
        outcomes[offset] = taken
        env.log.info(f"{swept.label}: pulse in {taken}, {tile.received - 1} beats before the marker")
        await wait_closed(env, good.label)
        await env.check_sticky(STICKY_TILE_DONE | STICKY_ABORT_DONE, swept.label)
        await check_counts(env, index + 2, index + 1, swept.label)
    await env.finish()
    summary = ", ".join(f"{offset:+d}: {taken}" for offset, taken in outcomes.items())
    env.log.info(f"ABORT offset from the last column read -> pulse in: {summary}")
    assert outcomes[0] == TAKEN_IN_COL and TAKEN_IN_DRAIN in outcomes.values(), (
        f"the sweep did not cross the end of COL(1): {outcomes}"
    )
