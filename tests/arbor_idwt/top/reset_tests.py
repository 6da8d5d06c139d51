"""Top-level cocotb tests of arbor_idwt's reset in operation: rst_n in LOAD,
in the passes (COL(L), ROW(1) with pix_ready low and with pixels flowing,
COL(1), the flush, and DRAIN),
in DISCARD, in MARK and in BOUND while the bitmap clear runs. After each
release the block is idle with reset values, and the next programmed tile
is exact, also when it writes the positions the cut tile had marked in the
occupancy bitmap (the clear after reset runs first).
"""

import cocotb

from arbor_idwt.model import idwt_model
from arbor_idwt.model.idwt_model import CAUSE_TAG, ORDER_RANDOM, TileConfig
from arbor_idwt.tb.apb_regs import (
    PHASE_BOUND,
    PHASE_COL,
    PHASE_DISCARD,
    PHASE_DRAIN,
    PHASE_LOAD,
    PHASE_MARK,
    PHASE_ROW,
    STICKY_TILE_DONE,
)
from arbor_idwt.tb.coefs import beat_run
from arbor_idwt.top.common import (
    check_counts,
    describe_phase,
    good_tile,
    image,
    in_phase,
    reset_and_check,
    send,
    stall_with_full_fifo,
    start_env,
    tile_cycles,
    wait_closed,
    wait_for_phase,
    wait_until,
)
from arbor_idwt.top.error_tests import forward, with_fields
from cases import idwt_cases

SEED = idwt_cases.DIRECTED_SEEDS["reset"]


async def reset_in(env, accept, what, max_cycles):
    """rst_n asserted in the first cycle of a phase accept() takes, then the
    checks of a block just out of reset."""
    phase, level, _ = await wait_for_phase(env, accept, what, max_cycles=max_cycles, settled=False)
    env.log.info(f"{what}: reset asserted in {describe_phase(phase, level)}")
    await reset_and_check(env, what)


async def check_next_tile(env, cfg, pixels, what, order=ORDER_RANDOM):
    """After a reset: START with cfg and one exact tile of these pixels."""
    await env.begin(cfg)
    run = env.tile(pixels, cfg, what, order=order, order_seed=SEED)
    await send(env, [run])
    await wait_closed(env, what, max_cycles=tile_cycles(cfg, 3))
    await env.check_sticky(STICKY_TILE_DONE, what)
    await check_counts(env, 1, 0, what)


@cocotb.test()
async def test_reset_in_load(dut):
    """rst_n in the middle of a tile's LOAD (beats with gaps, irq high): idle
    with reset values after release; the same tile sent again after START is
    exact, so no bitmap bit of the cut tile survived the reset."""
    first = TileConfig(16, 16, 2)
    loading = TileConfig(32, 32, 2, signed=True)
    env = await start_env(dut, 2 * tile_cycles(first) + 3 * tile_cycles(loading, 2) + 10000)
    await env.regs.write_irq_en(STICKY_TILE_DONE)
    await env.begin(first)
    # The UPDATE is written in LOAD, so the boundary after the first tile applies it.
    await env.regs.write_shadow(loading)
    await env.regs.cmd_update()
    run = good_tile(env, first, "before reset", SEED)
    await send(env, [run])
    await wait_closed(env, run.label, max_cycles=tile_cycles(first, 2))
    pixels = image(env, "noise", loading, SEED + 1)
    beats = env.forward_beats(pixels, loading, ORDER_RANDOM, SEED)
    env.source.start([beat_run(beats, "cut by reset", gap_prob=0.3, seed=SEED + 2)])
    await wait_until(env, lambda: len(env.monitor.beats) >= 256 + 600, tile_cycles(loading, 2), "600 beats")
    assert int(dut.irq.value) == 1, "irq low before the reset"
    await reset_in(env, in_phase(PHASE_LOAD), "reset in LOAD", 10)
    await check_next_tile(env, loading, pixels, "the cut tile again after reset")
    await env.finish()


@cocotb.test()
async def test_reset_in_passes(dut):
    """rst_n in COL(L), in ROW(1) with pix_ready low (FIFO full, reads waiting
    for credits), in ROW(1) with pixels flowing (what came before it is a
    prefix of the tile's stream), in COL(1), the flush, and in DRAIN: each
    time idle with reset values after release, and the next tile exact."""
    cfg = TileConfig(32, 32, 3)
    points = [
        ("COL(3)", in_phase(PHASE_COL, 3), True, 30),
        ("ROW(1) with pix_ready low", in_phase(PHASE_ROW, 1), False, 300),
        ("ROW(1) with pixels flowing", in_phase(PHASE_ROW, 1), True, 100),
        ("COL(1), the flush", in_phase(PHASE_COL, 1), True, 10),
        ("DRAIN", in_phase(PHASE_DRAIN), True, 0),
    ]
    env = await start_env(dut, len(points) * 3 * tile_cycles(cfg, 2) + 20000)
    for index, (name, accept, ready, delay) in enumerate(points):
        await env.begin(cfg)
        run = good_tile(env, cfg, f"cut in {name}", SEED + 10 + index, order=ORDER_RANDOM)
        if not ready:
            env.sink.hold_low()
        env.source.start([run])
        await wait_for_phase(env, accept, name, max_cycles=tile_cycles(cfg, 2))
        await env.cycles(delay)
        await reset_in(env, accept, f"reset in {name}", 10)
        tile = env.scoreboard.tile(run.label)
        env.log.info(f"reset in {name}: {tile.received if tile else 0} pixels of the cut tile out")
        env.sink.always_ready()
        await check_next_tile(env, cfg, image(env, "ramp_d", cfg, SEED + 20 + index), f"after reset in {name}")
        await reset_and_check(env, f"clean reset after {name}")
    await env.finish()


@cocotb.test()
async def test_reset_in_discard_mark_bound(dut):
    """rst_n in DISCARD (a discarded tile's end not yet seen), in MARK (the
    marker waiting behind a full FIFO) and in BOUND (START just after reset,
    the bitmap clear running): idle with reset values, next tile exact."""
    cfg = TileConfig(16, 16, 2)
    total = cfg.width * cfg.height
    env = await start_env(dut, 12 * tile_cycles(cfg, 3) + 20000)

    # DISCARD: a bad tag at beat 30, the source stops at beat 60.
    await env.begin(cfg)
    beats = with_fields(forward(env, cfg, SEED + 30), 30, level=0)
    outcomes = env.expect_stream(beats, cfg, "discarded")
    assert outcomes[0].cause == CAUSE_TAG
    await send(env, [beat_run(beats[:60], "to the discard")])
    await reset_in(env, in_phase(PHASE_DISCARD), "reset in DISCARD", 2000)
    await check_next_tile(env, cfg, image(env, "noise", cfg, SEED + 31), "after reset in DISCARD")

    # MARK: the tile before leaves 33 pixels waiting, so the marker has no credit.
    full = good_tile(env, cfg, "tile filling the FIFO", SEED + 32)
    marker_beats = forward(env, cfg, SEED + 33)[:20] + [idwt_model.abort_marker()]
    env.scoreboard.expect_marker("marker cut by reset")
    stall_with_full_fifo(env, total)
    env.source.start([full, beat_run(marker_beats, "marker tile")])
    await reset_in(env, in_phase(PHASE_MARK), "reset in MARK", tile_cycles(cfg, 3))
    env.sink.always_ready()
    await check_next_tile(env, cfg, image(env, "noise", cfg, SEED + 34), "after reset in MARK")

    # BOUND: START at once after a reset, while the bitmap clear runs.
    await reset_and_check(env, "reset before BOUND")
    await env.begin(cfg)
    await reset_in(env, in_phase(PHASE_BOUND), "reset in BOUND", 200)
    await check_next_tile(env, cfg, image(env, "noise", cfg, SEED + 35), "after reset in BOUND")
    await env.finish()
