"""Top-level cocotb tests of arbor_idwt's tiles, every pixel checked against
the reference model: the named cases of the case list (sizes, modes, beat
orders, clamping), pixel backpressure held for whole rows and random, and
the cycle budget.
"""

import cocotb

from arbor_idwt.model.idwt_model import (
    BAND_HH,
    BAND_HL,
    BAND_LH,
    BAND_LL,
    LANES_GRAY,
    ORDER_EMISSION,
    ORDER_RANDOM,
    ORDER_RESOLUTION,
    TileConfig,
)
from arbor_idwt.tb.apb_regs import (
    CMD_START,
    REG_CFG,
    REG_CMD,
    REG_SIZE,
    STICKY_CLIP,
    STICKY_TILE_DONE,
    cfg_word,
    size_word,
)
from arbor_idwt.tb.env import (
    BUDGET_BOUNDARY,
    BUDGET_CHANGE_COST,
    BUDGET_LAST_BEAT_TO_LAST_PIXEL,
    describe_cfg,
)
from arbor_idwt.top.common import (
    check_counts,
    check_waiting_for_beats,
    good_tile,
    start_env,
    tile_cycles,
    wait_closed,
    wait_pixels,
    wait_until,
)
from cases import idwt_cases

SEED = idwt_cases.DIRECTED_SEEDS["backpressure"]
BUDGET_SEED = idwt_cases.DIRECTED_SEEDS["budget"]

# ---------------------------------------------------------------------------
# Bit-exact tiles from the case list
# ---------------------------------------------------------------------------


def requested_cases():
    """The cases of +group=<name>, or the one case of +case=<name>."""
    if "group" in cocotb.plusargs:
        return idwt_cases.group_by_name(cocotb.plusargs["group"])
    return [idwt_cases.by_name(cocotb.plusargs["case"])]


@cocotb.test()
async def test_cases(dut):
    """The cases of one group of the case list (+group=<name>, or one case,
    +case=<name>) back to back, each change written while the tile before
    it loads: every tile bit-exact, TILE_DONE each time, and CLIP exactly when
    the model clamps or saturates in that tile."""
    cases = requested_cases()
    env = await start_env(dut, sum(tile_cycles(case.config, 2) for case in cases) + 5000)
    for case in cases:
        assert case.pix_w == env.pix_w, f"case {case.name} needs PIX_W={case.pix_w}, the build has {env.pix_w}"
    await env.begin(cases[0].config)
    runs = []
    for case in cases:
        cfg = case.config
        label = f"{case.name} ({describe_cfg(cfg)}, {case.kind}, {case.order} order)"
        runs.append(env.run_of(case.beats(env.params), cfg, label))
        outcome = runs[-1].expected
        env.log.info(f"{case.name}: the model clamps {outcome.clamped} samples, saturates {outcome.saturated} results")
    env.source.start(runs)
    beats_before = 0
    for index, (case, run) in enumerate(zip(cases, runs, strict=True)):
        await wait_until(
            env, lambda: len(env.monitor.beats) > beats_before, tile_cycles(case.config), f"first beat of {case.name}"
        )
        if index + 1 < len(cases) and cases[index + 1].config != case.config:
            await env.regs.write_shadow(cases[index + 1].config)
            await env.regs.cmd_update()
        await wait_closed(env, run.label, max_cycles=tile_cycles(case.config, 2))
        beats_before += len(run.words)
        await env.check_sticky(STICKY_TILE_DONE | (STICKY_CLIP if run.expected.clip else 0), case.name)
    await env.finish()
    env.report_cycles()
    await check_counts(env, len(cases), 0, "case list")
    await check_waiting_for_beats(env, "case list")


# ---------------------------------------------------------------------------
# The specification's smallest example
# ---------------------------------------------------------------------------

# The register values of the example, from the register map: CFG [0] ENABLE,
# [1] SIGNED, [2] RCT, [3] GRAY, [11:8] LEVELS; SIZE [15:0] WIDTH, [31:16]
# HEIGHT; CMD [0] START.
SMALLEST_CFG_WORD = 0x0000010B  # ENABLE, SIGNED, GRAY, LEVELS 1, RCT 0
SMALLEST_SIZE_WORD = 0x00080008  # 8 x 8


@cocotb.test()
async def test_smallest_example(dut):
    """The smallest example of the specification (section Inverse transform):
    after reset, CFG = 0x10B, SIZE = 0x00080008, CMD = START, then the 64
    beats of an 8 x 8 GRAY tile at one level in arbor-dwt's emission order,
    whose only non-zero coefficients are LL(0,0) = 2, HL(0,0) = -1 and
    HH(0,0) = 1 (LH(0,0) = 0). Every pixel against the model, and every one
    of the 64 against the specification directly: pixel (0, 0) is 2
    (signed), every other one 0, in all three lanes (GRAY: lanes 1 and 2
    zero). The columns-then-rows inverse of the previous release gives 3,
    -1 and 1 at (0, 0), (0, 1) and (1, 0)."""
    cfg = idwt_cases.SMALLEST_EXAMPLE_CONFIG
    assert cfg_word(cfg) == SMALLEST_CFG_WORD and size_word(cfg) == SMALLEST_SIZE_WORD, "bench: register encodings"
    env = await start_env(dut, tile_cycles(cfg, 4) + 5000)
    await env.regs.write(REG_CFG, SMALLEST_CFG_WORD)
    await env.regs.write(REG_SIZE, SMALLEST_SIZE_WORD)
    await env.regs.write(REG_CMD, CMD_START)
    # START validates and applies the set (CFG_LAT = 2 cycles after the pulse).
    await env.cycles(10)
    await env.check_active(cfg, "smallest example: the active set after START")
    beats = idwt_cases.smallest_example_beats()
    # The beats as arbor-dwt's emission order puts them: row 0 of the level
    # array is LL(0,0), HL(0,0), LL(0,1), HL(0,1), ..; row 1 LH(0,0), HH(0,0), ..
    assert len(beats) == 64 and all(beat.lanes == LANES_GRAY for beat in beats)
    assert [beat[:6] for beat in beats[:2]] == [((2, 0, 0), LANES_GRAY, 1, BAND_LL, 0, 0), ((-1, 0, 0), LANES_GRAY, 1, BAND_HL, 0, 0)]
    assert [beat[:6] for beat in beats[8:10]] == [((0, 0, 0), LANES_GRAY, 1, BAND_LH, 0, 0), ((1, 0, 0), LANES_GRAY, 1, BAND_HH, 0, 0)]
    assert sum(abs(beat.data[0]) for beat in beats) == 4 and [beat.last for beat in beats] == [0] * 63 + [1]
    run = env.run_of(beats, cfg, "smallest example")
    codes = run.expected.codes
    assert (codes[0, 0, 0], codes[0, 1, 0], codes[1, 0, 0]) == (2, 0, 0), "bench: the model misses the example"
    assert int(abs(codes).sum()) == 2, "bench: the model gives another non-zero pixel"
    first_pixel = len(env.monitor.pixels)
    env.source.start([run])
    await wait_closed(env, run.label, max_cycles=tile_cycles(cfg, 4))
    await env.finish()
    pixels = env.monitor.pixels[first_pixel:]
    assert len(pixels) == 64, f"smallest example: {len(pixels)} pixels, expected 64"
    # Raster order: pixel index 8 r + c is (r, c); the specification's
    # example rebuilds sample (0, 0) = 2 and every other sample 0.
    got = {(index // 8, index % 8): tuple(pixel.data) for index, pixel in enumerate(pixels)}
    for row in range(8):
        for col in range(8):
            want = (2, 0, 0) if (row, col) == (0, 0) else (0, 0, 0)
            assert got[(row, col)] == want, f"smallest example: pixel {(row, col)} = {got[(row, col)]}, expected {want}"
    assert [pixel.last for pixel in pixels] == [0] * 63 + [1] and not any(pixel.abort for pixel in pixels)
    await env.check_sticky(STICKY_TILE_DONE, "smallest example")
    await check_counts(env, 1, 0, "smallest example")
    await check_waiting_for_beats(env, "smallest example")


# ---------------------------------------------------------------------------
# Pixel backpressure
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_backpressure_rows(dut):
    """pix_ready low for a whole tile row with a pixel waiting, for several
    rows, and for 6,000 cycles over a whole tile: the block stalls, nothing
    is lost or reordered, every pixel is right; random beat gaps."""
    big = TileConfig(64, 64, 3)
    small = TileConfig(32, 16, 2, rct=False, signed=True)
    env = await start_env(dut, tile_cycles(big, 4) + tile_cycles(small, 2) + 30000)
    await env.begin(big)
    first = good_tile(env, big, "64x64 with row-long stalls", SEED, order=ORDER_RANDOM, gap_prob=0.2, seed=SEED + 1)
    second = good_tile(env, small, "32x16 stalled 6000 cycles", SEED + 2, kind="ramp_v", order=ORDER_RESOLUTION)
    env.source.start([first, second])
    # One row of pixels, then pix_ready low for a whole row's time (64
    # cycles) with a pixel waiting, then rows of stalls and bursts.
    env.sink.stall_when_waiting(env.monitor, 64, 64)
    await wait_pixels(env, 65, max_cycles=tile_cycles(big, 2))
    await env.regs.write_shadow(small)
    await env.regs.cmd_update()
    await env.cycles(80)
    env.sink.pattern([(0, 3 * big.width), (1, 40), (0, 1500), (1, 200), (0, big.width + 1), (1, 1)], repeat=False)
    await wait_closed(env, first.label, max_cycles=tile_cycles(big, 8))
    env.sink.hold_low()
    await wait_until(env, lambda: env.monitor.waiting_since is not None, tile_cycles(small), "a pixel of the second tile waiting")
    await env.cycles(6000)
    env.sink.always_ready()
    await env.finish()
    longest = env.monitor.longest_pixel_wait()
    env.log.info(f"longest wait of a presented pixel: {longest} cycles")
    assert longest >= 6000, f"no pixel waited through the 6000-cycle stall (longest {longest})"
    row_waits = [length for _, length in env.monitor.pixel_waits if length >= big.width]
    assert len(row_waits) >= 3, f"fewer than three row-long stalls with a pixel waiting: {row_waits}"
    await env.check_sticky(STICKY_TILE_DONE, "row-long backpressure")
    await check_counts(env, 2, 0, "row-long backpressure")


@cocotb.test()
async def test_backpressure_random(dut):
    """Random pix_ready and random beat gaps at fixed seeds, three sets back to
    back with UPDATE, three beat orders."""
    sets = [
        (TileConfig(32, 32, 3), 0.3, 0.4, ORDER_EMISSION),
        (TileConfig(64, 8, 1, rct=False, gray=True), 0.1, 0.8, ORDER_RANDOM),
        (TileConfig(16, 16, 2, rct=False, signed=True), 0.5, 0.2, ORDER_RESOLUTION),
    ]
    env = await start_env(dut, sum(tile_cycles(cfg, 8) for cfg, _, _, _ in sets) + 20000)
    await env.begin(sets[0][0])
    runs = []
    for index, (cfg, gap, _, order) in enumerate(sets):
        label = f"random {describe_cfg(cfg)} {order}"
        runs.append(good_tile(env, cfg, label, SEED + 10 + index, order=order, gap_prob=gap, seed=SEED + 20 + index))
    env.source.start(runs)
    taken = 0
    for index, (cfg, _, ready_prob, _) in enumerate(sets):
        env.sink.random_ready(ready_prob, seed=SEED + 30 + index)
        await wait_pixels(env, taken + 1, max_cycles=tile_cycles(cfg, 8))
        taken += cfg.width * cfg.height
        if index + 1 < len(sets):
            await env.regs.write_shadow(sets[index + 1][0])
            await env.regs.cmd_update()
        await wait_closed(env, runs[index].label, max_cycles=tile_cycles(cfg, 8))
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "random backpressure")
    await check_counts(env, 3, 0, "random backpressure")


# ---------------------------------------------------------------------------
# Cycle budget
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_cycle_budget(dut):
    """64x64 at three levels, pix_ready high, beats back to back: one beat per
    clock into tile memory, last beat to last pixel within 12,000 cycles,
    final pixel to coef_ready within 16 cycles with and without a
    configuration change, and a change adding at most 16 cycles between two
    tiles; then a change of size and levels, also within 16 cycles."""
    first = TileConfig(64, 64, 3)
    changed = TileConfig(64, 64, 3, signed=True, rct=False)
    smaller = TileConfig(32, 32, 2, signed=True, rct=False)
    env = await start_env(dut, 4 * tile_cycles(first) + 10000)
    await env.begin(first)
    runs = [
        good_tile(env, first, "tile 1 (then a change)", BUDGET_SEED),
        good_tile(env, changed, "tile 2 (then no change)", BUDGET_SEED + 1, order=ORDER_RANDOM),
        good_tile(env, changed, "tile 3 (then size and levels change)", BUDGET_SEED + 2, kind="ramp_d"),
        good_tile(env, smaller, "tile 4", BUDGET_SEED + 3, order=ORDER_RESOLUTION),
    ]
    env.source.start(runs)
    await wait_pixels(env, 1, max_cycles=tile_cycles(first))
    await env.regs.write_shadow(changed)
    await env.regs.cmd_update()
    await wait_closed(env, runs[1].label, max_cycles=2 * tile_cycles(first))
    await wait_pixels(env, 2 * 4096 + 1, max_cycles=tile_cycles(first))
    await env.regs.write_shadow(smaller)
    await env.regs.cmd_update()
    await env.finish()
    timings = env.report_cycles()
    assert len(timings) == 4, f"expected four tiles, measured {len(timings)}"
    failures = []
    for timing in timings:
        label = runs[timing.index].label
        load_span = timing.last_beat - timing.first_beat + 1
        if load_span != timing.beats or timing.load_ready_cycles != timing.beats:
            failures.append(
                f"{label}: {timing.beats} beats took {load_span} cycles, coef_ready high {timing.load_ready_cycles}"
            )
        if timing.index < 3 and timing.latency > BUDGET_LAST_BEAT_TO_LAST_PIXEL:
            failures.append(f"{label}: last beat to last pixel {timing.latency} > {BUDGET_LAST_BEAT_TO_LAST_PIXEL}")
        if timing.index < 3:
            boundary = None if timing.next_coef_ready is None else timing.next_coef_ready - timing.last_pixel
            if boundary is None or boundary > BUDGET_BOUNDARY:
                failures.append(f"{label}: final pixel to coef_ready {boundary} > {BUDGET_BOUNDARY}")
    # What a change adds to the gap from a tile's last beat to the next
    # tile's first, against the same tiles without one: tile 1 -> 2 applies a
    # change, tile 2 -> 3 none (the same size and levels, so the same passes).
    gap_change = timings[0].next_first_beat - timings[0].last_beat
    gap_same = timings[1].next_first_beat - timings[1].last_beat
    change_cost = gap_change - gap_same
    env.log.info(
        f"cycles last beat to next first beat: {gap_change} with a change, {gap_same} without; "
        f"the change costs {change_cost} (target <= {BUDGET_CHANGE_COST})"
    )
    if change_cost > BUDGET_CHANGE_COST:
        failures.append(f"a configuration change costs {change_cost} cycles > {BUDGET_CHANGE_COST}")
    assert not failures, "cycle budget missed: " + "; ".join(failures)
    await env.check_sticky(STICKY_TILE_DONE, "cycle budget")
    await check_counts(env, 4, 0, "cycle budget")

