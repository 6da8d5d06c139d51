"""Top-level cocotb tests of arbor-dwt, every beat checked against the reference
model: bit-exact tiles, run-time configuration, backpressure, the cycle budget,
bad input, commands, registers, interrupt and reset in operation.
"""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cases import images, top_cases
from model.dwt_model import TileConfig, abort_marker, is_legal, max_abs_coefficient
from tb.apb_regs import (
    CMD_ABORT,
    CMD_START,
    CMD_UPDATE,
    ID_VALUE,
    MAPPED_OFFSETS,
    PHASE_COL,
    PHASE_DISCARD,
    PHASE_DRAIN,
    PHASE_IDLE,
    PHASE_LOAD,
    PHASE_MARK,
    PHASE_NAMES,
    PHASE_ROW,
    REG_ABORT_CNT,
    REG_ACT_CFG,
    REG_ACT_SIZE,
    REG_CFG,
    REG_CMD,
    REG_ID,
    REG_IRQ_EN,
    REG_PARAM,
    REG_SIZE,
    REG_STATUS,
    REG_STICKY,
    REG_TILE_CNT,
    STICKY_ABORT_DONE,
    STICKY_ALL,
    STICKY_CFG_ERR,
    STICKY_LONG_ERR,
    STICKY_SHORT_ERR,
    STICKY_START_ERR,
    STICKY_TILE_DONE,
    cfg_word,
    size_word,
)
from tb.env import (
    BUDGET_BOUNDARY,
    BUDGET_LAST_PIXEL_TO_FINAL_BEAT,
    DwtEnv,
    describe_cfg,
    with_changes,
)
from tb.pixels import long_segment, short_segment, tile_segment
from tb.scoreboard import normalize

MAX_TILE = 64
LEVELS_MAX = 3
# Shadow and active set after reset (the specification, section Register map).
RESET_CFG = TileConfig(
    width=MAX_TILE, height=MAX_TILE, levels=LEVELS_MAX, signed=False, rct=True, gray=False, enable=False
)


# ---------------------------------------------------------------------------
# Common steps
# ---------------------------------------------------------------------------


def tile_cycles(cfg, slowdown=1.0):
    """Generous cycle allowance of one tile: load, passes and boundary at full rate, times slowdown."""
    return int((4 * cfg.width * cfg.height + 1500) * slowdown)


async def start_env(dut, watchdog_cycles):
    env = DwtEnv(dut)
    env.start_watchdog(watchdog_cycles)
    await env.reset()
    return env


def image(env, kind, cfg, seed=1):
    return images.make(kind, cfg.width, cfg.height, env.pix_w, cfg.signed, seed)


async def wait_until(env, condition, max_cycles, what):
    for _ in range(max_cycles):
        if condition():
            return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"{what}: not reached within {max_cycles} cycles")


async def wait_pixels(env, count, max_cycles=200000):
    """Until `count` pixels have transferred since the start of the test."""
    await wait_until(env, lambda: len(env.monitor.pixels) >= count, max_cycles, f"{count} pixels taken")


async def wait_beats_of(env, label, count, max_cycles=200000):
    """Until the expected tile `label` has received `count` beats."""
    tile = next(tile for tile in env.scoreboard.tiles if tile.label == label)
    await wait_until(env, lambda: tile.received >= count or tile.closed, max_cycles, f"{count} beats of {label}")


async def wait_closed(env, label, max_cycles=200000):
    tile = next(tile for tile in env.scoreboard.tiles if tile.label == label)
    await wait_until(env, lambda: tile.closed, max_cycles, f"end of {label}")


async def write_on_held_pixel(env, segment, offset, value, pixel_offset=0):
    """Write `value` to `offset` with its APB access phase `pixel_offset` cycles
    before the transfer of the segment's first held-back pixel (0: both on the
    same rising edge), and check from the port records that they fell so."""
    await segment.tail_waiting.wait()
    await env.regs.wait_idle()
    await RisingEdge(env.dut.clk)
    await FallingEdge(env.dut.clk)
    taken_before = len(env.monitor.pixels)
    accesses_before = len(env.monitor.apb_accesses)
    env.regs.write_nowait(offset, value)
    # The master drives the setup phase after the next rising edge and the
    # access phase after the one after it.
    segment.release_tail(2 + pixel_offset)
    await env.regs.wait_idle()
    await wait_until(env, lambda: len(env.monitor.pixels) > taken_before, 1000, "held pixel taken")
    access = env.monitor.apb_accesses[accesses_before]
    pixel = env.monitor.pixels[taken_before]
    assert access.write and access.addr == offset, f"bench: unexpected APB access {access}"
    assert pixel.cycle - access.cycle == pixel_offset, (
        f"bench could not place the access: access phase in cycle {access.cycle}, "
        f"held pixel taken in cycle {pixel.cycle}, wanted offset {pixel_offset} "
        f"(pix_ready low when the pixel was presented?)"
    )
    return access.cycle


async def check_idle_ports(env, what):
    await FallingEdge(env.dut.clk)
    for name in ("pix_ready", "coef_valid", "irq"):
        assert int(getattr(env.dut, name).value) == 0, f"{what}: {name} high"


def reset_register_values(env):
    """Every register's value after reset (the specification, section Register map)."""
    params = env.params
    param_word = params.pix_w | (params.coef_w << 8) | (params.levels_max << 16) | (params.log2_tile << 24)
    return {
        REG_ID: ID_VALUE,
        REG_PARAM: param_word,
        REG_CFG: cfg_word(RESET_CFG),
        REG_SIZE: size_word(RESET_CFG),
        REG_CMD: 0,
        REG_STATUS: 0,
        REG_ACT_CFG: cfg_word(RESET_CFG),
        REG_ACT_SIZE: size_word(RESET_CFG),
        REG_STICKY: 0,
        REG_IRQ_EN: 0,
        REG_TILE_CNT: 0,
        REG_ABORT_CNT: 0,
    }


async def check_registers(env, what, changed=None):
    """Every register at its reset value except those given in `changed`."""
    expected = reset_register_values(env)
    expected.update(changed or {})
    for offset, value in expected.items():
        got = await env.regs.read(offset)
        assert got == value, f"{what}: register {offset:#04x} reads {got:#010x}, expected {value:#010x}"
        assert env.regs.last_pslverr == 0, f"{what}: PSLVERR on mapped register {offset:#04x}"


async def check_counts(env, tiles, aborts, what):
    tile_count = await env.regs.read_tile_cnt()
    abort_count = await env.regs.read_abort_cnt()
    assert (tile_count, abort_count) == (tiles, aborts), (
        f"{what}: TILE_CNT, ABORT_CNT = {tile_count}, {abort_count}, expected {tiles}, {aborts}"
    )


async def check_waiting_for_pixels(env, what):
    """After the last tile the block is enabled and back in LOAD, pix_ready high."""
    status = await env.regs.read_status()
    assert status.busy == 1 and status.phase == PHASE_LOAD, (
        f"{what}: STATUS busy {status.busy} phase {PHASE_NAMES[status.phase]}, expected LOAD"
    )
    assert int(env.dut.pix_ready.value) == 1, f"{what}: pix_ready low while waiting in LOAD"


# ---------------------------------------------------------------------------
# Registers after reset
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_registers_after_reset(dut):
    """Reset values of every register, PARAM from the model's widths, idle ports."""
    env = await start_env(dut, 5000)
    await check_idle_ports(env, "after reset")
    await check_registers(env, "after reset")
    param = await env.regs.read_param()
    assert (param.pix_w, param.coef_w, param.levels_max, param.log2_tile) == (
        env.params.pix_w,
        env.params.coef_w,
        env.params.levels_max,
        env.params.log2_tile,
    ), f"PARAM fields {param}"
    # Idle: nothing is taken and nothing comes out without START.
    waiting = image(env, "noise", RESET_CFG)
    env.expected(waiting, RESET_CFG)
    env.source.start([tile_segment(waiting, env.pix_w)])
    await env.cycles(200)
    assert not env.monitor.pixels, "a pixel was taken before START"
    assert not env.monitor.beats, "a beat came out before START"
    status = await env.regs.read_status()
    assert status.raw == 0, f"STATUS {status} while idle"
    # The waiting pixel stays valid: the valid/ready rule forbids withdrawing it.
    await env.finish()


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
# Run-time configuration
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_update_back_to_back(dut):
    """Tiles back to back without reset, UPDATE changing size, levels and mode
    during a tile; each change applies at the next boundary. An UPDATE that
    clears ENABLE stops the block after the tile; START resumes it."""
    # (set, image kind, when this tile's UPDATE for the next set is written)
    sequence = [
        (TileConfig(16, 16, 2), "noise", "load"),
        (TileConfig(32, 8, 1, signed=True, rct=False), "ramp_h", "passes"),
        (TileConfig(8, 32, 2, rct=False, gray=True), "checker_1", "load"),
        (TileConfig(32, 32, 3, signed=True), "ramp_d", None),
        (TileConfig(32, 32, 3, signed=True), "noise", "load"),
        (TileConfig(64, 16, 3, rct=False), "checker_4", "passes"),
    ]
    stop = TileConfig(16, 64, 2, enable=False)
    resume = TileConfig(64, 8, 1, signed=True)
    env = await start_env(dut, sum(tile_cycles(cfg) for cfg, _, _ in sequence) + tile_cycles(resume) + 20000)

    await env.begin(sequence[0][0])
    segments = []
    starts = []
    taken = 0
    for index, (cfg, kind, _) in enumerate(sequence):
        segments.append(env.tile(image(env, kind, cfg, seed=index + 1), cfg, f"tile {index} {describe_cfg(cfg)}"))
        starts.append(taken)
        taken += cfg.width * cfg.height
    env.source.start(segments)

    for index, (cfg, _, when) in enumerate(sequence):
        label = f"tile {index} {describe_cfg(cfg)}"
        await wait_pixels(env, starts[index] + 1)
        await env.check_active(cfg, f"{label} loading")
        if when is None:
            continue
        following = sequence[index + 1][0] if index + 1 < len(sequence) else stop
        if when == "passes":
            await wait_pixels(env, starts[index] + cfg.width * cfg.height)
            await env.cycles(50)
        await env.regs.write_shadow(following)
        await env.regs.cmd_update()
        status = await env.regs.read_status()
        assert status.pending == 1, f"{label}: PENDING not set by UPDATE ({status})"
        await env.check_active(cfg, f"{label} after UPDATE")

    await env.scoreboard.wait_done()
    await env.cycles(40)
    status = await env.regs.read_status()
    assert (status.busy, status.phase, status.pending) == (0, PHASE_IDLE, 0), (
        f"ENABLE cleared by UPDATE: STATUS {status}, expected idle with nothing pending"
    )
    await env.check_active(stop, "after the stopping boundary")

    # Idle until START: a waiting pixel is not taken.
    resume_pixels = image(env, "noise", resume, seed=99)
    segment = env.tile(resume_pixels, resume, f"resumed {describe_cfg(resume)}")
    taken_before = len(env.monitor.pixels)
    env.source.start([segment])
    await env.cycles(300)
    assert len(env.monitor.pixels) == taken_before, "a pixel was taken while the block was stopped"
    await env.begin(resume)
    await env.finish()
    env.report_cycles()
    await env.check_active(resume, "resumed")
    await env.check_sticky(STICKY_TILE_DONE, "back to back")
    await check_counts(env, len(sequence) + 1, 0, "back to back")


@cocotb.test()
async def test_update_on_last_pixel(dut):
    """UPDATE whose access phase is on the rising edge of the tile's last pixel:
    that tile keeps its set, the next tile uses the new one."""
    old = TileConfig(32, 32, 2)
    new = TileConfig(16, 64, 3, signed=True, rct=False)
    env = await start_env(dut, tile_cycles(old) + tile_cycles(new) + 10000)
    await env.begin(old)
    held = env.tile(image(env, "noise", old, seed=3), old, "old set", hold_tail=1)
    following = env.tile(image(env, "ramp_d", new, seed=4), new, "new set")
    env.source.start([held, following])
    await wait_pixels(env, 1)
    await env.regs.write_shadow(new)
    status = await env.regs.read_status()
    assert status.pending == 0, f"PENDING set without UPDATE ({status})"
    cycle = await write_on_held_pixel(env, held, REG_CMD, CMD_UPDATE, pixel_offset=0)
    env.log.info(f"UPDATE access phase and last pixel both in cycle {cycle}")
    status = await env.regs.read_status()
    assert status.pending == 1, f"UPDATE on the last pixel did not set PENDING ({status})"
    await env.check_active(old, "tile of the last pixel")
    await wait_pixels(env, old.width * old.height + 1)
    await env.check_active(new, "next tile")
    status = await env.regs.read_status()
    assert status.pending == 0, f"boundary did not consume PENDING ({status})"
    await env.finish()
    env.report_cycles()
    await env.check_sticky(STICKY_TILE_DONE, "update on last pixel")


@cocotb.test()
async def test_shadow_write_on_last_pixel(dut):
    """Shadow writes (SIZE, then CFG) whose access phase is on the rising edge of
    a tile's last pixel, with UPDATE already pending: the tile keeps its set,
    the boundary samples the new shadow for the next tile."""
    first = TileConfig(32, 32, 2)
    second = with_changes(first, width=64, height=16)
    third = with_changes(second, levels=3, rct=False, signed=True)
    env = await start_env(dut, tile_cycles(first) + tile_cycles(second) + tile_cycles(third) + 10000)
    await env.begin(first)
    tile_one = env.tile(image(env, "noise", first, seed=5), first, "first", hold_tail=1)
    tile_two = env.tile(image(env, "checker_4", second, seed=6), second, "second", hold_tail=1)
    tile_three = env.tile(image(env, "noise", third, seed=7), third, "third")
    env.source.start([tile_one, tile_two, tile_three])

    await wait_pixels(env, 1)
    await env.regs.cmd_update()
    await write_on_held_pixel(env, tile_one, REG_SIZE, size_word(second))
    size = await env.regs.read_size()
    assert (size.width, size.height) == (second.width, second.height), f"shadow SIZE {size}"
    await env.check_active(first, "tile of the SIZE write")

    await wait_pixels(env, first.width * first.height + 1)
    await env.check_active(second, "tile after the SIZE write")
    await env.regs.cmd_update()
    await write_on_held_pixel(env, tile_two, REG_CFG, cfg_word(third))
    await env.check_active(second, "tile of the CFG write")

    await wait_pixels(env, first.width * first.height + second.width * second.height + 1)
    await env.check_active(third, "tile after the CFG write")
    await env.finish()
    env.report_cycles()
    await env.check_sticky(STICKY_TILE_DONE, "shadow write on last pixel")


ILLEGAL_CHANGES = [
    ("width 24, not a power of two", dict(width=24)),
    ("height 48, not a power of two", dict(height=48)),
    ("width 128, above MAX_TILE", dict(width=128)),
    ("width 4, below 8", dict(width=4)),
    ("height 0", dict(height=0)),
    ("width 0x8000, a power of two far above MAX_TILE", dict(width=0x8000)),
    ("levels 0", dict(levels=0)),
    ("levels 4, above LEVELS_MAX", dict(levels=4)),
    ("levels 15", dict(levels=15)),
    ("16x8 at 3 levels, LL band under 2", dict(width=16, height=8, levels=3)),
    ("8x8 at 3 levels, LL band under 2", dict(width=8, height=8, levels=3)),
    ("GRAY with RCT", dict(gray=True, rct=True)),
    ("ENABLE 0 and width 24: validated all the same", dict(width=24, enable=False)),
]


@cocotb.test()
async def test_illegal_set_at_boundary(dut):
    """An illegal set pending at a boundary is rejected whole: CFG_ERR, PENDING
    cleared, ACT_CFG/ACT_SIZE unchanged, the next tile processed with the old set."""
    legal = TileConfig(16, 16, 2)
    later = TileConfig(32, 16, 1, signed=True, rct=False)
    env = await start_env(dut, (len(ILLEGAL_CHANGES) + 2) * tile_cycles(legal) + tile_cycles(later) + 20000)
    illegal_sets = []
    for description, changes in ILLEGAL_CHANGES:
        cfg = with_changes(legal, **changes)
        assert not is_legal(cfg, env.params), f"bench: {description} is legal by the model"
        illegal_sets.append((description, cfg))

    await env.begin(legal)
    segments = [
        env.tile(image(env, "noise", legal, seed=10 + index), legal, f"tile {index}")
        for index in range(len(illegal_sets) + 1)
    ]
    segments.append(env.tile(image(env, "ramp_h", later, seed=3), later, "legal change"))
    env.source.start(segments)
    tile_pixels = legal.width * legal.height

    for index, (description, cfg) in enumerate(illegal_sets):
        await wait_pixels(env, index * tile_pixels + 1)
        await env.regs.write_shadow(cfg)
        await env.regs.cmd_update()
        shadow_cfg = await env.regs.read(REG_CFG)
        shadow_size = await env.regs.read(REG_SIZE)
        assert (shadow_cfg, shadow_size) == (cfg_word(cfg), size_word(cfg)), (
            f"{description}: shadow reads back {shadow_cfg:#x}, {shadow_size:#x}"
        )
        # The boundary may open LOAD while the tile's last beats are still in
        # the output FIFO: wait for both the final beat and the next tile.
        await wait_pixels(env, (index + 1) * tile_pixels + 1)
        await wait_closed(env, f"tile {index}")
        await env.check_sticky(STICKY_TILE_DONE | STICKY_CFG_ERR, f"{description}: at the boundary")
        await env.check_active(legal, f"{description}: after the rejection")
        status = await env.regs.read_status()
        assert status.pending == 0, f"{description}: PENDING not cleared by the rejecting boundary"

    await wait_pixels(env, len(illegal_sets) * tile_pixels + 1)
    await env.regs.write_shadow(later)
    await env.regs.cmd_update()
    await env.finish()
    await env.check_active(later, "legal change after the rejections")
    await env.check_sticky(STICKY_TILE_DONE, "legal change after the rejections")
    await check_counts(env, len(segments), 0, "illegal sets")


@cocotb.test()
async def test_illegal_set_at_start(dut):
    """START with an illegal set: rejected, CFG_ERR, the block stays IDLE with
    the active set unchanged. START with ENABLE 0 applies the set and stays IDLE."""
    legal = TileConfig(16, 32, 2, signed=True)
    env = await start_env(dut, 3 * tile_cycles(legal) + 20000)
    waiting = env.tile(image(env, "noise", legal, seed=21), legal, "first legal tile")
    env.source.start([waiting])
    for description, changes in ILLEGAL_CHANGES[:4] + ILLEGAL_CHANGES[-3:]:
        cfg = with_changes(legal, **changes)
        await env.begin(cfg)
        await env.cycles(20)
        status = await env.regs.read_status()
        assert (status.busy, status.phase) == (0, PHASE_IDLE), f"{description}: START left IDLE ({status})"
        await env.check_sticky(STICKY_CFG_ERR, f"START with {description}")
        await env.check_active(RESET_CFG, f"START with {description}")
    assert not env.monitor.pixels, "a pixel was taken after a rejected START"

    disabled = with_changes(legal, enable=False)
    await env.begin(disabled)
    await env.cycles(20)
    status = await env.regs.read_status()
    assert (status.busy, status.phase) == (0, PHASE_IDLE), f"START with ENABLE 0 left the block busy ({status})"
    await env.check_active(disabled, "START with ENABLE 0")
    await env.check_sticky(0, "START with ENABLE 0")
    assert not env.monitor.pixels, "a pixel was taken with ENABLE 0"

    await env.begin(legal)
    # Stop the block at the boundary after this tile, then try an illegal START from IDLE.
    await wait_pixels(env, 1)
    stop = with_changes(legal, enable=False)
    await env.regs.write_shadow(stop)
    await env.regs.cmd_update()
    await wait_closed(env, "first legal tile")
    await env.cycles(40)
    status = await env.regs.read_status()
    assert (status.busy, status.phase) == (0, PHASE_IDLE), f"UPDATE with ENABLE 0 at a boundary: {status}"
    await env.check_active(stop, "stopped")
    await env.begin(with_changes(legal, gray=True, rct=True))
    await env.cycles(20)
    await env.check_sticky(STICKY_TILE_DONE | STICKY_CFG_ERR, "illegal START after a stop")
    await env.check_active(stop, "illegal START after a stop")
    restart = TileConfig(8, 8, 2, rct=False)
    env.source.start([env.tile(image(env, "checker_1", restart), restart, "restarted")])
    await env.begin(restart)
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "restarted")
    await check_counts(env, 2, 0, "illegal START")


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
    """ABORT in ROW, COL and both kinds of DRAIN (with and without backpressure): the beats
    before the marker are a prefix of the expected stream, then the marker;
    a pending UPDATE applies at the boundary after it; the next tile is correct."""
    cfg = TileConfig(32, 32, 3)
    changed = TileConfig(32, 16, 2, rct=False, signed=True)
    env = await start_env(dut, 12 * tile_cycles(cfg, 2) + 30000)
    await env.begin(cfg)

    def phase_is(phase, level):
        return lambda status: status.phase == phase and status.level == level

    scenarios = [
        ("ABORT in ROW(1), UPDATE pending", cfg, changed, phase_is(PHASE_ROW, 1), 0, False),
        ("ABORT in COL(1) after 40 beats", changed, changed, None, 40, False),
        ("ABORT in DRAIN", changed, cfg, phase_is(PHASE_DRAIN, 1), 0, False),
        ("ABORT in ROW(2)", cfg, cfg, phase_is(PHASE_ROW, 2), 0, False),
        ("ABORT in COL(1), coef_ready low", cfg, cfg, None, 20, True),
        ("ABORT in the DRAIN after COL(1)", cfg, cfg, phase_is(PHASE_DRAIN, 1), 100, False),
    ]
    segments = []
    for index, (label, tile_cfg, next_cfg, _, _, _) in enumerate(scenarios):
        pixels = image(env, "noise", tile_cfg, seed=130 + index)
        segments.append(tile_segment(pixels, env.pix_w, label))
        env.scoreboard.expect_aborted(env.expected(pixels, tile_cfg), label)
        segments.append(env.tile(image(env, "ramp_d", next_cfg, seed=140 + index), next_cfg, f"after {label}"))
    env.source.start(segments)

    for index, (label, tile_cfg, next_cfg, accept, beats, stalled) in enumerate(scenarios):
        aborted = env.scoreboard.tiles[2 * index]
        taken = sum(len(segment.words) for segment in segments[: 2 * index + 1])
        await wait_pixels(env, taken)
        if next_cfg != tile_cfg:
            await env.regs.write_shadow(next_cfg)
            await env.regs.cmd_update()
        if beats:
            await wait_beats_of(env, label, beats)
        if stalled:
            env.sink.hold_low()
            await env.cycles(100)
        if accept is not None:
            status = await env.regs.wait_phase(accept)
        else:
            status = await env.regs.read_status()
        await env.regs.cmd_abort()
        env.log.info(
            f"{label}: ABORT written in phase {PHASE_NAMES[status.phase]} level {status.level}, "
            f"{aborted.received} beats out"
        )
        if stalled:
            await env.cycles(300)
            env.sink.always_ready()
        await wait_closed(env, label)
        env.log.info(f"{label}: {aborted.received - 1} beats before the marker")
        await wait_closed(env, f"after {label}")
        await env.check_active(next_cfg, f"tile after {label}")
        await env.check_sticky(STICKY_TILE_DONE | STICKY_ABORT_DONE, label)
    await env.finish()
    await check_counts(env, len(scenarios), len(scenarios), "ABORT in the passes")


@cocotb.test()
async def test_start_while_busy(dut):
    """START while BUSY (in LOAD, in the passes, waiting in LOAD between
    tiles) is ignored and sets START_ERR: the tile goes on, a pending UPDATE
    is not consumed and applies at the boundary."""
    first = TileConfig(16, 16, 2)
    second = TileConfig(32, 8, 1, gray=True, rct=False)
    third = TileConfig(8, 16, 1, signed=True)
    env = await start_env(dut, 4 * tile_cycles(first) + 20000)
    await env.begin(first)
    segments = [
        env.tile(image(env, "noise", first, seed=150), first, "first"),
        env.tile(image(env, "noise", second, seed=151), second, "second"),
    ]
    env.source.start(segments)
    await wait_pixels(env, 10)
    await env.regs.write_shadow(second)
    await env.regs.cmd_update()
    await env.regs.cmd_start()
    await env.check_sticky(STICKY_START_ERR, "START in LOAD")
    await env.check_active(first, "START in LOAD")
    status = await env.regs.read_status()
    assert status.pending == 1, f"START in LOAD consumed PENDING ({status})"

    await wait_pixels(env, first.width * first.height + 1)
    await env.check_active(second, "boundary after START in LOAD")
    await env.regs.write_shadow(third)
    await env.regs.cmd_update()
    await wait_pixels(env, first.width * first.height + second.width * second.height)
    await env.cycles(30)
    status = await env.regs.read_status()
    assert status.phase in (PHASE_ROW, PHASE_COL, PHASE_DRAIN), f"not in the passes: {status}"
    await env.regs.cmd_start()
    status = await env.regs.read_status()
    assert status.pending == 1, f"START in the passes consumed PENDING ({status})"
    await wait_closed(env, "second")
    await env.check_sticky(STICKY_TILE_DONE | STICKY_START_ERR, "START in the passes")

    # Waiting in LOAD for the next tile's first pixel is BUSY too.
    await env.cycles(40)
    status = await env.regs.read_status()
    assert (status.busy, status.phase) == (1, PHASE_LOAD), f"not waiting in LOAD: {status}"
    await env.regs.cmd_start()
    await env.check_sticky(STICKY_START_ERR, "START while waiting in LOAD")
    await env.check_active(third, "START while waiting in LOAD")
    env.source.start([env.tile(image(env, "ramp_v", third, seed=152), third, "third")])
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "third")
    await check_counts(env, 3, 0, "START while busy")


@cocotb.test()
async def test_start_with_update(dut):
    """START and UPDATE in one CMD write from IDLE: START is taken first and
    applies the shadow set; the UPDATE then leaves PENDING set, so a shadow
    written during the first tile applies at the boundary after it."""
    first = TileConfig(16, 16, 2)
    second = TileConfig(32, 8, 1, gray=True, rct=False)
    env = await start_env(dut, 3 * tile_cycles(first) + 10000)
    await env.regs.write_shadow(first)
    await env.regs.write(REG_CMD, CMD_START | CMD_UPDATE)
    await env.cycles(10)  # START validates the shadow set first (CFG_LAT)
    await env.check_active(first, "START with UPDATE")
    segments = [
        env.tile(image(env, "noise", first, seed=155), first, "first"),
        env.tile(image(env, "noise", second, seed=156), second, "second"),
    ]
    env.source.start(segments)
    await wait_pixels(env, 10)
    status = await env.regs.read_status()
    assert status.pending == 1, f"PENDING of the UPDATE written with START is gone during the first tile ({status})"
    await env.regs.write_shadow(second)
    await env.finish()
    await env.check_active(second, "boundary after the first tile")
    await env.check_sticky(STICKY_TILE_DONE, "START with UPDATE")


# ---------------------------------------------------------------------------
# APB
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_apb_errors(dut):
    """Unmapped and unaligned addresses: PSLVERR, read data zero, no side
    effect. Read-only writes ignored without error, reserved bits zero, PSTRB."""
    env = await start_env(dut, 20000)
    regs = env.regs
    unmapped = [0x30, 0x34, 0x3C, 0x40, 0x80, 0xFC]
    unaligned = [0x01, 0x02, 0x03, 0x05, 0x09, 0x0E, 0x11, 0x13, 0x21, 0x26, 0x2F]

    await regs.write_irq_en(STICKY_TILE_DONE)
    for offset in unmapped + unaligned:
        value = await regs.read(offset, error_expected=True)
        assert regs.last_pslverr == 1 and value == 0, (
            f"read of {offset:#04x}: PSLVERR {regs.last_pslverr}, data {value:#x}"
        )
    for offset in MAPPED_OFFSETS:
        await regs.read(offset)
        assert regs.last_pslverr == 0, f"PSLVERR on mapped register {offset:#04x}"

    # Erroneous writes next to every register: nothing may change or start.
    for offset in unaligned + unmapped:
        data = CMD_START if (offset & ~3) == REG_CMD else 0xFFFFFFFF
        await regs.write(offset, data, error_expected=True)
        assert regs.last_pslverr == 1, f"write to {offset:#04x} without PSLVERR"
    await env.cycles(10)
    await check_registers(env, "after erroneous writes", {REG_IRQ_EN: STICKY_TILE_DONE})

    # Read-only registers: writes ignored, no error.
    for offset in (REG_ID, REG_PARAM, REG_STATUS, REG_ACT_CFG, REG_ACT_SIZE, REG_TILE_CNT, REG_ABORT_CNT):
        await regs.write(offset, 0xFFFFFFFF)
        assert regs.last_pslverr == 0, f"PSLVERR on a write to read-only {offset:#04x}"
    await check_registers(env, "after writes to read-only registers", {REG_IRQ_EN: STICKY_TILE_DONE})

    # Reserved bits read as zero; the shadow keeps what it holds, as written.
    await regs.write(REG_CFG, 0xFFFFFFFF)
    await regs.write(REG_SIZE, 0xFFFFFFFF)
    await regs.write(REG_IRQ_EN, 0xFFFFFFFF)
    await regs.write(REG_STICKY, 0xFFFFFFFF)
    assert await regs.read(REG_CFG) == 0x0F0F, "CFG reserved bits"
    assert await regs.read(REG_SIZE) == 0xFFFFFFFF, "SIZE keeps 16 bits per side"
    assert await regs.read(REG_IRQ_EN) == STICKY_ALL, "IRQ_EN reserved bits"
    assert await regs.read(REG_STICKY) == 0, "STICKY with nothing set"

    # Byte strobes.
    await regs.write(REG_SIZE, 0)
    await regs.write(REG_SIZE, 0x12345678, strb=0b0101)
    size = await regs.read(REG_SIZE)
    assert size == 0x00340078, f"SIZE after a write with PSTRB 0101 reads {size:#010x}"
    await regs.write(REG_SIZE, 0xFFFFFFFF, strb=0)
    assert await regs.read(REG_SIZE) == 0x00340078, "a write with PSTRB 0 changed SIZE"
    await regs.write(REG_CFG, cfg_word(RESET_CFG))
    await regs.write(REG_CFG, 0x00000A0F, strb=0b0010)
    cfg = await regs.read(REG_CFG)
    assert cfg == (cfg_word(RESET_CFG) & 0xFF) | 0x0A00, f"CFG after a write of byte 1 only reads {cfg:#x}"
    await regs.write(REG_CMD, CMD_START, strb=0b1110)
    await env.cycles(5)
    status = await regs.read_status()
    assert status.raw == 0, f"CMD byte 0 written with its strobe low started the block ({status})"
    assert not env.monitor.beats and not env.monitor.pixels
    await env.finish()


# ---------------------------------------------------------------------------
# Counters and interrupt
# ---------------------------------------------------------------------------


def irq_level_at(env, cycle):
    level = 0
    for change_cycle, value in env.monitor.irq_changes:
        if change_cycle > cycle:
            break
        level = value
    return level


def irq_rises_after(env, cycle):
    return [change for change in env.monitor.irq_changes if change[0] > cycle and change[1] == 1]


async def check_irq_level(env, what):
    sticky = await env.regs.read_sticky()
    enabled = await env.regs.read_irq_en()
    await env.cycles(2)
    level = int(env.dut.irq.value)
    assert level == int(bool(sticky & enabled)), (
        f"{what}: irq {level} with STICKY {sticky:#04x} and IRQ_EN {enabled:#04x}"
    )


@cocotb.test()
async def test_counters_and_irq(dut):
    """TILE_CNT and ABORT_CNT count final beats and markers; irq follows
    STICKY & IRQ_EN, bit by bit, and drops when the bits are cleared."""
    cfg = TileConfig(8, 8, 2)
    env = await start_env(dut, 40000)
    regs = env.regs
    await regs.write_irq_en(STICKY_TILE_DONE)
    await env.begin(cfg)

    # TILE_DONE: irq rises within a few cycles of the final beat, falls on clear.
    first = env.tile(image(env, "noise", cfg, seed=160), cfg, "tile 1")
    env.source.start([first])
    await wait_closed(env, first.label)
    final_cycle = env.monitor.beats[-1][0]
    await env.cycles(5)
    assert irq_level_at(env, final_cycle) == 0, f"irq high before the final beat transferred (cycle {final_cycle})"
    rises = irq_rises_after(env, final_cycle)
    assert rises and rises[0][0] - final_cycle <= 3, f"irq after the final beat (cycle {final_cycle}): {rises[:1]}"
    env.log.info(f"irq rose {rises[0][0] - final_cycle} cycles after the final beat")
    await check_counts(env, 1, 0, "tile 1")
    await regs.write(REG_STICKY, 0)
    await check_irq_level(env, "STICKY written with zeros")
    assert int(dut.irq.value) == 1, "writing zeros to STICKY cleared the interrupt"
    await regs.clear_sticky(STICKY_TILE_DONE)
    await env.cycles(3)
    assert int(dut.irq.value) == 0, "irq still high after clearing TILE_DONE"

    # IRQ_EN masks: an event with its bit disabled raises nothing until enabled.
    await regs.write_irq_en(STICKY_ABORT_DONE)
    second = env.tile(image(env, "ramp_h", cfg, seed=161), cfg, "tile 2")
    env.source.start([second])
    await wait_closed(env, second.label)
    await env.cycles(5)
    assert int(dut.irq.value) == 0, "irq high for a masked TILE_DONE"
    await regs.write_irq_en(STICKY_TILE_DONE | STICKY_ABORT_DONE)
    await env.cycles(3)
    assert int(dut.irq.value) == 1, "irq low with TILE_DONE set and now enabled"
    await regs.write_irq_en(0)
    await env.cycles(3)
    assert int(dut.irq.value) == 0, "irq high with IRQ_EN zero"
    await regs.clear_sticky()

    # Error bits, one at a time.
    await regs.write_irq_en(STICKY_SHORT_ERR)
    short_pixels = image(env, "noise", cfg, seed=162)
    env.expected(short_pixels, cfg)
    short = short_segment(short_pixels, env.pix_w, 20, "short")
    env.scoreboard.expect_marker("short")
    third = env.tile(image(env, "noise", cfg, seed=163), cfg, "tile 3")
    env.source.start([short, third])
    await wait_closed(env, "short")
    await env.cycles(5)
    assert int(dut.irq.value) == 1, "irq low after SHORT_ERR with it enabled"
    await check_irq_level(env, "SHORT_ERR")
    await regs.clear_sticky(STICKY_SHORT_ERR)
    await env.cycles(3)
    assert int(dut.irq.value) == 0, "irq high after clearing SHORT_ERR (ABORT_DONE masked)"
    await wait_closed(env, third.label)
    await check_counts(env, 3, 1, "after the short tile")
    await env.check_sticky(STICKY_TILE_DONE | STICKY_ABORT_DONE, "after the short tile")

    await regs.write_irq_en(STICKY_START_ERR | STICKY_LONG_ERR)
    long_pixels = image(env, "noise", cfg, seed=164)
    env.expected(long_pixels, cfg)
    long_tile = long_segment(long_pixels, env.pix_w, [0, 1, 2], "long")
    env.scoreboard.expect_marker("long")
    fourth = env.tile(image(env, "noise", cfg, seed=165), cfg, "tile 4")
    env.source.start([long_tile, fourth])
    await wait_closed(env, "long")
    await env.cycles(5)
    await check_irq_level(env, "LONG_ERR")
    assert int(dut.irq.value) == 1, "irq low after LONG_ERR with it enabled"
    await wait_closed(env, fourth.label)
    await regs.clear_sticky()
    await regs.cmd_start()
    await env.cycles(3)
    await check_irq_level(env, "START_ERR")
    assert int(dut.irq.value) == 1, "irq low after START_ERR with it enabled"
    await env.check_sticky(STICKY_START_ERR, "START while busy")
    await env.cycles(3)
    assert int(dut.irq.value) == 0, "irq high after clearing START_ERR"

    await regs.write_irq_en(STICKY_CFG_ERR)
    await regs.write_shadow(with_changes(cfg, levels=3))
    await regs.cmd_update()
    fifth = env.tile(image(env, "noise", cfg, seed=166), cfg, "tile 5")
    sixth = env.tile(image(env, "noise", cfg, seed=167), cfg, "tile 6")
    env.source.start([fifth, sixth])
    await wait_closed(env, sixth.label)
    await check_irq_level(env, "CFG_ERR")
    assert int(dut.irq.value) == 1, "irq low after CFG_ERR with it enabled"
    await env.check_sticky(STICKY_TILE_DONE | STICKY_CFG_ERR, "illegal UPDATE")
    await env.finish()
    await check_counts(env, 6, 2, "end")


# ---------------------------------------------------------------------------
# Reset in operation
# ---------------------------------------------------------------------------


async def reset_and_check(env, what):
    """Reset in operation, then: idle ports and reset values, as after power-up."""
    env.scoreboard.close_at_reset(what)
    await env.reset(cycles=3)
    await check_idle_ports(env, f"{what}: first clock after release")
    await check_registers(env, what)
    await env.cycles(50)
    assert int(env.dut.pix_ready.value) == 0 and int(env.dut.coef_valid.value) == 0, f"{what}: block not idle"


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
    """rst_n during the column pass with beats flowing and coef_ready low: the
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
    await reset_and_check(env, "reset in COL(1)")
    env.sink.always_ready()

    await env.begin(after)
    env.source.start([env.tile(image(env, "noise", after, seed=181), after, "after reset")])
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "after reset")
    await check_counts(env, 1, 0, "after reset")


# ---------------------------------------------------------------------------
# Commands on the cycle of an internal event
# ---------------------------------------------------------------------------
#
# The end of a tile's load, its last read and the boundary consuming PENDING
# cannot be seen at the ports. Each test below therefore sweeps the command's
# access phase over cycles that surely contain the event, one tile per cycle
# offset. The held last pixel of every swept tile is released on a cycle of
# the same parity, because the read/write slot toggle runs free: with
# coef_ready high every swept tile then has the timing of the reference tile.

SWEEP_PIXEL_PARITY = 0


async def settled_cycle(env):
    """Wait for the next falling edge and return its cycle number, read once the
    port monitor has counted that edge. An access queued or a pixel released
    now counts from that edge."""
    await FallingEdge(env.dut.clk)
    await Timer(1, unit="ps")
    return env.monitor.cycle


async def run_at_cycles(env, now, actions):
    """Call the actions of {cycle: [action, ...]} at their cycles; `now` is the
    current settled cycle."""
    remaining = sorted(actions.items())
    assert not remaining or remaining[0][0] >= now, f"bench: action for cycle {remaining[0][0]} before {now}"
    cycle = now
    while remaining:
        while remaining and remaining[0][0] == cycle:
            for action in remaining.pop(0)[1]:
                action()
        if remaining:
            cycle = await settled_cycle(env)
            assert cycle <= remaining[0][0], f"bench: cycle {remaining[0][0]} passed without its action"


async def place_held_pixel_and_writes(env, segment, write_groups):
    """Release the held last pixel of `segment` on a cycle of the sweep parity and
    queue each group of writes so that its first access phase falls `offset`
    cycles after that pixel's transfer (write_groups: [(offset, [(register,
    value), ...])], a group's writes back to back). Returns the pixel's cycle
    and the access cycle of every write, checked from the port records."""
    await segment.tail_waiting.wait()
    await env.regs.wait_idle()
    taken_before = len(env.monitor.pixels)
    accesses_before = len(env.monitor.apb_accesses)
    now = await settled_cycle(env)
    # The master drives the setup phase after the next rising edge and the
    # access phase after the one after it; a released pixel is presented
    # after the next rising edge.
    earliest = now + 1
    for offset, _ in write_groups:
        earliest = max(earliest, now + 2 - offset)
    pixel_cycle = earliest + ((earliest - SWEEP_PIXEL_PARITY) % 2)
    actions = {pixel_cycle - 1: [lambda: segment.release_tail(1)]}
    for offset, writes in write_groups:
        for register, value in writes:
            actions.setdefault(pixel_cycle + offset - 2, []).append(
                lambda register=register, value=value: env.regs.write_nowait(register, value)
            )
    await run_at_cycles(env, now, actions)
    await env.regs.wait_idle()
    await wait_until(env, lambda: len(env.monitor.pixels) > taken_before, 1000, "held pixel taken")
    pixel = env.monitor.pixels[taken_before]
    assert pixel.last and pixel.cycle == pixel_cycle, (
        f"bench could not place the held last pixel: taken in cycle {pixel.cycle} (last {pixel.last}), "
        f"wanted {pixel_cycle}"
    )
    accesses = env.monitor.apb_accesses[accesses_before:]
    wanted = [(register, value) for _, writes in write_groups for register, value in writes]
    got = [(access.addr, access.wdata) for access in accesses]
    assert got == wanted, f"bench: APB accesses {accesses}, wanted writes {wanted}"
    return pixel_cycle, [access.cycle for access in accesses]


def final_beat_after(env, cycle):
    """Cycle of the first beat with coef_last and no abort after `cycle`."""
    for beat_cycle, beat in env.monitor.beats:
        if beat_cycle > cycle and beat.last and not beat.abort:
            return beat_cycle
    raise AssertionError(f"no final beat after cycle {cycle}")


class PhaseTrace:
    """STATUS.PHASE in every cycle, as the sequencer drives it to the registers
    (seq_phase, the specification, section Unit interfaces). A STATUS read over
    APB takes two cycles and may miss a one-cycle phase; this sees each cycle."""

    def __init__(self, env):
        self.env = env
        self.phases = {}
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            cycle = await settled_cycle(self.env)
            self.phases[cycle] = int(self.env.dut.seq_phase.value)

    def runs(self, first, last):
        """The phases of cycles first .. last, each run of equal phases once."""
        runs = []
        for cycle in range(first, last + 1):
            phase = self.phases[cycle]
            if not runs or runs[-1] != phase:
                runs.append(phase)
        return runs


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
    (LOAD, ROW, DRAIN, MARK; a prefix of the expected stream, then the marker).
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
        tile = next(tile for tile in env.scoreboard.tiles if tile.label == swept.label)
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
        elif to_mark == [PHASE_LOAD, PHASE_ROW, PHASE_DRAIN, PHASE_MARK]:
            taken = TAKEN_IN_PASSES
        else:
            raise AssertionError(
                f"{swept.label}: phases {names} from the last pixel to the marker; the tile FSM allows "
                f"LOAD, MARK (ABORT in LOAD) or LOAD, ROW, DRAIN, MARK (ABORT in the row pass)"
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

    reference = env.tile(image(env, "noise", cfg, seed=400), cfg, "reference", hold_tail=1)
    env.source.start([reference])
    pixel_cycle, _ = await place_held_pixel_and_writes(env, reference, [])
    await wait_closed(env, reference.label)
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
# reference tile's final beat.
UPDATE_BOUNDARY_SWEEP = range(-20, 21)


@cocotb.test()
async def test_update_as_pending_consumed(dut):
    """An UPDATE swept over a tile boundary, one tile per offset, with set A
    already pending from earlier in the tile and the shadow rewritten to set B
    just before the sweeping UPDATE. The next tile uses A or B; PENDING is
    never lost: unless that boundary applied B, PENDING reads 1 after it and
    the tile after uses B. Every tile is bit-exact with its set, and PENDING
    after the boundary goes from 0 to 1 once as the UPDATE comes later."""
    set_a = TileConfig(16, 16, 2)
    set_b = TileConfig(16, 16, 1, rct=False)
    # Only CFG differs, so that one write moves the shadow from A to B whole.
    assert size_word(set_a) == size_word(set_b) and cfg_word(set_a) != cfg_word(set_b)
    sweep = UPDATE_BOUNDARY_SWEEP
    env = await start_env(dut, (2 * len(sweep) + 3) * tile_cycles(set_a) + 40000)
    await env.begin(set_b)

    def pixels_of(seed):
        return image(env, "noise", set_b, seed=seed)

    reference = env.tile(pixels_of(500), set_b, "reference", hold_tail=1)
    plan = []
    for index, offset in enumerate(sweep):
        swept_pixels, next_pixels = pixels_of(501 + 2 * index), pixels_of(502 + 2 * index)
        swept = tile_segment(swept_pixels, env.pix_w, f"UPDATE {offset:+d}: swept tile", hold_tail=1)
        following = tile_segment(next_pixels, env.pix_w, f"UPDATE {offset:+d}: next tile")
        plan.append((offset, swept, swept_pixels, following, next_pixels))
    last_pixels = pixels_of(600)
    last = tile_segment(last_pixels, env.pix_w, "tile after the sweep")
    swept_and_next = [segment for _, swept, _, following, _ in plan for segment in (swept, following)]
    env.source.start([reference, *swept_and_next, last])
    env.expect_tile(plan[0][2], set_b, plan[0][1].label)

    # Spacing of two queued writes (a rewrite of CFG with its own value).
    await reference.tail_waiting.wait()
    before = len(env.monitor.apb_accesses)
    env.regs.write_nowait(REG_CFG, cfg_word(set_b))
    env.regs.write_nowait(REG_CFG, cfg_word(set_b))
    await env.regs.wait_idle()
    first, second = env.monitor.apb_accesses[before : before + 2]
    spacing = second.cycle - first.cycle
    pixel_cycle, _ = await place_held_pixel_and_writes(env, reference, [])
    await wait_closed(env, reference.label)
    latency = final_beat_after(env, pixel_cycle) - pixel_cycle
    env.log.info(f"reference: final beat {latency} cycles after the last pixel; writes {spacing} cycles apart")

    observations = []
    for index, (offset, swept, _, following, next_pixels) in enumerate(plan):
        await swept.tail_waiting.wait()
        status = await env.regs.read_status()
        assert status.pending == 0, f"{swept.label}: PENDING set while the tile loads ({status})"
        await env.check_active(set_b, f"{swept.label} loading")
        await env.regs.write(REG_CFG, cfg_word(set_a))
        await env.regs.cmd_update()
        status = await env.regs.read_status()
        assert status.pending == 1, f"{swept.label}: UPDATE of set A did not set PENDING ({status})"
        pixel_cycle, (shadow_cycle, update_cycle) = await place_held_pixel_and_writes(
            env, swept, [(latency + offset - spacing, [(REG_CFG, cfg_word(set_b)), (REG_CMD, CMD_UPDATE)])]
        )
        assert update_cycle - (pixel_cycle + latency) == offset and update_cycle - shadow_cycle == spacing, (
            f"bench: shadow write in cycle {shadow_cycle}, UPDATE in {update_cycle}"
        )
        # After the boundary: the next tile has begun and the UPDATE is written.
        await wait_pixels(env, len(env.monitor.pixels) + 1)
        act_cfg = await env.regs.read_act_cfg()
        act_size = await env.regs.read_act_size()
        status = await env.regs.read_status()
        active = (act_cfg.raw, act_size.raw)
        if active == (cfg_word(set_a), size_word(set_a)):
            next_set = set_a
        elif active == (cfg_word(set_b), size_word(set_b)):
            next_set = set_b
        else:
            raise AssertionError(f"{following.label}: active set {act_cfg}, {act_size} is neither A nor B")
        env.expect_tile(next_pixels, next_set, following.label)
        name = "A" if next_set == set_a else "B"
        assert next_set == set_b or status.pending == 1, (
            f"UPDATE {offset:+d}: PENDING lost: the boundary applied set A, but PENDING reads 0 after it, "
            f"so the UPDATE of set B never applies"
        )
        # Unless PENDING is lost, the tile after the next one uses B.
        if index + 1 < len(plan):
            env.expect_tile(plan[index + 1][2], set_b, plan[index + 1][1].label)
        else:
            env.expect_tile(last_pixels, set_b, last.label)
        await wait_closed(env, swept.label)
        final_offset = update_cycle - final_beat_after(env, pixel_cycle)
        env.log.info(
            f"UPDATE {offset:+d} (access {final_offset:+d} cycles from the swept tile's final beat): "
            f"next tile uses {name}, PENDING after the boundary {status.pending}"
        )
        observations.append((final_offset, name, status.pending))
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "UPDATE swept over the boundary")
    await check_counts(env, 2 * len(plan) + 2, 0, "UPDATE swept over the boundary")

    observations.sort()
    pending = [value for _, _, value in observations]
    uses_a = [int(name == "A") for _, name, _ in observations]
    assert pending == sorted(pending) and uses_a == sorted(uses_a), (
        f"a later UPDATE gave an earlier outcome (the tiles have the same timing): {observations}"
    )
    assert 0 in pending and 1 in pending, f"the sweep did not cross the consumption of PENDING: {observations}"
