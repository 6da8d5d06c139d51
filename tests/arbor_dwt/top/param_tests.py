"""Top-level cocotb tests of arbor-dwt at the parameter set of the build, given
by the plusargs +pix_w, +max_tile and +levels_max: the PARAM register and the
reset values that follow from it, bit-exact tiles at the extremes the build
allows, and run-time changes with illegal sets rejected at START and at a boundary.
"""

import cocotb
from cocotb.triggers import FallingEdge

from cases import images
from arbor_dwt.model.dwt_model import BAND_HH, TileConfig, is_legal, max_abs_coefficient
from arbor_dwt.tb.apb_regs import (
    ID_VALUE,
    PHASE_IDLE,
    PHASE_LOAD,
    PHASE_NAMES,
    REG_ACT_CFG,
    REG_ACT_SIZE,
    REG_CFG,
    REG_ID,
    REG_SIZE,
    REG_STATUS,
    REG_STICKY,
    REG_TILE_CNT,
    STICKY_CFG_ERR,
    STICKY_TILE_DONE,
    cfg_word,
    size_word,
)
from arbor_dwt.tb.env import DwtEnv, describe_cfg, with_changes
from arbor_dwt.top.common import check_counts, reset_config, wait_closed, wait_pixels

# Waits allow for the largest tiles of these builds (256 x 256 at six levels).
WAIT_CYCLES = 400000

# Component modes by name, as the plusarg +mode gives them.
MODES = {
    "rct": dict(rct=True, gray=False),
    "bypass": dict(rct=False, gray=False),
    "gray": dict(rct=False, gray=True),
}


def tile_cycles(cfg, slowdown=1.0):
    """Generous cycle allowance of one tile: load and every pass at full rate
    come to under 4 cycles a pixel; the rest covers barriers and the boundary."""
    return int((5 * cfg.width * cfg.height + 3000) * slowdown)


def plusarg_float(name, default):
    return float(cocotb.plusargs.get(name, default))


def required_plusarg(name):
    if name not in cocotb.plusargs:
        raise AssertionError(f"plusarg +{name} missing")
    return int(cocotb.plusargs[name])


async def check_status(env, expected, what):
    """STATUS (busy, phase, pending) against `expected`."""
    status = await env.regs.read_status()
    got = (status.busy, status.phase, status.pending)
    assert got == expected, (
        f"{what}: STATUS (busy, phase, pending) = ({status.busy}, {PHASE_NAMES[status.phase]}, "
        f"{status.pending}), expected ({expected[0]}, {PHASE_NAMES[expected[1]]}, {expected[2]})"
    )


def log_growth(env, beats, what):
    largest = max_abs_coefficient(beats)
    env.log.info(
        f"largest |coefficient| of {what}: {largest}, COEF_W {env.params.coef_w} "
        f"holds up to {(1 << (env.params.coef_w - 1)) - 1}"
    )


# ---------------------------------------------------------------------------
# PARAM and the reset values that depend on the parameters
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_param_register(dut):
    """PARAM reports PIX_W, COEF_W, LEVELS_MAX and log2 MAX_TILE of the build;
    the shadow and active sets reset to MAX_TILE x MAX_TILE at LEVELS_MAX."""
    env = DwtEnv(dut)
    env.start_watchdog(5000)
    await env.reset()
    params = env.params
    param = await env.regs.read_param()
    expected = (params.pix_w, params.coef_w, params.levels_max, params.log2_tile)
    got = (param.pix_w, param.coef_w, param.levels_max, param.log2_tile)
    assert got == expected, f"PARAM (PIX_W, COEF_W, LEVELS_MAX, log2 MAX_TILE) = {got}, expected {expected}"
    packed = params.pix_w | (params.coef_w << 8) | (params.levels_max << 16) | (params.log2_tile << 24)
    assert param.raw == packed, f"PARAM reads {param.raw:#010x}, expected {packed:#010x} (reserved bits zero)"
    env.log.info(f"PARAM {param.raw:#010x} for {params}")

    initial = reset_config(params)
    expected_words = {
        REG_ID: ID_VALUE,
        REG_CFG: cfg_word(initial),
        REG_SIZE: size_word(initial),
        REG_ACT_CFG: cfg_word(initial),
        REG_ACT_SIZE: size_word(initial),
        REG_STATUS: 0,
        REG_STICKY: 0,
        REG_TILE_CNT: 0,
    }
    for offset, value in expected_words.items():
        word = await env.regs.read(offset)
        assert word == value, f"register {offset:#04x} reads {word:#010x} after reset, expected {value:#010x}"
    await FallingEdge(dut.clk)
    for name in ("pix_ready", "coef_valid", "irq"):
        assert int(getattr(dut, name).value) == 0, f"{name} high while idle after reset"
    await env.finish()


# ---------------------------------------------------------------------------
# One bit-exact tile
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_param_tile(dut):
    """One tile given by plusargs (+width, +height, +levels, +mode, +signed,
    +kind, +image_seed, optional +ready_prob and +gap_prob): every beat
    against the model, then TILE_DONE, the counters and the block back in LOAD."""
    mode = cocotb.plusargs.get("mode", "rct")
    cfg = TileConfig(
        width=required_plusarg("width"),
        height=required_plusarg("height"),
        levels=required_plusarg("levels"),
        signed=bool(required_plusarg("signed")),
        **MODES[mode],
    )
    kind = cocotb.plusargs.get("kind", "noise")
    ready_prob = plusarg_float("ready_prob", 1.0)
    gap_prob = plusarg_float("gap_prob", 0.0)
    slowdown = (1.0 / ready_prob) * (1.0 / (1.0 - gap_prob))
    env = DwtEnv(dut)
    env.start_watchdog(tile_cycles(cfg, slowdown) + 5000)
    await env.reset()
    pixels = images.make(kind, cfg.width, cfg.height, env.pix_w, cfg.signed, required_plusarg("image_seed"))
    label = f"{describe_cfg(cfg)}, {kind}"
    if ready_prob < 1.0:
        env.sink.random_ready(ready_prob, seed=required_plusarg("image_seed") + 1000)
        label += f", coef_ready {ready_prob:.0%}"
    await env.begin(cfg)
    segment = env.tile(pixels, cfg, label, gap_prob=gap_prob, seed=required_plusarg("image_seed") + 2000)
    log_growth(env, segment.expected, label)
    env.source.start([segment])
    await env.finish()
    env.report_cycles()
    await env.check_sticky(STICKY_TILE_DONE, label)
    await check_counts(env, 1, 0, label)
    await env.check_active(cfg, label)
    await check_status(env, (1, PHASE_LOAD, 0), f"{label}: after the tile")
    assert int(dut.pix_ready.value) == 1, f"{label}: pix_ready low while waiting for the next tile"


# ---------------------------------------------------------------------------
# Run-time configuration at the build's extremes
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_param_sequence(dut):
    """START with a set twice MAX_TILE wide is rejected; then tiles back to back,
    UPDATE changing size and levels (MAX_TILE x 8 at one level, then the
    smallest square at LEVELS_MAX), and two illegal sets (LEVELS_MAX + 1,
    twice MAX_TILE wide) rejected at a boundary with the old set kept."""
    env = DwtEnv(dut)
    params = env.params
    max_tile, levels_max = params.max_tile, params.levels_max
    # The smallest square side that takes LEVELS_MAX levels (LL band of 2 a side).
    deep_side = max(8, 2 << levels_max)
    first = TileConfig(max_tile, 8, 1, signed=True, rct=False)
    deepest = TileConfig(deep_side, deep_side, levels_max)
    small = TileConfig(min(16, max_tile), 8, 1, rct=False, gray=True)
    too_deep = with_changes(small, width=max_tile, height=max_tile, levels=levels_max + 1)
    too_wide = with_changes(small, width=2 * max_tile)
    # (set, image kind, the set written with UPDATE during this tile, rejected at its boundary)
    plan = [
        (first, "noise", deepest, False),
        (deepest, images.worst_kind(levels_max, BAND_HH), small, False),
        (small, "noise", too_deep, True),
        (small, "ramp_d", too_wide, True),
        (small, "checker_1", None, False),
    ]
    for cfg in (first, deepest, small):
        assert is_legal(cfg, params), f"bench: {describe_cfg(cfg)} is not legal at {params}"
    for cfg in (too_deep, too_wide):
        assert not is_legal(cfg, params), f"bench: {describe_cfg(cfg)} is legal at {params}"
    for _, _, following, rejected in plan:
        if following is not None:
            assert rejected == (not is_legal(following, params)), f"bench: plan outcome of {describe_cfg(following)}"
    if (max_tile >> (levels_max + 1)) < 2:
        env.log.info(f"at MAX_TILE {max_tile} the set at LEVELS_MAX + 1 also leaves an LL band under 2")

    env.start_watchdog(sum(tile_cycles(cfg) for cfg, _, _, _ in plan) + 20000)
    await env.reset()

    # START from IDLE with an illegal set: rejected, the reset set stays.
    await env.begin(too_wide)
    await env.cycles(20)
    await check_status(env, (0, PHASE_IDLE, 0), "START with an illegal set")
    await env.check_sticky(STICKY_CFG_ERR, "START with an illegal set")
    await env.check_active(reset_config(params), "START with an illegal set")

    segments, labels, starts = [], [], []
    taken = 0
    for index, (cfg, kind, _, _) in enumerate(plan):
        pixels = images.make(kind, cfg.width, cfg.height, env.pix_w, cfg.signed, 50 + index)
        label = f"tile {index} {describe_cfg(cfg)} {kind}"
        segment = env.tile(pixels, cfg, label)
        log_growth(env, segment.expected, label)
        segments.append(segment)
        labels.append(label)
        starts.append(taken)
        taken += cfg.width * cfg.height
    await env.begin(first)
    env.source.start(segments)

    for index, (cfg, _, following, _) in enumerate(plan):
        await wait_pixels(env, starts[index] + 1, WAIT_CYCLES)
        if index > 0:
            # The boundary may open LOAD while the previous tile's last beats
            # are still in the output FIFO: wait for its final beat too.
            await wait_closed(env, labels[index - 1], WAIT_CYCLES)
            was_rejected = plan[index - 1][3]
            outcome = "rejected" if was_rejected else "applied"
            sticky = STICKY_TILE_DONE | (STICKY_CFG_ERR if was_rejected else 0)
            await env.check_sticky(sticky, f"{labels[index]}: boundary before it ({outcome})")
            await check_status(env, (1, PHASE_LOAD, 0), f"{labels[index]}: PENDING after the boundary")
        await env.check_active(cfg, f"{labels[index]}: loading")
        if following is None:
            continue
        await env.regs.write_shadow(following)
        await env.regs.cmd_update()
        shadow = (await env.regs.read(REG_CFG), await env.regs.read(REG_SIZE))
        assert shadow == (cfg_word(following), size_word(following)), (
            f"{labels[index]}: shadow reads back {shadow[0]:#x}, {shadow[1]:#x} "
            f"after writing {describe_cfg(following)}"
        )
        status = await env.regs.read_status()
        assert status.pending == 1, f"{labels[index]}: PENDING not set by UPDATE ({status})"

    await env.finish()
    env.report_cycles()
    await env.check_sticky(STICKY_TILE_DONE, "after the last tile")
    await env.check_active(small, "after the last tile")
    await check_counts(env, len(plan), 0, "parameter sequence")
