"""Top-level cocotb tests of arbor_idwt's ABORT command in each phase: with no
tile in flight (IDLE, BOUND, LOAD before the first beat, DISCARD, MARK: no
effect), during LOAD (marker only, beats dropped through the end), in
ROW(k > 1), COL(k > 1) and DRAIN (the marker alone), in ROW(1) and COL(1),
the flush (a prefix of whole pairs, then the marker), swept over the load's
end (ild_done) and over the last flush token of COL(1). The phase of every
ABORT pulse is read from the sequencer's phase output; passes run ROW(L),
COL(L), .., ROW(1), COL(1).
"""

import cocotb

from arbor_idwt.model import idwt_model
from arbor_idwt.model.idwt_model import ORDER_RANDOM, CAUSE_DUP, TileConfig
from arbor_idwt.tb.apb_regs import (
    CMD_ABORT,
    PHASE_BOUND,
    PHASE_COL,
    PHASE_DISCARD,
    PHASE_DRAIN,
    PHASE_IDLE,
    PHASE_LOAD,
    PHASE_MARK,
    PHASE_ROW,
    REG_CMD,
    STICKY_ABORT_DONE,
    STICKY_DUP_ERR,
    STICKY_TILE_DONE,
)
from arbor_idwt.tb.coefs import beat_run
from arbor_idwt.top.common import (
    CMD_PULSE_DELAY,
    NetTrace,
    check_counts,
    check_status,
    describe_phase,
    good_tile,
    in_phase,
    place_held_beat,
    queue_write,
    send,
    stall_with_full_fifo,
    start_env,
    tile_cycles,
    wait_closed,
    wait_for_phase,
    wait_until,
    write_now,
)
from arbor_idwt.top.error_tests import forward, with_duplicate
from cases import idwt_cases

SEED = idwt_cases.DIRECTED_SEEDS["abort"]
ABORT_NETS = (
    "iseq_phase",
    "iseq_level",
    "ireg_abort",
    "ild_done",
    "iseq_pix_valid",
    "iseq_pix_last",
    "iseq_mark",
    "iseq_mem_own",
    "iseq_mem_ce",
    "iseq_mem_we",
    "iseq_vl_valid",
)


async def start_abort_env(dut, watchdog_cycles):
    env = await start_env(dut, watchdog_cycles)
    return env, NetTrace(env, ABORT_NETS)


async def abort_now(env, trace, what):
    """Write ABORT now; return (pulse cycle, (phase, level) in that cycle)
    from the trace of ireg_abort and the sequencer's phase."""
    access = await write_now(env, REG_CMD, CMD_ABORT)
    pulse = access + 1
    await wait_until(env, lambda: trace.at("ireg_abort", pulse) is not None, 10, "trace of the ABORT pulse")
    assert trace.at("ireg_abort", pulse) == 1, (
        f"{what}: ireg_abort not high in cycle {pulse}, the cycle after the CMD access phase "
        f"(high in {trace.high_cycles('ireg_abort', access - 2, access + 4)})"
    )
    return pulse, trace.phase_at(pulse)


def row1_pixels_through(cfg, first_read, cycle):
    """Pixels created by the ROW(1) reads issued up to and including `cycle`,
    on the schedule of the specification with pix_ready high, where the pass
    is never throttled (sections Row pass, level k; Credits): pair p of row
    i is read at first_read + i W + 2p; a read of row i >= 2 creates the
    pixels of output row i - 2 it completes at the vertical unit: none for
    p = 0, 4 for p = W/2 - 1 (its own pair and the tail), 2 otherwise; rows
    0 and 1 create none."""
    pairs = cfg.width // 2
    total = 0
    for row in range(2, cfg.height):
        for pair in range(pairs):
            if first_read + row * cfg.width + 2 * pair > cycle:
                return total
            total += 0 if pair == 0 else (4 if pair == pairs - 1 else 2)
    return total


def first_sequencer_read(trace, first, last):
    """The first cycle in first .. last in which the sequencer holds a bank read
    on the port (iseq_mem_own, chip enable without write enable), or None."""
    for cycle in range(first, last + 1):
        if trace.at("iseq_mem_own", cycle) and trace.at("iseq_mem_ce", cycle) and not trace.at("iseq_mem_we", cycle):
            return cycle
    return None


def check_pulse_phase(what, phase, wanted, level=None):
    got_phase, got_level = phase
    assert got_phase == wanted and (level is None or got_level == level), (
        f"bench could not place {what}: ABORT pulsed in {describe_phase(got_phase, got_level)}, "
        f"wanted {describe_phase(wanted, level or 0)}"
    )


# ---------------------------------------------------------------------------
# No tile in flight
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_abort_ignored(dut):
    """ABORT with no tile in flight has no effect: in IDLE, in BOUND (waiting
    for the bitmap clear after reset), in LOAD before the first beat, in
    DISCARD (a discarded tile's end not yet seen) and in MARK (the marker
    waiting for a credit behind a full FIFO): no extra marker, no extra bit."""
    cfg = TileConfig(16, 16, 2)
    env, trace = await start_abort_env(dut, 12 * tile_cycles(cfg, 3) + 40000)
    tiles, aborts = 0, 0

    _, phase = await abort_now(env, trace, "ABORT in IDLE")
    check_pulse_phase("ABORT in IDLE", phase, PHASE_IDLE)
    await env.begin(cfg)
    _, phase = await abort_now(env, trace, "ABORT in BOUND")
    check_pulse_phase("ABORT in BOUND after reset", phase, PHASE_BOUND)
    await wait_for_phase(env, in_phase(PHASE_LOAD), "LOAD after START")
    _, phase = await abort_now(env, trace, "ABORT in LOAD before the first beat")
    check_pulse_phase("ABORT in LOAD before the first beat", phase, PHASE_LOAD)
    await env.cycles(20)
    await check_status(env, "after ABORT in LOAD before any beat", busy=1, phase=PHASE_LOAD)
    first = good_tile(env, cfg, "tile after the ignored ABORTs", SEED)
    await send(env, [first])
    await wait_closed(env, first.label, max_cycles=tile_cycles(cfg, 2))
    tiles += 1
    await env.check_sticky(STICKY_TILE_DONE, "ABORT in IDLE, BOUND and LOAD before the first beat")
    await check_counts(env, tiles, aborts, "ignored ABORTs")

    # DISCARD: a duplicate at beat 20, then the source stops before the end.
    beats = with_duplicate(forward(env, cfg, SEED + 1), 20, 5)
    good = forward(env, cfg, SEED + 2)
    outcomes = env.expect_stream(beats + good, cfg, "discard held open")
    assert outcomes[0].cause == CAUSE_DUP
    await send(env, [beat_run(beats[:40], "to the discard")])
    await wait_for_phase(env, in_phase(PHASE_DISCARD), "DISCARD", max_cycles=2000)
    _, phase = await abort_now(env, trace, "ABORT in DISCARD")
    check_pulse_phase("ABORT in DISCARD", phase, PHASE_DISCARD)
    await send(env, [beat_run(beats[40:] + good, "rest of the discarded tile")])
    await wait_closed(env, "discard held open #1", max_cycles=tile_cycles(cfg, 2))
    tiles += 1
    aborts += 1
    await env.check_sticky(STICKY_DUP_ERR | STICKY_ABORT_DONE | STICKY_TILE_DONE, "ABORT in DISCARD")
    await check_counts(env, tiles, aborts, "ABORT in DISCARD")

    # MARK: a tile's last 33 pixels wait (32 in the FIFO, one in the output
    # register), so the next tile's marker has no credit.
    total = cfg.width * cfg.height
    full = good_tile(env, cfg, "tile filling the FIFO", SEED + 3)
    marker_beats = forward(env, cfg, SEED + 4)[:30] + [idwt_model.abort_marker()]
    after = forward(env, cfg, SEED + 5)
    outcomes = env.expect_stream(marker_beats + after, cfg, "marker behind a full FIFO")
    stall_with_full_fifo(env, total)
    env.source.start([full, beat_run(marker_beats + after, "marker tile")])
    await wait_for_phase(env, in_phase(PHASE_MARK), "MARK", max_cycles=tile_cycles(cfg, 4))
    await env.cycles(30)
    _, phase = await abort_now(env, trace, "ABORT in MARK")
    check_pulse_phase("ABORT in MARK (marker waiting for a credit)", phase, PHASE_MARK)
    env.sink.always_ready()
    await wait_closed(env, "marker behind a full FIFO #1", max_cycles=tile_cycles(cfg, 3))
    tiles += 2
    aborts += 1
    await env.finish()
    await env.check_sticky(idwt_model.sticky_of(outcomes) | STICKY_TILE_DONE, "ABORT in MARK")
    await check_counts(env, tiles, aborts, "ABORT in MARK")


# ---------------------------------------------------------------------------
# ABORT during LOAD
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_abort_in_load(dut):
    """ABORT during LOAD: with beats flowing, with the source paused mid-tile,
    and with a duplicate in the load pipeline: the tile is dropped, one
    marker, ABORT_DONE (and at most the cause of the beat in flight), the
    beats dropped through the tile's end, and the next tile exact."""
    cfg = TileConfig(32, 16, 2, rct=False)
    env, trace = await start_abort_env(dut, 8 * tile_cycles(cfg, 3) + 20000)
    await env.begin(cfg)
    tiles, aborts = 0, 0

    # Beats flowing at random gaps.
    flowing = forward(env, cfg, SEED + 10)
    after = forward(env, cfg, SEED + 11)
    env.expect_stream(flowing + after, cfg, "aborted while flowing", aborted=(0,))
    env.source.start([beat_run(flowing + after, "flowing", gap_prob=0.3, seed=SEED + 12)])
    await wait_until(env, lambda: len(env.monitor.beats) >= 100, 2000, "100 beats")
    _, phase = await abort_now(env, trace, "ABORT with beats flowing")
    check_pulse_phase("ABORT with beats flowing", phase, PHASE_LOAD)
    await wait_closed(env, "aborted while flowing #1", max_cycles=tile_cycles(cfg, 3))
    tiles, aborts = tiles + 1, aborts + 1
    await env.check_sticky(STICKY_ABORT_DONE | STICKY_TILE_DONE, "ABORT with beats flowing")
    await check_counts(env, tiles, aborts, "ABORT with beats flowing")

    # The source paused mid-tile: the load discards through the end.
    paused = forward(env, cfg, SEED + 13)
    after = forward(env, cfg, SEED + 14)
    env.expect_stream(paused + after, cfg, "aborted while paused", aborted=(0,))
    await send(env, [beat_run(paused[:200], "before the pause")])
    await env.cycles(10)
    _, phase = await abort_now(env, trace, "ABORT with the source paused")
    check_pulse_phase("ABORT with the source paused", phase, PHASE_LOAD)
    await wait_until(env, lambda: env.scoreboard.tile("aborted while paused #0").closed, 200, "the marker")
    await env.cycles(20)
    await check_status(env, "discarding after ABORT", busy=1, phase=PHASE_DISCARD)
    await send(env, [beat_run(paused[200:] + after, "after the pause")])
    await wait_closed(env, "aborted while paused #1", max_cycles=tile_cycles(cfg, 3))
    tiles, aborts = tiles + 1, aborts + 1
    await env.check_sticky(STICKY_ABORT_DONE | STICKY_TILE_DONE, "ABORT with the source paused")
    await check_counts(env, tiles, aborts, "ABORT with the source paused")

    # A duplicate reaching its verdict around the ABORT: one end event, one
    # marker; the cause bit is set only if the error ended the tile first.
    for offset in range(-2, 5):
        label = f"ABORT {offset:+d} cycles from a duplicate's accept"
        beats = with_duplicate(forward(env, cfg, SEED + 20 + offset), 60, 2)
        after = forward(env, cfg, SEED + 30 + offset)
        env.scoreboard.expect_marker(f"{label} marker")
        good = env.run_of(after, cfg, f"{label} next")
        run = beat_run(beats[:61], label, hold_tail=1)
        env.source.start([run])
        beat_cycle = await place_held_beat(
            env, run, {offset - CMD_PULSE_DELAY: [queue_write(env, REG_CMD, CMD_ABORT)]}, offset - CMD_PULSE_DELAY
        )
        await env.source.wait_done()
        await send(env, [beat_run(beats[61:], f"{label} rest"), good])
        await wait_closed(env, good.label, max_cycles=tile_cycles(cfg, 3))
        pulses = trace.high_cycles("ireg_abort", beat_cycle - 5, beat_cycle + 10)
        assert pulses == [beat_cycle + offset], f"bench: ABORT pulsed in {pulses}, wanted {beat_cycle + offset}"
        tiles, aborts = tiles + 1, aborts + 1
        sticky = await env.regs.read_sticky()
        allowed = (STICKY_ABORT_DONE | STICKY_TILE_DONE, STICKY_ABORT_DONE | STICKY_TILE_DONE | STICKY_DUP_ERR)
        assert sticky in allowed, f"{label}: STICKY {sticky:#05x}, expected ABORT_DONE, TILE_DONE and at most DUP_ERR"
        env.log.info(f"{label}: {'the duplicate' if sticky & STICKY_DUP_ERR else 'the ABORT'} ended the tile")
        await env.regs.clear_sticky(sticky)
        await check_counts(env, tiles, aborts, label)
    await env.finish()


# ---------------------------------------------------------------------------
# ABORT during the passes
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_abort_in_passes(dut):
    """ABORT in ROW(L), COL(L), DRAIN, ROW(1) in its first two rows, ROW(1)
    mid-tile and COL(1), the flush (with pix_ready random in every second
    case): no further reads or tokens, every pixel of a read or token already
    issued leaves, then one marker. The pixels before the marker are a prefix
    of the raster stream in whole pairs, exact, without pix_last, and their
    number is within the model's range for the pass (the marker alone before
    ROW(1) and in its first two rows, at least H - 2 rows in the flush); in
    ROW(1) mid-tile, with pix_ready high, it is what the read schedule gives
    for the ABORT's cycle, to within the one read the specification leaves
    open."""
    cfg = TileConfig(32, 32, 3)
    two_rows = 2 * cfg.width
    targets = [
        ("ROW(3)", in_phase(PHASE_ROW, 3), PHASE_ROW, 3, 10),
        ("COL(3)", in_phase(PHASE_COL, 3), PHASE_COL, 3, 20),
        ("DRAIN after ROW(2)", lambda phase, level: phase == PHASE_DRAIN and level == 2, PHASE_DRAIN, 2, 0),
        ("ROW(1) in its first two rows", in_phase(PHASE_ROW, 1), PHASE_ROW, 1, 10),
        ("ROW(1) mid-tile", in_phase(PHASE_ROW, 1), PHASE_ROW, 1, 500),
        ("COL(1), the flush", in_phase(PHASE_COL, 1), PHASE_COL, 1, 20),
    ]
    env, trace = await start_abort_env(dut, len(targets) * 2 * tile_cycles(cfg, 3) + 20000)
    await env.begin(cfg)
    tiles, aborts = 0, 0
    for index, (name, accept, phase_code, level, delay) in enumerate(targets):
        label = f"ABORT in {name}"
        beats = forward(env, cfg, SEED + 40 + index)
        full = env.decode(beats, cfg)
        env.scoreboard.expect_aborted(full.stream, label, width=cfg.width)
        good = good_tile(env, cfg, f"after {label}", SEED + 50 + index, order=ORDER_RANDOM)
        if index % 2:
            env.sink.random_ready(0.6, SEED + 60 + index)
        env.source.start([beat_run(beats, label), good])
        _, _, entered_cycle = await wait_for_phase(env, accept, label, max_cycles=tile_cycles(cfg, 3))
        await env.cycles(delay)
        pulse, phase = await abort_now(env, trace, label)
        check_pulse_phase(label, phase, phase_code, level)
        if name.startswith("ROW(1) in its first two rows"):
            # ROW(1)'s first read is at or after its first cycle, so this
            # pulse comes before the first read of row 2.
            assert pulse - entered_cycle < two_rows, (
                f"bench could not place {label}: pulse {pulse - entered_cycle} cycles into ROW(1), wanted < {two_rows}"
            )
        await wait_closed(env, label, max_cycles=tile_cycles(cfg, 3))
        tile = env.scoreboard.tile(label)
        fewest, most = idwt_model.aborted_prefix_range(cfg, phase_code, level)
        env.log.info(f"{label}: {tile.body} pixels before the marker (model range {fewest} .. {most})")
        assert fewest <= tile.body <= most, (
            f"{label}: {tile.body} pixels before the marker, expected {fewest} .. {most} for this pass"
        )
        if name.startswith("ROW(1) in its first two rows"):
            # The vertical unit lets out row r only once input row r + 2 has come.
            assert tile.body == 0, f"{label}: {tile.body} pixels before the marker, expected the marker alone"
        if name == "ROW(1) mid-tile":
            # pix_ready is high here, so ROW(1) is never throttled (section
            # Credits) and its reads follow the schedule from its first read R:
            # pair p of row i at R + i W + 2p (section Row pass, level k). R is
            # found on the bank port (the first sequencer read around the
            # phase change; COL(2)'s last read is 16 cycles before R), and
            # checked against the vertical unit, which gets pair 0 of row 0
            # at R + 10 (sections Row pass, Level 1). The pixels of every
            # read issued before the ABORT leave, and no read follows it
            # (sections Errors, "What the pixel stream shows"). The reads up
            # to the cycle before the pulse were decided before it; the
            # specification does not say whether the read on the port in
            # the pulse's cycle, or the one decided in it (on the port in
            # the next cycle), counts: only one of the two cycles is a read
            # slot, so the prefix is the pixels of the reads through the
            # cycle before the pulse, or those plus that one read (0, 2 or 4
            # pixels more).
            first_read = first_sequencer_read(trace, entered_cycle - 4, entered_cycle + 4)
            assert first_read is not None, f"{label}: no sequencer read within 4 cycles of entering ROW(1)"
            vl_marks = trace.high_cycles("iseq_vl_valid", first_read, first_read + 10)
            assert vl_marks == [first_read + 10], (
                f"{label}: ROW(1)'s first read in cycle {first_read}, pairs at the vertical unit in "
                f"{vl_marks}, expected row 0 pair 0 alone at {first_read + 10}"
            )
            window = sorted({row1_pixels_through(cfg, first_read, cycle) for cycle in (pulse - 1, pulse + 1)})
            env.log.info(f"{label}: pulse {pulse - first_read} cycles after ROW(1)'s first read, expected {window}")
            assert tile.body in window, (
                f"{label}: {tile.body} pixels before the marker; the ABORT pulsed {pulse - first_read} cycles "
                f"after ROW(1)'s first read, so the specification allows {window}"
            )
        await wait_closed(env, good.label, max_cycles=tile_cycles(cfg, 4))
        env.sink.always_ready()
        tiles, aborts = tiles + 1, aborts + 1
        await env.check_sticky(STICKY_ABORT_DONE | STICKY_TILE_DONE, label)
        await check_counts(env, tiles, aborts, label)
    mid = env.scoreboard.tile("ABORT in ROW(1) mid-tile")
    assert 0 < mid.body < cfg.width * cfg.height, f"ABORT mid-ROW(1) sent {mid.body} pixels, expected a proper prefix"
    flush = env.scoreboard.tile("ABORT in COL(1), the flush")
    assert flush.body < cfg.width * cfg.height, f"ABORT in the flush sent {flush.body} pixels, expected a proper prefix"
    await env.finish()


# ---------------------------------------------------------------------------
# Sweeps over the load's end and over the last read
# ---------------------------------------------------------------------------

OUTCOME_PREFIX = "prefix, then the marker"
OUTCOME_WHOLE_AND_MARKER = "whole tile, then the marker"
OUTCOME_WHOLE = "whole tile, no marker"
OUTCOME_ORDER = (OUTCOME_PREFIX, OUTCOME_WHOLE_AND_MARKER, OUTCOME_WHOLE)


class PixelCapture:
    """Takes the pixels of one swept tile off the scoreboard's feed."""

    def __init__(self, env):
        self.env = env
        self.capturing = False
        self.pixels = []
        self.forward = env.scoreboard.on_pixel
        env.monitor.pixel_listeners[env.monitor.pixel_listeners.index(self.forward)] = self.on_pixel

    def on_pixel(self, transfer):
        if self.capturing:
            self.pixels.append(transfer)
        else:
            self.forward(transfer)

    def start(self):
        self.pixels = []
        self.capturing = True

    def stop(self):
        self.capturing = False
        return [idwt_model.Pixel(tuple(transfer.data), transfer.last, transfer.abort) for transfer in self.pixels]


def classify(observed, full_stream, label):
    """The outcome of one swept tile's pixels; fails on a stream the specification does not allow."""
    if observed and observed[-1].abort:
        assert idwt_model.aborted_stream_ok(observed, full_stream), (
            f"{label}: {len(observed) - 1} pixels then a marker is not a legal aborted stream"
        )
        whole = len(observed) - 1 == len(full_stream)
        return (OUTCOME_WHOLE_AND_MARKER if whole else OUTCOME_PREFIX), len(observed) - 1
    assert observed == list(full_stream), f"{label}: {len(observed)} pixels without a marker, not the whole tile"
    return OUTCOME_WHOLE, len(observed)


def load_done_cycles(trace, first):
    return trace.high_cycles("ild_done", first)


def handover_cycles(trace, first):
    """Cycles from `first` on in which the sequencer hands a tile's final pair
    (COL(1)'s final flush token) to the vertical unit."""
    return [cycle for cycle in trace.high_cycles("iseq_pix_last", first) if trace.at("iseq_pix_valid", cycle)]


async def reference_tile(env, trace, cfg, seed, label, event_cycles):
    """A tile whose held final beat transfers on the sweep parity; returns the
    offset from that transfer to the first cycle of event_cycles(trace, first)."""
    run = good_tile(env, cfg, label, seed, hold_tail=1)
    env.source.start([run])
    beat_cycle = await place_held_beat(env, run)
    await wait_closed(env, label, max_cycles=tile_cycles(cfg, 2))
    await env.cycles(4)
    events = event_cycles(trace, beat_cycle)
    assert events, f"{label}: the event never came after the final beat"
    await env.check_sticky(STICKY_TILE_DONE, label)
    return events[0] - beat_cycle


@cocotb.test()
async def test_abort_on_load_done(dut):
    """ABORT swept over the end of the load: pulses before, in and after the
    cycle of ild_done all drop the tile with one marker and ABORT_DONE only;
    one of them falls in the very cycle of ild_done."""
    cfg = TileConfig(16, 16, 2)
    sweep = range(-4, 5)
    env, trace = await start_abort_env(dut, (2 * len(sweep) + 2) * tile_cycles(cfg, 2) + 20000)
    await env.begin(cfg)
    done_offset = await reference_tile(env, trace, cfg, SEED + 70, "reference", load_done_cycles)
    env.log.info(f"ild_done {done_offset} cycles after the final beat's transfer")
    tiles, aborts = 1, 0
    hit = []
    for index, offset in enumerate(sweep):
        label = f"ABORT {offset:+d} cycles from ild_done"
        beats = forward(env, cfg, SEED + 71 + index)
        env.expect_stream(beats, cfg, label, aborted=(0,))
        run = beat_run(beats, label, hold_tail=1)
        env.source.start([run])
        pulse_offset = done_offset + offset
        beat_cycle = await place_held_beat(
            env,
            run,
            {pulse_offset - CMD_PULSE_DELAY: [queue_write(env, REG_CMD, CMD_ABORT)]},
            pulse_offset - CMD_PULSE_DELAY,
        )
        await wait_closed(env, f"{label} #0", max_cycles=tile_cycles(cfg, 2))
        done_cycles = [cycle for cycle in load_done_cycles(trace, beat_cycle) if cycle <= beat_cycle + 20]
        pulses = trace.high_cycles("ireg_abort", beat_cycle - 10, beat_cycle + 20)
        assert pulses == [beat_cycle + pulse_offset], f"bench: ABORT pulsed in {pulses}, wanted {beat_cycle + pulse_offset}"
        if done_cycles and done_cycles[0] == pulses[0]:
            hit.append(offset)
        where = describe_phase(*trace.phase_at(pulses[0]))
        env.log.info(f"{label}: pulse in {where}, ild_done in {[c - beat_cycle for c in done_cycles]} after the beat")
        aborts += 1
        await env.check_sticky(STICKY_ABORT_DONE, label)
        good = good_tile(env, cfg, f"after {label}", SEED + 90 + index)
        await send(env, [good])
        await wait_closed(env, good.label, max_cycles=tile_cycles(cfg, 2))
        tiles += 1
        await env.check_sticky(STICKY_TILE_DONE, good.label)
        await check_counts(env, tiles, aborts, label)
    assert hit, "no ABORT pulse fell in the cycle of ild_done"
    await env.finish()


@cocotb.test()
async def test_abort_after_last_read(dut):
    """ABORT swept over the last cycles of COL(1), the flush, before the final
    flush token is handed to the vertical unit (the hand-over of the tile's
    final pixel pair: iseq_pix_valid with iseq_pix_last), and just after: a
    prefix then the marker, the whole tile with pix_last then the marker
    (ABORT after the last token is issued, TOKEN_LAT = 10 cycles before its
    hand-over), or, once the final token is handed over, the whole tile and
    no marker. The outcomes follow in that order, TILE_CNT and ABORT_CNT
    count each, and the whole-tile-then-marker outcome occurs."""
    cfg = TileConfig(16, 16, 2)
    sweep = range(-16, 4)
    env, trace = await start_abort_env(dut, (2 * len(sweep) + 2) * tile_cycles(cfg, 2) + 40000)
    capture = PixelCapture(env)
    await env.begin(cfg)
    handover = await reference_tile(env, trace, cfg, SEED + 100, "reference", handover_cycles)
    env.log.info(f"final pair handed over {handover} cycles after the final beat's transfer")
    tiles, aborts = 1, 0
    results = []
    for index, offset in enumerate(sweep):
        label = f"ABORT {offset:+d} cycles from the final pair's hand-over"
        beats = forward(env, cfg, SEED + 101 + index)
        full = env.decode(beats, cfg)
        run = beat_run(beats, label, hold_tail=1)
        capture.start()
        env.source.start([run])
        pulse_offset = handover + offset
        beat_cycle = await place_held_beat(
            env,
            run,
            {pulse_offset - CMD_PULSE_DELAY: [queue_write(env, REG_CMD, CMD_ABORT)]},
            pulse_offset - CMD_PULSE_DELAY,
        )
        await wait_until(
            env, lambda: any(p.last for p in capture.pixels), tile_cycles(cfg, 2), f"end of '{label}'"
        )
        await env.cycles(40)
        observed = capture.stop()
        outcome, count = classify(observed, full.stream, label)
        pulse = beat_cycle + pulse_offset
        handed = [cycle for cycle in handover_cycles(trace, beat_cycle) if cycle <= pulse + 40]
        if outcome == OUTCOME_WHOLE:
            assert handed and handed[0] <= pulse, f"{label}: no marker, but the final pair was not handed before the ABORT"
        elif handed:
            assert handed[0] >= pulse, f"{label}: a marker, but the final pair was handed in cycle {handed[0]} < {pulse}"
        results.append((offset, outcome, count))
        whole = outcome != OUTCOME_PREFIX
        marker = outcome != OUTCOME_WHOLE
        tiles += int(whole)
        aborts += int(marker)
        sticky = (STICKY_TILE_DONE if whole else 0) | (STICKY_ABORT_DONE if marker else 0)
        env.log.info(f"{label}: {outcome} ({count} pixels)")
        await env.check_sticky(sticky, f"{label}: {outcome}")
        await check_counts(env, tiles, aborts, f"{label}: {outcome}")
        good = good_tile(env, cfg, f"after {label}", SEED + 130 + index)
        await send(env, [good])
        await wait_closed(env, good.label, max_cycles=tile_cycles(cfg, 2))
        tiles += 1
        await env.check_sticky(STICKY_TILE_DONE, good.label)
    await env.finish()
    summary = "; ".join(f"{offset:+d}: {outcome} ({count})" for offset, outcome, count in results)
    env.log.info(f"ABORT offset -> outcome (pixels before the marker or the end): {summary}")
    ranks = [OUTCOME_ORDER.index(outcome) for _, outcome, _ in results]
    prefixes = [count for _, outcome, count in results if outcome == OUTCOME_PREFIX]
    assert ranks == sorted(ranks) and prefixes == sorted(prefixes), f"a later ABORT gave an earlier outcome: {results}"
    assert OUTCOME_WHOLE_AND_MARKER in [outcome for _, outcome, _ in results], (
        f"no ABORT fell after the last read and before the final pair's hand-over: {results}"
    )
    assert OUTCOME_WHOLE in [outcome for _, outcome, _ in results], f"no ABORT fell after the hand-over: {results}"

