"""Top-level cocotb tests of arbor-dwt's bad input and abort markers: a short
and a long tile, and a marker asked for while the output FIFO is full and
every credit is held.
"""

import cocotb
from cocotb.triggers import RisingEdge

from arbor_dwt.model.dwt_model import TileConfig
from arbor_dwt.tb.apb_regs import (
    CMD_ABORT,
    PHASE_DRAIN,
    PHASE_MARK,
    PHASE_NAMES,
    PHASE_ROW,
    REG_CMD,
    STICKY_ABORT_DONE,
    STICKY_LONG_ERR,
    STICKY_SHORT_ERR,
    STICKY_TILE_DONE,
)
from arbor_dwt.tb.pixels import long_segment, short_segment, tile_segment
from arbor_dwt.top.common import (
    OUT_FIFO_DEPTH,
    FifoTrace,
    PhaseTrace,
    check_counts,
    describe_phase,
    entered,
    expected_tile,
    image,
    start_env,
    tile_cycles,
    traced_cycle,
    wait_closed,
    wait_for_phase,
    write_now,
)

# ---------------------------------------------------------------------------
# Bad input
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_short_tile(dut):
    """pix_last before pixel W x H (at the first pixel, mid-tile, at the
    next-to-last pixel): marker only, SHORT_ERR, and the next pixel starts a
    new tile that is correct."""
    cfg = TileConfig(16, 16, 2)
    total = cfg.width * cfg.height
    counts = [100, 1, total - 1]
    env = await start_env(dut, (2 * len(counts) + 1) * tile_cycles(cfg) + 10000)
    await env.begin(cfg)
    env.source.start([env.tile(image(env, "noise", cfg, seed=60), cfg, "good 0")])
    await wait_closed(env, "good 0")
    await env.check_sticky(STICKY_TILE_DONE, "good 0")
    for index, count in enumerate(counts):
        pixels = image(env, "noise", cfg, seed=61 + index)
        env.expected(pixels, cfg)  # the model's inverse check on every image, sent whole or not
        short = short_segment(pixels, env.pix_w, count, f"short {count}")
        env.scoreboard.expect_marker(short.label)
        good = env.tile(image(env, "ramp_d", cfg, seed=70 + index), cfg, f"good after short {count}")
        env.source.start([short, good])
        await wait_closed(env, short.label)
        await wait_closed(env, good.label)
        await env.check_sticky(
            STICKY_SHORT_ERR | STICKY_ABORT_DONE | STICKY_TILE_DONE, f"pix_last at pixel {count}, then a good tile"
        )
        await check_counts(env, index + 2, index + 1, f"pix_last at pixel {count}")
    await env.finish()


@cocotb.test()
async def test_long_tile(dut):
    """Pixel W x H without pix_last: marker only, LONG_ERR, pixels dropped
    through the next pix_last (one more pixel, 37 more, a whole tile more);
    then the next tile is correct."""
    cfg = TileConfig(16, 16, 2, rct=False)
    total = cfg.width * cfg.height
    extras = [1, 37, total]
    env = await start_env(dut, (2 * len(extras) + 3) * tile_cycles(cfg) + 10000)
    await env.begin(cfg)
    for index, extra in enumerate(extras):
        extra_words = tile_segment(image(env, "noise", cfg, seed=80 + index), env.pix_w).words[:extra]
        pixels = image(env, "noise", cfg, seed=90 + index)
        env.expected(pixels, cfg)
        long_tile = long_segment(pixels, env.pix_w, extra_words, f"long +{extra}")
        env.scoreboard.expect_marker(long_tile.label)
        good = env.tile(image(env, "checker_4", cfg, seed=index), cfg, f"good after long +{extra}")
        env.source.start([long_tile, good])
        await wait_closed(env, long_tile.label)
        await wait_closed(env, good.label)
        await env.check_sticky(
            STICKY_LONG_ERR | STICKY_ABORT_DONE | STICKY_TILE_DONE, f"{extra} pixels too many, then a good tile"
        )
        await check_counts(env, index + 1, index + 1, f"{extra} pixels too many")
    await env.finish()


# ---------------------------------------------------------------------------
# A marker into a full output FIFO
# ---------------------------------------------------------------------------
#
# The sequencer reserves a FIFO entry for every beat a read will create and one
# for a marker, and issues neither without the credits (the specification,
# section Flow control and credits). At the last level a row-pass read
# creates 2 beats (one pair: LL and HL, or LH and HH), the last word of a row
# 4 and word 0 none, so a 16-sample row creates 16 beats: with coef_ready low
# two rows fill the 32 entries exactly and the next read that creates beats
# waits. A marker requested then must wait in MARK until a beat leaves.

# A tile of one level: its row pass is the last level.
FULL_FIFO_SET = TileConfig(16, 16, 1)
# Cycles coef_ready stays low with the FIFO full and nothing moving: far
# longer than the pipeline from a read to the FIFO.
FULL_HOLD_CYCLES = 200


async def wait_fifo_full(env, fifo, what, max_cycles=20000):
    """With coef_ready low: until the FIFO has held OUT_FIFO_DEPTH beats for
    FULL_HOLD_CYCLES cycles without a sequencer read. Returns that last cycle."""
    full_since = None
    for _ in range(max_cycles):
        cycle = await traced_cycle(env)
        if fifo.fill[cycle] != OUT_FIFO_DEPTH or cycle in fifo.reads:
            full_since = None
        elif full_since is None:
            full_since = cycle
        elif cycle - full_since >= FULL_HOLD_CYCLES:
            return cycle
    raise AssertionError(
        f"{what}: the FIFO never held {OUT_FIFO_DEPTH} beats for {FULL_HOLD_CYCLES} cycles with the reads "
        f"stopped (largest fill {fifo.largest_fill()})"
    )


async def release_ready(env):
    """coef_ready high from the next rising edge on, as the sink drives it: the
    port monitor samples it in the middle of the cycle."""
    await RisingEdge(env.dut.clk)
    env.sink.always_ready()


def hold_ready_low_after(env, label, count):
    """coef_ready low from the rising edge on which tile `label` gets its
    `count`-th beat: that beat transfers, the next one waits."""
    tile = expected_tile(env, label)
    held = []

    async def low_after_this_edge():
        await RisingEdge(env.dut.clk)
        env.sink.hold_low()

    def on_beat(beat, cycle):
        # The scoreboard has counted this beat already: it listens first.
        if not held and tile.received == count:
            held.append(cycle)
            cocotb.start_soon(low_after_this_edge())

    env.monitor.add_beat_listener(on_beat)
    return held


async def check_marker_waits(env, trace, fifo, first, handed, what):
    """From cycle `first` on, with coef_ready low: the sequencer reaches MARK and
    stays there FULL_HOLD_CYCLES cycles, writes no marker, hands over no beat
    beyond the `handed` ones, and the FIFO stays full. Returns the last cycle."""
    _, _, mark_cycle = await wait_for_phase(env, entered(PHASE_MARK), what, max_cycles=FULL_HOLD_CYCLES)
    await env.cycles(FULL_HOLD_CYCLES)
    now = await traced_cycle(env)
    marks = fifo.marks_between(first, now)
    assert not marks, f"{what}: marker written in cycle {marks[0]} with the FIFO full and every credit held"
    assert fifo.entered == handed, f"{what}: {fifo.entered - handed} beats handed over with the FIFO full"
    assert fifo.fill[now] == OUT_FIFO_DEPTH, f"{what}: FIFO fill {fifo.fill[now]}, expected {OUT_FIFO_DEPTH}"
    left = [cycle for cycle in range(mark_cycle, now + 1) if trace.phases[cycle] != PHASE_MARK]
    assert not left, (
        f"{what}: MARK left without a credit: phase {PHASE_NAMES[trace.phases[left[0]]]} in cycle {left[0]}"
    )
    status = await env.regs.read_status()
    assert (status.busy, status.phase) == (1, PHASE_MARK), f"{what}: STATUS {status}, expected MARK"
    return now


@cocotb.test()
async def test_marker_abort_fifo_full(dut):
    """coef_ready low through the row pass of the last level until the FIFO
    holds 32 beats and a read waits for credits; then ABORT: the marker waits in
    MARK for a credit, no beat is handed over; after coef_ready rises the 32
    beats leave exactly, then the marker; a pending UPDATE applies at the
    boundary after it and the next tile is exact."""
    cfg = FULL_FIFO_SET
    after = TileConfig(16, 32, 2, rct=False, signed=True)
    env = await start_env(dut, tile_cycles(cfg) + tile_cycles(after) + 10 * FULL_HOLD_CYCLES + 20000)
    trace = PhaseTrace(env)
    fifo = FifoTrace(env)
    env.sink.hold_low()
    await env.begin(cfg)
    label = "ABORT with the FIFO full"
    pixels = image(env, "noise", cfg, seed=190)
    env.scoreboard.expect_aborted(env.expected(pixels, cfg), label)
    env.source.start([tile_segment(pixels, env.pix_w, label)])

    full_cycle = await wait_fifo_full(env, fifo, label)
    assert trace.at(full_cycle) == (PHASE_ROW, 1), (
        f"{label}: FIFO full in {describe_phase(*trace.at(full_cycle))}, expected the row pass ROW(1)"
    )
    handed = fifo.entered
    assert handed == OUT_FIFO_DEPTH, f"{label}: {handed} beats handed to the output unit, FIFO holds {OUT_FIFO_DEPTH}"
    await env.regs.write_shadow(after)
    await env.regs.cmd_update()
    access_cycle = await write_now(env, REG_CMD, CMD_ABORT)
    pulse_cycle = access_cycle + 1
    now = await check_marker_waits(env, trace, fifo, pulse_cycle, handed, label)
    phases = trace.runs(pulse_cycle, now)
    assert phases == [PHASE_ROW, PHASE_DRAIN, PHASE_MARK], (
        f"{label}: phases {[PHASE_NAMES[phase] for phase in phases]} from the ABORT pulse, "
        f"expected ROW, DRAIN (flush), MARK"
    )
    assert not env.monitor.beats, "a beat transferred with coef_ready low"
    env.log.info(
        f"{label}: FIFO full with {handed} beats and no read from cycle {full_cycle - FULL_HOLD_CYCLES}; "
        f"ABORT pulsed in cycle {pulse_cycle} in ROW(1); MARK waited without a credit to cycle {now}"
    )

    following = env.tile(image(env, "ramp_d", after, seed=191), after, "after the full-FIFO ABORT")
    env.source.start([following])
    await release_ready(env)
    await wait_closed(env, label)
    aborted = expected_tile(env, label)
    assert aborted.received - 1 == handed, (
        f"{label}: {aborted.received - 1} beats before the marker, {handed} were in the FIFO"
    )
    await env.finish()
    assert fifo.largest_fill() <= OUT_FIFO_DEPTH, f"FIFO fill reached {fifo.largest_fill()}"
    await env.check_active(after, "after the full-FIFO ABORT")
    await env.check_sticky(STICKY_TILE_DONE | STICKY_ABORT_DONE, label)
    await check_counts(env, 1, 1, label)


@cocotb.test()
async def test_marker_short_fifo_full(dut):
    """coef_ready low from the transfer that leaves exactly 32 beats of a tile
    to come: they fill the FIFO, the tile's boundary opens LOAD, and a short
    tile then asks for a marker with every credit held. The marker waits in
    MARK; after coef_ready rises the first tile completes exactly, then the
    marker, then the next tile exact."""
    cfg = FULL_FIFO_SET
    total = cfg.width * cfg.height
    env = await start_env(dut, 3 * tile_cycles(cfg) + 10 * FULL_HOLD_CYCLES + 20000)
    trace = PhaseTrace(env)
    fifo = FifoTrace(env)
    await env.begin(cfg)
    first = env.tile(image(env, "noise", cfg, seed=192), cfg, "tile filling the FIFO")
    short_pixels = image(env, "noise", cfg, seed=193)
    env.expected(short_pixels, cfg)
    short = short_segment(short_pixels, env.pix_w, 20, "short with the FIFO full")
    env.scoreboard.expect_marker(short.label)
    following = env.tile(image(env, "checker_4", cfg, seed=194), cfg, "after the short tile")
    held = hold_ready_low_after(env, first.label, total - OUT_FIFO_DEPTH)
    env.source.start([first, short, following])

    _, _, mark_cycle = await wait_for_phase(env, entered(PHASE_MARK), short.label)
    assert held, "bench: coef_ready not yet held low when the marker was asked for"
    tile = expected_tile(env, first.label)
    assert tile.received == total - OUT_FIFO_DEPTH, (
        f"{first.label}: {tile.received} beats out, expected {total - OUT_FIFO_DEPTH} with coef_ready low"
    )
    assert fifo.entered == total, f"{first.label}: {fifo.entered} of {total} beats handed to the output unit"
    assert len(env.monitor.pixels) == total + len(short.words), (
        f"{len(env.monitor.pixels)} pixels taken, expected the first tile and the short one"
    )
    now = await check_marker_waits(env, trace, fifo, mark_cycle, total, short.label)
    env.log.info(
        f"{short.label}: coef_ready low after cycle {held[0]}, {total - OUT_FIFO_DEPTH} of the first tile's "
        f"{total} beats out; its last {OUT_FIFO_DEPTH} fill the FIFO; MARK from cycle {mark_cycle} waited "
        f"without a credit to cycle {now}"
    )

    await release_ready(env)
    await env.finish()
    assert fifo.largest_fill() <= OUT_FIFO_DEPTH, f"FIFO fill reached {fifo.largest_fill()}"
    await env.check_sticky(STICKY_SHORT_ERR | STICKY_ABORT_DONE | STICKY_TILE_DONE, short.label)
    await check_counts(env, 2, 1, short.label)
