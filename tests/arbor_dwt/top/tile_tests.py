"""Top-level cocotb tests of arbor-dwt's tiles, every beat checked against the
reference model: the named cases of the case list, the specification's
smallest example, output backpressure and the cycle budget.
"""

import cocotb
import numpy as np

from cases import top_cases
from arbor_dwt.model.dwt_model import (
    BAND_HH,
    BAND_HL,
    BAND_LH,
    BAND_LL,
    BAND_NAMES,
    LANES_GRAY,
    TileConfig,
    max_abs_coefficient,
)
from arbor_dwt.tb.apb_regs import (
    CMD_START,
    REG_CFG,
    REG_CMD,
    REG_SIZE,
    STICKY_TILE_DONE,
    cfg_word,
    encode_cfg,
    encode_size,
    size_word,
)
from arbor_dwt.tb.env import BUDGET_BOUNDARY, BUDGET_LAST_PIXEL_TO_FINAL_BEAT, DwtEnv, describe_cfg
from arbor_dwt.top.common import (
    check_counts,
    check_waiting_for_pixels,
    image,
    start_env,
    tile_cycles,
    wait_closed,
    wait_pixels,
)

# ---------------------------------------------------------------------------
# Bit-exact tiles from the case list
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_case(dut):
    """One named case of the case list (+case=<name>): the tile bit-exact."""
    case = top_cases.by_name(cocotb.plusargs["case"])
    cfg = case.config
    env = DwtEnv(dut)
    assert case.pix_w == env.pix_w, f"case {case.name} needs PIX_W={case.pix_w}, the build has {env.pix_w}"
    env.start_watchdog(tile_cycles(cfg) + 5000)
    await env.reset()
    pixels = case.pixels()
    await env.begin(cfg)
    segment = env.tile(pixels, cfg, f"{case.name} ({describe_cfg(cfg)}, {case.kind})")
    largest = max_abs_coefficient(segment.expected)
    env.log.info(
        f"largest |coefficient| of {case.name}: {largest}, COEF_W {env.params.coef_w} "
        f"holds up to {(1 << (env.params.coef_w - 1)) - 1}"
    )
    env.source.start([segment])
    await env.finish()
    env.report_cycles()
    await env.check_sticky(STICKY_TILE_DONE, case.name)
    await check_counts(env, 1, 0, case.name)
    await check_waiting_for_pixels(env, case.name)


# ---------------------------------------------------------------------------
# The specification's smallest example
# ---------------------------------------------------------------------------

# Section Lifting: an 8 x 8 GRAY tile at one level, sample (0, 0) = 2 and
# every other sample 0. The column pass gives L = 2 in row 0 and H = -1 in
# row 1 of column 0; the row pass then gives these, every other coefficient
# 0 (rows first would give HL(0,0) = 0 and LH(0,0) = -1).
SMALLEST_EXAMPLE_COEFS = {BAND_LL: 2, BAND_HL: -1, BAND_LH: 0, BAND_HH: 1}
# CFG: ENABLE [0], SIGNED [1], RCT [2] = 0, GRAY [3], LEVELS [11:8] = 1.
SMALLEST_EXAMPLE_CFG_WORD = 0x0000010B
# SIZE: WIDTH [15:0] = 8, HEIGHT [31:16] = 8.
SMALLEST_EXAMPLE_SIZE_WORD = 0x00080008
# pix_data of pixel 0: lane 0 = +2 (a signed PIX_W-bit code), lanes 1, 2 zero.
SMALLEST_EXAMPLE_PIXEL0 = 0x000002


@cocotb.test()
async def test_spec_smallest_example(dut):
    """Reset; CFG = 0x10B, SIZE = 0x00080008, CMD = START by raw APB writes;
    64 pixels one per clock, pixel 0 lane 0 = +2, the rest 0, coef_ready
    high: every beat (order, data, tags) against the model, and LL 2, HL -1,
    LH 0, HH 1 at level 1 (0, 0), every other coefficient 0."""
    cfg = TileConfig(8, 8, 1, signed=True, rct=False, gray=True)
    # The raw words are those of the register map for this set.
    assert SMALLEST_EXAMPLE_CFG_WORD == encode_cfg(True, True, False, True, 1) == cfg_word(cfg)
    assert SMALLEST_EXAMPLE_SIZE_WORD == encode_size(8, 8) == size_word(cfg)
    env = await start_env(dut, tile_cycles(cfg) + 5000)
    pixels = np.zeros((8, 8, 3), dtype=np.int64)
    pixels[0, 0, 0] = 2
    label = "smallest example 8x8 L1 gray signed"
    segment = env.tile(pixels, cfg, label)
    assert segment.words[0] == SMALLEST_EXAMPLE_PIXEL0 and not any(segment.words[1:])
    assert segment.last_flags == [0] * 63 + [1]
    await env.regs.write(REG_CFG, SMALLEST_EXAMPLE_CFG_WORD)
    await env.regs.write(REG_SIZE, SMALLEST_EXAMPLE_SIZE_WORD)
    await env.regs.write(REG_CMD, CMD_START)
    beats_before = len(env.monitor.beats)
    pixels_before = len(env.monitor.pixels)
    env.source.start([segment])
    await env.finish()
    taken = env.monitor.pixels[pixels_before:]
    assert len(taken) == 64 and [pixel.last for pixel in taken] == [0] * 63 + [1]
    assert taken[-1].cycle - taken[0].cycle == 63, "pixels not taken one per clock"
    beats = [beat for _, beat in env.monitor.beats[beats_before:]]
    assert len(beats) == 64, f"{len(beats)} beats, expected 64"
    # The specification's values, independent of the model the scoreboard used.
    for index, beat in enumerate(beats):
        name = f"beat {index} {BAND_NAMES[beat.band]}({beat.row},{beat.col})"
        assert beat.level == 1 and beat.lanes == LANES_GRAY and not beat.abort, name
        assert tuple(beat.data[1:]) == (0, 0), name
        want = SMALLEST_EXAMPLE_COEFS[beat.band] if (beat.row, beat.col) == (0, 0) else 0
        assert beat.data[0] == want, f"{name}: {beat.data[0]}, expected {want}"
        assert beat.last == int(index == 63), name
    # Emission order (row pass of the last level): row 0 LL(0,n), HL(0,n);
    # row 1 LH(0,n), HH(0,n); the final beat HH(3,3).
    heads = [(beat.band, beat.row, beat.col) for beat in beats]
    assert heads[:4] == [(BAND_LL, 0, 0), (BAND_HL, 0, 0), (BAND_LL, 0, 1), (BAND_HL, 0, 1)], heads[:4]
    assert heads[8:10] == [(BAND_LH, 0, 0), (BAND_HH, 0, 0)], heads[8:10]
    assert heads[-1] == (BAND_HH, 3, 3), heads[-1]
    await env.check_sticky(STICKY_TILE_DONE, label)
    await check_counts(env, 1, 0, label)
    await check_waiting_for_pixels(env, label)


# ---------------------------------------------------------------------------
# Output backpressure
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_backpressure_rows(dut):
    """coef_ready low for a whole tile row and far longer, and low through
    whole passes: the block stalls, nothing is lost, every beat is right."""
    big = TileConfig(64, 64, 3)
    small = TileConfig(32, 16, 2, rct=False, signed=True)
    env = await start_env(dut, tile_cycles(big, 3) + tile_cycles(small, 2) + 30000)
    await env.begin(big)
    first = env.tile(image(env, "noise", big, seed=31), big, "64x64 with row-long stalls")
    second = env.tile(image(env, "ramp_v", small, seed=32), small, "32x16 stalled 6000 cycles")
    env.sink.pattern([(0, big.width), (1, 16), (0, 3 * big.width), (1, 40), (0, 1500), (1, 200), (0, 65), (1, 1)])
    env.source.start([first, second])
    await wait_pixels(env, 1)
    await env.regs.write_shadow(small)
    await env.regs.cmd_update()
    await wait_closed(env, first.label)
    env.sink.hold_low()
    await wait_pixels(env, big.width * big.height + small.width * small.height)
    await env.cycles(6000)
    assert int(dut.coef_valid.value) == 1, "no beat waiting after 6000 stalled cycles"
    env.sink.always_ready()
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "row-long backpressure")
    await check_counts(env, 2, 0, "row-long backpressure")


@cocotb.test()
async def test_backpressure_random(dut):
    """Random coef_ready and random pixel gaps at fixed seeds, three sets."""
    sets = [
        (TileConfig(32, 32, 3), 0.3, 0.4),
        (TileConfig(64, 8, 1, rct=False, gray=True), 0.1, 0.8),
        (TileConfig(16, 16, 2, rct=False, signed=True), 0.5, 0.2),
    ]
    env = await start_env(dut, sum(tile_cycles(cfg, 6) for cfg, _, _ in sets) + 20000)
    await env.begin(sets[0][0])
    segments = []
    for index, (cfg, gap, _) in enumerate(sets):
        segment = env.tile(image(env, "noise", cfg, seed=41 + index), cfg, f"random {describe_cfg(cfg)}")
        segment.gap_prob, segment.seed = gap, 141 + index
        segments.append(segment)
    env.source.start(segments)
    taken = 0
    for index, (cfg, _, ready_prob) in enumerate(sets):
        env.sink.random_ready(ready_prob, seed=241 + index)
        await wait_pixels(env, taken + 1)
        taken += cfg.width * cfg.height
        if index + 1 < len(sets):
            await env.regs.write_shadow(sets[index + 1][0])
            await env.regs.cmd_update()
        await wait_closed(env, segments[index].label)
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "random backpressure")


# ---------------------------------------------------------------------------
# Cycle budget
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_cycle_budget(dut):
    """64x64 at three levels, coef_ready high: one pixel per clock, last pixel
    to final beat within 12,000 cycles, final beat to pix_ready within 16
    cycles with and without a configuration change, and a change adding at
    most 16 cycles between two tiles."""
    first = TileConfig(64, 64, 3)
    changed = TileConfig(64, 64, 3, signed=True, rct=False)
    env = await start_env(dut, 3 * tile_cycles(first) + 10000)
    await env.begin(first)
    segments = [
        env.tile(image(env, "noise", first, seed=51), first, "tile 1 (then a change)"),
        env.tile(image(env, "noise", changed, seed=52), changed, "tile 2 (then no change)"),
        env.tile(image(env, "ramp_d", changed, seed=53), changed, "tile 3"),
    ]
    env.source.start(segments)
    await wait_pixels(env, 1)
    await env.regs.write_shadow(changed)
    await env.regs.cmd_update()
    await env.finish()
    timings = env.report_cycles()
    assert len(timings) == 3, f"expected three tiles, measured {len(timings)}"
    failures = []
    for timing in timings:
        label = segments[timing.index].label
        load_cycles = timing.last_pixel - timing.first_pixel + 1
        if load_cycles != 4096 or timing.ready_cycles != 4096:
            failures.append(f"{label}: 4096 pixels took {load_cycles} cycles, pix_ready high {timing.ready_cycles}")
        latency = timing.final_beat - timing.last_pixel
        if latency > BUDGET_LAST_PIXEL_TO_FINAL_BEAT:
            failures.append(f"{label}: last pixel to final beat {latency} > {BUDGET_LAST_PIXEL_TO_FINAL_BEAT}")
        if timing.boundary is None or timing.boundary > BUDGET_BOUNDARY:
            failures.append(f"{label}: final beat to pix_ready {timing.boundary} > {BUDGET_BOUNDARY}")
    # pix_ready can rise before the final beat has left the FIFO, so the
    # boundary is also measured as what a change adds to the gap between two
    # tiles of the same size: tile 1 -> 2 applies a change, tile 2 -> 3 none.
    gap_change = timings[1].first_pixel - timings[0].last_pixel
    gap_same = timings[2].first_pixel - timings[1].last_pixel
    change_cost = gap_change - gap_same
    env.log.info(
        f"cycles last pixel to next first pixel: {gap_change} with a change, {gap_same} without; "
        f"the change costs {change_cost} (target <= {BUDGET_BOUNDARY})"
    )
    if change_cost > BUDGET_BOUNDARY:
        failures.append(f"a configuration change costs {change_cost} cycles > {BUDGET_BOUNDARY}")
    assert not failures, "cycle budget missed: " + "; ".join(failures)
