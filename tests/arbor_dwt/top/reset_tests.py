"""Top-level cocotb tests of arbor-dwt's reset in operation: rst_n in LOAD, in
the row pass under backpressure, in MARK, DISCARD, BOUND and DRAIN; after
each release the block is idle with reset values and the next programmed
tile is exact.
"""

import cocotb

from arbor_dwt.model.dwt_model import TileConfig, emission_order
from arbor_dwt.tb.apb_regs import (
    CMD_ABORT,
    CMD_START,
    PHASE_BOUND,
    PHASE_DISCARD,
    PHASE_DRAIN,
    PHASE_IDLE,
    PHASE_MARK,
    PHASE_ROW,
    REG_CMD,
    STICKY_ALL,
    STICKY_TILE_DONE,
)
from arbor_dwt.tb.env import with_changes
from arbor_dwt.tb.pixels import long_segment, short_segment, tile_segment
from arbor_dwt.top.common import (
    PhaseTrace,
    check_counts,
    describe_phase,
    entered,
    image,
    reset_and_check,
    start_env,
    tile_cycles,
    wait_beats_of,
    wait_closed,
    wait_for_phase,
    wait_pixels,
)

# The credit pool: at most this many beats are created and not yet
# transferred (the specification, section Flow control and credits).
OUT_CREDITS = 32

# ---------------------------------------------------------------------------
# Reset in LOAD and in the passes
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_reset_in_load(dut):
    """rst_n in the middle of a tile's LOAD: idle with reset values after
    release, and the next programmed tile is correct."""
    first = TileConfig(16, 16, 2)
    loading = TileConfig(32, 32, 2, signed=True)
    after = TileConfig(16, 8, 1, rct=False)
    env = await start_env(dut, 2 * tile_cycles(first) + tile_cycles(loading, 2) + tile_cycles(after) + 10000)
    await env.regs.write_irq_en(STICKY_TILE_DONE)
    await env.begin(first)
    env.source.start([env.tile(image(env, "noise", first, seed=170), first, "before reset")])
    await wait_pixels(env, 1)
    await env.regs.write_shadow(loading)
    await env.regs.cmd_update()
    await wait_closed(env, "before reset")
    pixels = image(env, "noise", loading, seed=171)
    env.source.start([tile_segment(pixels, env.pix_w, "cut by reset", gap_prob=0.3, seed=3)])
    env.scoreboard.expect_tile(env.expected(pixels, loading), "cut by reset")
    await wait_pixels(env, first.width * first.height + 300)
    await env.cycles(1)
    assert int(dut.irq.value) == 1, "irq low before the reset"
    await reset_and_check(env, "reset in LOAD")

    await env.begin(after)
    env.source.start([env.tile(image(env, "ramp_d", after, seed=172), after, "after reset")])
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "after reset")
    await check_counts(env, 1, 0, "after reset")


@cocotb.test()
async def test_reset_in_passes(dut):
    """rst_n during the row pass with beats flowing and coef_ready low: the
    beats before it are a prefix of the expected stream; after release the
    block is idle with reset values, and the next programmed tile is correct."""
    cut = TileConfig(32, 32, 3)
    after = TileConfig(64, 64, 3, signed=True)
    env = await start_env(dut, tile_cycles(cut) + tile_cycles(after) + 10000)
    await env.begin(cut)
    env.source.start([env.tile(image(env, "noise", cut, seed=180), cut, "cut by reset")])
    await wait_beats_of(env, "cut by reset", 50)
    env.sink.hold_low()
    await env.cycles(100)
    # The reset lands in ROW(1). STATUS reads ROW at level 1; and from the
    # port: only row passes make beats and every beat so far is of level 1,
    # and the credits let ROW(1) create at most OUT_CREDITS beats beyond
    # those transferred, too few for its last read, so with coef_ready low
    # it cannot end before the reset.
    status = await env.regs.read_status()
    assert status.busy == 1 and (status.phase, status.level) == (PHASE_ROW, 1), (
        f"STATUS busy {status.busy} phase {describe_phase(status.phase, status.level)} before the reset, "
        f"expected ROW(1)"
    )
    beats = [beat for _, beat in env.monitor.beats]
    level_one_beats = sum(1 for entry in emission_order(cut) if entry[0] == 1)
    assert beats and all(beat.level == 1 and beat.abort == 0 for beat in beats), (
        f"beats before the reset of levels {sorted({beat.level for beat in beats})}, expected level 1 only"
    )
    assert len(beats) + OUT_CREDITS < level_one_beats, (
        f"bench: {len(beats)} beats transferred, ROW(1) could have created all {level_one_beats} of its beats"
    )
    await reset_and_check(env, "reset in ROW(1)")
    env.sink.always_ready()

    await env.begin(after)
    env.source.start([env.tile(image(env, "noise", after, seed=181), after, "after reset")])
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "after reset")
    await check_counts(env, 1, 0, "after reset")


# ---------------------------------------------------------------------------
# Reset in the short phases
# ---------------------------------------------------------------------------
#
# MARK, BOUND and DRAIN last a few cycles and DISCARD only as long as the
# pixels it drops. Each reset below is timed from the sequencer's phase, read
# in every cycle right after the rising edge, and asserted at once.


async def reset_in_phase(env, accept, what):
    """Reset in the first cycle whose phase accept() takes (see wait_for_phase),
    asserted just after the rising edge that begins it, so that no transfer
    completes in that cycle; then check idle ports and reset values. Returns
    that cycle."""
    phase, level, cycle = await wait_for_phase(env, accept, what, settled=False)
    env.dut.rst_n.value = 0
    env.log.info(f"{what}: rst_n asserted in cycle {cycle}, phase {describe_phase(phase, level)}")
    await reset_and_check(env, what)
    return cycle


async def check_next_tile(env, cfg, seed, what):
    """After a reset: a newly programmed tile is exact, TILE_DONE alone is set
    and the counters count from zero."""
    await env.begin(cfg)
    env.source.start([env.tile(image(env, "ramp_d", cfg, seed=seed), cfg, f"after {what}")])
    await env.finish()
    await env.check_active(cfg, f"after {what}")
    await env.check_sticky(STICKY_TILE_DONE, f"after {what}")
    await check_counts(env, 1, 0, f"after {what}")


async def run_before_reset(env, cfg, next_cfg, seed):
    """A good tile with every interrupt enabled and an UPDATE to next_cfg that
    applies at its boundary: the reset then has an interrupt, sticky bits,
    counts and a changed active set to clear."""
    await env.regs.write_irq_en(STICKY_ALL)
    await env.begin(cfg)
    env.source.start([env.tile(image(env, "noise", cfg, seed=seed), cfg, "before the reset")])
    await wait_pixels(env, len(env.monitor.pixels) + 1)
    await env.regs.write_shadow(next_cfg)
    await env.regs.cmd_update()
    await wait_closed(env, "before the reset")
    await env.cycles(3)
    assert int(env.dut.irq.value) == 1, "irq low with TILE_DONE set and enabled"


def markers_after(env, cycle):
    return [beat_cycle for beat_cycle, beat in env.monitor.beats if beat_cycle > cycle and beat.abort]


@cocotb.test()
async def test_reset_in_mark(dut):
    """rst_n while the sequencer is in MARK after a short tile, before its
    marker is written: after release idle with reset values, no marker, and the
    next programmed tile is exact."""
    cfg = TileConfig(16, 16, 2)
    changed = with_changes(cfg, levels=1, signed=True)
    after = TileConfig(32, 8, 1, rct=False, gray=True)
    env = await start_env(dut, 2 * tile_cycles(cfg) + tile_cycles(after) + 10000)
    await run_before_reset(env, cfg, changed, seed=200)
    short_pixels = image(env, "noise", changed, seed=201)
    env.expected(short_pixels, changed)
    short = short_segment(short_pixels, env.pix_w, 30, "short")
    env.scoreboard.expect_marker(short.label)
    env.source.start([short])
    await reset_in_phase(env, entered(PHASE_MARK), "reset in MARK")
    assert not markers_after(env, 0), "a marker transferred although the reset came in MARK"
    await check_next_tile(env, after, 202, "reset in MARK")


@cocotb.test()
async def test_reset_in_discard(dut):
    """rst_n in DISCARD after a long tile's marker has left, pixels still being
    dropped: after release idle with reset values, and the next programmed
    tile is exact."""
    cfg = TileConfig(16, 16, 2, rct=False)
    changed = with_changes(cfg, levels=1, signed=True)
    after = TileConfig(16, 32, 2, signed=True)
    env = await start_env(dut, 3 * tile_cycles(cfg, 2) + tile_cycles(after) + 10000)
    await run_before_reset(env, cfg, changed, seed=210)
    long_pixels = image(env, "noise", changed, seed=211)
    env.expected(long_pixels, changed)
    extra_words = tile_segment(image(env, "noise", changed, seed=212), env.pix_w).words
    long_tile = long_segment(long_pixels, env.pix_w, extra_words, "long", gap_prob=0.3, seed=5)
    env.scoreboard.expect_marker(long_tile.label)
    taken_before = len(env.monitor.pixels)
    env.source.start([long_tile])
    await wait_closed(env, long_tile.label)
    await reset_in_phase(env, entered(PHASE_DISCARD), "reset in DISCARD")
    taken = len(env.monitor.pixels) - taken_before
    assert taken < len(long_tile.words), f"bench: all {taken} pixels of the long tile taken before the reset"
    await check_next_tile(env, after, 213, "reset in DISCARD")


@cocotb.test()
async def test_reset_in_bound(dut):
    """rst_n in BOUND while START validates a set, and in BOUND at a tile
    boundary validating a pending UPDATE: after each release idle with reset
    values (the active set back to reset, not the validated one), and the next
    programmed tile is exact."""
    changed = TileConfig(32, 16, 1, rct=False, signed=True)
    after = TileConfig(16, 16, 2)
    env = await start_env(dut, 4 * tile_cycles(after) + 10000)
    await env.regs.write_irq_en(STICKY_ALL)
    await env.regs.write_shadow(changed)
    env.regs.write_nowait(REG_CMD, CMD_START)
    await reset_in_phase(env, entered(PHASE_BOUND, after=PHASE_IDLE), "reset in BOUND at START")
    await check_next_tile(env, after, 220, "reset in BOUND at START")

    # Enabled and waiting in LOAD with `after` active: one more tile, an
    # UPDATE pending at its boundary.
    await env.regs.write_irq_en(STICKY_ALL)
    env.source.start([env.tile(image(env, "noise", after, seed=221), after, "tile before the boundary")])
    await wait_pixels(env, len(env.monitor.pixels) + 1)
    await env.regs.write_shadow(changed)
    await env.regs.cmd_update()
    await reset_in_phase(env, entered(PHASE_BOUND, after=PHASE_DRAIN), "reset in BOUND at a boundary")
    await check_next_tile(env, after, 222, "reset in BOUND at a boundary")


@cocotb.test()
async def test_reset_in_drain(dut):
    """rst_n in the DRAIN after the row pass of level 1 (beats flowing, LL
    words being written), and in the DRAIN that flushes the passes after an
    ABORT in ROW(1): after each release idle with reset values, no marker, and
    the next programmed tile is exact."""
    cfg = TileConfig(32, 32, 2)
    changed = with_changes(cfg, rct=False, signed=True)
    after = TileConfig(32, 16, 2, rct=False)
    env = await start_env(dut, 3 * tile_cycles(cfg) + 3 * tile_cycles(after) + 10000)
    trace = PhaseTrace(env)
    await run_before_reset(env, cfg, changed, seed=230)
    env.source.start([env.tile(image(env, "noise", changed, seed=231), changed, "cut in the DRAIN")])
    await reset_in_phase(env, entered(PHASE_DRAIN, 1, after=PHASE_ROW), "reset in the DRAIN after ROW(1)")
    await check_next_tile(env, after, 232, "reset in the DRAIN after ROW(1)")

    # Enabled and waiting in LOAD with `after` active: a tile aborted in ROW(1).
    label = "cut in the flush"
    aborted_pixels = image(env, "noise", after, seed=233)
    env.scoreboard.expect_aborted(env.expected(aborted_pixels, after), label)
    env.source.start([tile_segment(aborted_pixels, env.pix_w, label)])
    await wait_for_phase(env, entered(PHASE_ROW, 1), "row pass of the tile to abort")
    accesses_before = len(env.monitor.apb_accesses)
    env.regs.write_nowait(REG_CMD, CMD_ABORT)
    reset_cycle = await reset_in_phase(env, entered(PHASE_DRAIN, 1, after=PHASE_ROW), "reset in the flush")
    access = env.monitor.apb_accesses[accesses_before]
    assert access.write and (access.addr, access.wdata) == (REG_CMD, CMD_ABORT), f"bench: APB access {access}"
    pulse_cycle = access.cycle + 1
    assert trace.at(pulse_cycle) == (PHASE_ROW, 1) and pulse_cycle < reset_cycle <= pulse_cycle + 4, (
        f"ABORT pulsed in cycle {pulse_cycle} in {describe_phase(*trace.at(pulse_cycle))}, reset in the "
        f"DRAIN of cycle {reset_cycle}: expected the flush right after an ABORT in ROW(1)"
    )
    assert not markers_after(env, pulse_cycle), "a marker transferred although the reset came in the flush"
    await check_next_tile(env, after, 234, "reset in the flush")
