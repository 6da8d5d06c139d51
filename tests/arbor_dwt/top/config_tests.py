"""Top-level cocotb tests of arbor-dwt's run-time configuration: shadow writes
and UPDATE applied at tile boundaries, writes on the cycle of a tile's last
pixel, illegal sets at a boundary and at START, START while busy, START with
UPDATE, and an UPDATE swept over the boundary that consumes PENDING.
"""

import cocotb

from arbor_dwt.model.dwt_model import TileConfig, is_legal
from arbor_dwt.tb.apb_regs import (
    CMD_START,
    CMD_UPDATE,
    PHASE_COL,
    PHASE_DRAIN,
    PHASE_IDLE,
    PHASE_LOAD,
    PHASE_ROW,
    REG_CFG,
    REG_CMD,
    REG_SIZE,
    STICKY_CFG_ERR,
    STICKY_START_ERR,
    STICKY_TILE_DONE,
    cfg_word,
    size_word,
)
from arbor_dwt.tb.env import describe_cfg, with_changes
from arbor_dwt.tb.pixels import tile_segment
from arbor_dwt.top.common import (
    check_counts,
    final_beat_after,
    image,
    place_held_pixel_and_writes,
    reset_config,
    start_env,
    tile_cycles,
    wait_closed,
    wait_pixels,
    write_on_held_pixel,
)

# ---------------------------------------------------------------------------
# Changes at tile boundaries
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


# ---------------------------------------------------------------------------
# Illegal sets
# ---------------------------------------------------------------------------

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
# A legal width and height whose smaller side leaves an LL band under 2
# samples: the rule takes the minimum of the two sides, so each side in turn
# is the limiting one, next to a larger and a much larger other side.
LL_BAND_CHANGES = [
    ("8x16 at 3 levels, width-limited LL band under 2", dict(width=8, height=16, levels=3)),
    ("8x64 at 3 levels, width-limited LL band under 2", dict(width=8, height=64, levels=3)),
    ("64x8 at 3 levels, height-limited LL band under 2", dict(width=64, height=8, levels=3)),
    ("16x8 at 3 levels, ENABLE 0", dict(width=16, height=8, levels=3, enable=False)),
    ("8x16 at 3 levels, ENABLE 0", dict(width=8, height=16, levels=3, enable=False)),
]
ILLEGAL_CHANGES += LL_BAND_CHANGES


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


# START validates with the same rules: the size rules, and every entry from
# the 8x8 one on (LL band, GRAY with RCT, ENABLE 0, the LL band limits).
ILLEGAL_AT_START = ILLEGAL_CHANGES[:4] + ILLEGAL_CHANGES[10:]


@cocotb.test()
async def test_illegal_set_at_start(dut):
    """START with an illegal set: rejected, CFG_ERR, the block stays IDLE with
    the active set unchanged. START with ENABLE 0 applies the set and stays IDLE."""
    legal = TileConfig(16, 32, 2, signed=True)
    env = await start_env(dut, 3 * tile_cycles(legal) + 20000)
    waiting = env.tile(image(env, "noise", legal, seed=21), legal, "first legal tile")
    env.source.start([waiting])
    for description, changes in ILLEGAL_AT_START:
        cfg = with_changes(legal, **changes)
        await env.begin(cfg)
        await env.cycles(20)
        status = await env.regs.read_status()
        assert (status.busy, status.phase) == (0, PHASE_IDLE), f"{description}: START left IDLE ({status})"
        await env.check_sticky(STICKY_CFG_ERR, f"START with {description}")
        await env.check_active(reset_config(env.params), f"START with {description}")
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
# START while busy, START with UPDATE
# ---------------------------------------------------------------------------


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
# UPDATE on the cycle a boundary consumes PENDING
# ---------------------------------------------------------------------------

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
