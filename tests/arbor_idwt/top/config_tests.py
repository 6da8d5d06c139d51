"""Top-level cocotb tests of arbor_idwt's configuration: tiles back to back
with UPDATE changing size, levels and mode; configuration writes on the
cycle of a tile's last beat; illegal sets at a boundary and at START; START
while busy; START with UPDATE; ENABLE cleared; an UPDATE swept over the
boundary that consumes PENDING.
"""

import cocotb

from arbor_idwt.model.idwt_model import ORDER_EMISSION, ORDER_RANDOM, ORDER_RESOLUTION, TileConfig
from arbor_idwt.tb.apb_regs import (
    CMD_START,
    CMD_UPDATE,
    PHASE_COL,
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
    encode_cfg,
    encode_size,
    size_word,
)
from arbor_idwt.tb.env import describe_cfg, with_changes
from arbor_idwt.top.common import (
    APB_ACCESS_DELAY,
    CMD_PULSE_DELAY,
    NetTrace,
    check_counts,
    check_registers,
    check_status,
    check_waiting_for_beats,
    good_tile,
    in_phase,
    place_held_beat,
    queue_write,
    reset_config,
    send,
    start_env,
    tile_cycles,
    wait_closed,
    wait_for_phase,
    wait_pixels,
    wait_until,
)
from cases import idwt_cases

SEED = idwt_cases.DIRECTED_SEEDS["config"]
# Cycles after a tile's final pixel by which the boundary has applied a set.
BOUNDARY_SETTLE = 24


async def after_boundary(env, cfg, what, pending=0):
    """The boundary after the tile just closed has made cfg active."""
    await env.cycles(BOUNDARY_SETTLE)
    await env.check_active(cfg, what)
    await check_status(env, what, busy=1, pending=pending)


# ---------------------------------------------------------------------------
# UPDATE between tiles
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_update_back_to_back(dut):
    """Six tiles back to back, each UPDATE written while the tile before loads,
    changing width, height, levels, RCT, GRAY and SIGNED; the three beat orders
    and random gaps; every tile exact and the active set right after each
    boundary."""
    sets = [
        (TileConfig(32, 32, 3), ORDER_EMISSION),
        (TileConfig(16, 64, 2, rct=False, signed=True), ORDER_RANDOM),
        (TileConfig(64, 8, 1, rct=False, gray=True), ORDER_RESOLUTION),
        (TileConfig(8, 8, 2, signed=True), ORDER_RANDOM),
        (TileConfig(64, 64, 3, rct=False), ORDER_EMISSION),
        (TileConfig(16, 32, 3, rct=False, gray=True, signed=True), ORDER_RESOLUTION),
    ]
    env = await start_env(dut, sum(tile_cycles(cfg, 3) for cfg, _ in sets) + 20000)
    await env.begin(sets[0][0])
    runs = []
    for index, (cfg, order) in enumerate(sets):
        label = f"tile {index} {describe_cfg(cfg)} {order}"
        runs.append(good_tile(env, cfg, label, SEED + index, order=order, gap_prob=0.1 * (index % 3), seed=SEED + 10))
    env.source.start(runs)
    for index, (cfg, _) in enumerate(sets):
        await wait_until(
            env,
            lambda: len(env.monitor.beats) > sum(c.width * c.height for c, _ in sets[:index]),
            tile_cycles(cfg, 3),
            f"first beat of tile {index}",
        )
        if index + 1 < len(sets):
            await env.regs.write_shadow(sets[index + 1][0])
            await env.regs.cmd_update()
            await check_status(env, f"UPDATE during tile {index}", busy=1, pending=1)
        await wait_closed(env, runs[index].label, max_cycles=tile_cycles(cfg, 3))
        if index + 1 < len(sets):
            await after_boundary(env, sets[index + 1][0], f"boundary after tile {index}")
    await env.finish()
    env.report_cycles()
    await env.check_sticky(STICKY_TILE_DONE, "UPDATE back to back")
    await check_counts(env, len(sets), 0, "UPDATE back to back")


# ---------------------------------------------------------------------------
# Configuration writes on the cycle of a tile's last beat
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_config_write_on_last_beat(dut):
    """APB access phases on the rising edge that takes a tile's last beat:
    the tile keeps its descriptor in every case. A shadow write alone changes
    nothing after; an UPDATE on that edge applies the shadow from the next
    tile; a shadow write on that edge with an UPDATE already pending is what
    the boundary samples; CFG, SIZE and UPDATE back to back ending on it."""
    base = TileConfig(32, 16, 2)
    env = await start_env(dut, 12 * tile_cycles(base, 2) + 20000)
    await env.begin(base)
    active = base
    tiles = 0
    scenarios = [
        ("SIZE write alone", TileConfig(16, 16, 2), False, "size", False),
        ("UPDATE on the last beat", TileConfig(16, 32, 3, rct=False), True, "update", True),
        ("SIZE write with UPDATE pending", TileConfig(32, 32, 3, rct=False), True, "size", True),
        ("CFG write with UPDATE pending", TileConfig(32, 32, 2, rct=False, gray=True), True, "cfg", True),
        ("CFG, SIZE, UPDATE ending on it", TileConfig(64, 16, 1, signed=True), True, "all", True),
    ]
    for index, (name, new, applies, what, update) in enumerate(scenarios):
        # Before the last beat: the shadow set, except the register written on it.
        if what in ("size", "update"):
            await env.regs.write(REG_CFG, cfg_word(new))
        if what in ("cfg", "update"):
            await env.regs.write(REG_SIZE, size_word(new))
        if update and what != "update" and what != "all":
            await env.regs.cmd_update()
        label = f"{name}: loading tile"
        run = good_tile(env, active, label, SEED + 20 + index, order=ORDER_RANDOM, hold_tail=1)
        env.source.start([run])
        writes = {
            "size": [(REG_SIZE, size_word(new))],
            "cfg": [(REG_CFG, cfg_word(new))],
            "update": [(REG_CMD, CMD_UPDATE)],
            "all": [(REG_CFG, cfg_word(new)), (REG_SIZE, size_word(new)), (REG_CMD, CMD_UPDATE)],
        }[what]
        accesses_before = len(env.monitor.apb_accesses)
        # Consecutive writes three cycles apart, the last one's access phase on
        # the edge that takes the beat.
        actions = {}
        for position, (register, value) in enumerate(writes):
            offset = -APB_ACCESS_DELAY - 3 * (len(writes) - 1 - position)
            actions.setdefault(offset, []).append(queue_write(env, register, value))
        beat_cycle = await place_held_beat(env, run, actions, min(actions))
        await env.regs.wait_idle()
        last_access = env.monitor.apb_accesses[accesses_before + len(writes) - 1]
        assert last_access.cycle == beat_cycle, (
            f"bench could not place the write: access phase in cycle {last_access.cycle}, last beat in {beat_cycle}"
        )
        await wait_closed(env, label, max_cycles=tile_cycles(active, 2))
        tiles += 1
        following = new if applies else active
        await after_boundary(env, following, f"{name}: after the boundary")
        next_run = good_tile(env, following, f"{name}: next tile", SEED + 40 + index)
        await send(env, [next_run])
        await wait_closed(env, next_run.label, max_cycles=tile_cycles(following, 2))
        tiles += 1
        active = following
        # Shadow back to the active set for the next scenario.
        await env.regs.write_shadow(active)
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "writes on the last beat")
    await check_counts(env, tiles, 0, "writes on the last beat")


# ---------------------------------------------------------------------------
# Illegal sets
# ---------------------------------------------------------------------------


def illegal_sets(max_tile, levels_max):
    """(name, CFG word, SIZE word) of sets every rule of Validation rejects."""
    legal = TileConfig(16, 16, 2)
    return [
        ("width not a power of two", cfg_word(legal), encode_size(48, 16)),
        ("width below 8", cfg_word(legal), encode_size(4, 16)),
        ("width above MAX_TILE", cfg_word(legal), encode_size(2 * max_tile, 16)),
        ("height 0", cfg_word(legal), encode_size(16, 0)),
        ("height 0xFFFF", cfg_word(legal), encode_size(16, 0xFFFF)),
        ("levels 0", encode_cfg(1, 0, 1, 0, 0), size_word(legal)),
        ("levels above LEVELS_MAX", encode_cfg(1, 0, 1, 0, levels_max + 1), size_word(legal)),
        ("levels 15", encode_cfg(1, 0, 1, 0, 15), size_word(legal)),
        ("LL band under 2 samples", encode_cfg(1, 0, 1, 0, 3), encode_size(8, 64)),
        ("GRAY with RCT", encode_cfg(1, 0, 1, 1, 2), size_word(legal)),
        ("ENABLE 0 and illegal", encode_cfg(0, 0, 0, 0, 0), size_word(legal)),
    ]


@cocotb.test()
async def test_illegal_set_at_boundary(dut):
    """UPDATE with an illegal set: rejected whole at the boundary, CFG_ERR,
    PENDING cleared, the old set stays and the next tile is decoded with it."""
    cfg = TileConfig(8, 8, 2)
    env = await start_env(dut, 30 * tile_cycles(cfg, 2) + 20000)
    await env.begin(cfg)
    sets = illegal_sets(env.params.max_tile, env.params.levels_max)
    for index, (name, cfg_value, size_value) in enumerate(sets):
        await env.regs.write(REG_CFG, cfg_value)
        await env.regs.write(REG_SIZE, size_value)
        await env.regs.cmd_update()
        run = good_tile(env, cfg, f"tile before '{name}' is rejected", SEED + 60 + index)
        await send(env, [run])
        await wait_closed(env, run.label, max_cycles=tile_cycles(cfg, 2))
        await after_boundary(env, cfg, f"'{name}' rejected", pending=0)
        await env.check_sticky(STICKY_TILE_DONE | STICKY_CFG_ERR, f"'{name}' at a boundary")
    last = good_tile(env, cfg, "tile after the rejected sets", SEED + 80)
    await send(env, [last])
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "tile after the rejected sets")
    await check_counts(env, len(sets) + 1, 0, "illegal sets at a boundary")


@cocotb.test()
async def test_illegal_set_at_start(dut):
    """START with an illegal set: rejected, CFG_ERR, the block returns to IDLE
    with the reset active set and coef_ready low; a legal START then runs."""
    env = await start_env(dut, 40000)
    sets = illegal_sets(env.params.max_tile, env.params.levels_max)
    after_reset = reset_config(env.params)
    for name, cfg_value, size_value in sets:
        await env.regs.write(REG_CFG, cfg_value)
        await env.regs.write(REG_SIZE, size_value)
        await env.regs.cmd_start()
        await env.cycles(10)
        await check_status(env, f"START with '{name}'", busy=0, phase=PHASE_IDLE, pending=0)
        await env.check_active(after_reset, f"START with '{name}'")
        await env.check_sticky(STICKY_CFG_ERR, f"START with '{name}'")
        assert int(dut.coef_ready.value) == 0, f"coef_ready high after START with '{name}'"
    await check_registers(
        env, "after the rejected STARTs", changed={REG_CFG: sets[-1][1], REG_SIZE: sets[-1][2]}
    )
    cfg = TileConfig(16, 8, 1, signed=True)
    await env.begin(cfg)
    await env.cycles(10)
    await env.check_active(cfg, "legal START")
    run = good_tile(env, cfg, "tile after the rejected STARTs", SEED + 90)
    await send(env, [run])
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "legal START")


# ---------------------------------------------------------------------------
# START while busy, START with UPDATE, ENABLE cleared
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_start_while_busy(dut):
    """START in LOAD before the first beat, mid-load and in the passes: ignored
    (the tile exact, nothing restarted), START_ERR each time."""
    cfg = TileConfig(32, 32, 2)
    env = await start_env(dut, 3 * tile_cycles(cfg, 2) + 20000)
    await env.begin(cfg)
    await wait_for_phase(env, in_phase(PHASE_LOAD), "LOAD")
    await env.regs.cmd_start()
    await env.check_sticky(STICKY_START_ERR, "START in LOAD before the first beat")
    run = good_tile(env, cfg, "tile under STARTs", SEED + 100, gap_prob=0.2, seed=SEED + 101)
    env.source.start([run])
    await wait_until(env, lambda: len(env.monitor.beats) >= 300, tile_cycles(cfg), "300 beats")
    await env.regs.cmd_start()
    await env.check_sticky(STICKY_START_ERR, "START mid-load")
    await wait_for_phase(env, lambda phase, _: phase in (PHASE_ROW, PHASE_COL), "a pass", max_cycles=tile_cycles(cfg))
    await env.regs.cmd_start()
    await env.check_sticky(STICKY_START_ERR, "START in a pass")
    await wait_pixels(env, 100, max_cycles=tile_cycles(cfg))
    await env.regs.cmd_start()
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE | STICKY_START_ERR, "START in ROW(1)")
    await check_counts(env, 1, 0, "START while busy")
    await check_waiting_for_beats(env, "START while busy")


@cocotb.test()
async def test_start_with_update(dut):
    """START and UPDATE in one write: START applies the shadow set and PENDING
    stays set for the first boundary, which samples the shadow set again (here
    changed after the START): the second tile uses the changed set."""
    first = TileConfig(16, 16, 2)
    second = TileConfig(32, 8, 1, rct=False, signed=True)
    env = await start_env(dut, 3 * tile_cycles(first, 2) + 20000)
    await env.regs.write_shadow(first)
    await env.regs.write(REG_CMD, CMD_START | CMD_UPDATE)
    await env.cycles(10)
    await env.check_active(first, "START with UPDATE")
    await check_status(env, "START with UPDATE", busy=1, pending=1)
    await env.regs.write_shadow(second)
    runs = [good_tile(env, first, "first tile", SEED + 110), good_tile(env, second, "second tile", SEED + 111)]
    env.source.start(runs)
    await wait_closed(env, runs[0].label, max_cycles=tile_cycles(first, 2))
    await after_boundary(env, second, "first boundary after START with UPDATE", pending=0)
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "START with UPDATE")
    await check_counts(env, 2, 0, "START with UPDATE")


@cocotb.test()
async def test_enable_cleared(dut):
    """UPDATE with ENABLE cleared stops the block after the current tile: the
    boundary applies the set and the block goes IDLE (coef_ready low with a
    beat waiting) until START, which takes the waiting tile."""
    cfg = TileConfig(16, 16, 2)
    env = await start_env(dut, 4 * tile_cycles(cfg, 2) + 20000)
    await env.begin(cfg)
    stopped = with_changes(cfg, enable=False)
    runs = [good_tile(env, cfg, "last tile before the stop", SEED + 120), good_tile(env, cfg, "tile after START", SEED + 121)]
    env.source.start(runs)
    await wait_until(env, lambda: len(env.monitor.beats) >= 10, 1000, "10 beats")
    await env.regs.write_shadow(stopped)
    await env.regs.cmd_update()
    await wait_closed(env, runs[0].label, max_cycles=tile_cycles(cfg, 2))
    await env.cycles(BOUNDARY_SETTLE)
    await env.check_active(stopped, "ENABLE cleared at the boundary")
    await check_status(env, "ENABLE cleared", busy=0, phase=PHASE_IDLE, pending=0)
    await env.cycles(500)
    assert int(dut.coef_valid.value) == 1 and int(dut.coef_ready.value) == 0, "the stopped block took a beat"
    await env.regs.write_shadow(cfg)
    await env.regs.cmd_start()
    await env.finish()
    await env.check_sticky(STICKY_TILE_DONE, "ENABLE cleared, then START")
    await check_counts(env, 2, 0, "ENABLE cleared")


# ---------------------------------------------------------------------------
# UPDATE as a boundary consumes PENDING
# ---------------------------------------------------------------------------


@cocotb.test()
async def test_update_as_pending_consumed(dut):
    """A second UPDATE swept over the boundary that consumes a pending one: an
    UPDATE written before the consuming cycle merges with it (PENDING clear
    after the boundary); one whose access phase is in that cycle (its set and
    the boundary's clear on the same edge: the set wins, as for STICKY) or
    later leaves PENDING set for the next boundary. The outcomes follow in
    that order, one write falls in the consuming cycle, and every tile is
    exact with the changed set."""
    base = TileConfig(16, 8, 1)
    changed = TileConfig(16, 8, 1, rct=False)
    env = await start_env(dut, 40 * tile_cycles(base, 2) + 20000)
    trace = NetTrace(env, ("iseq_phase", "iseq_level", "iseq_pending_clr", "ireg_pending"))
    await env.begin(base)
    # Reference: the consuming cycle after a tile whose last beat is held.
    await env.regs.cmd_update()
    run = good_tile(env, base, "reference", SEED + 130, hold_tail=1)
    env.source.start([run])
    beat_cycle = await place_held_beat(env, run)
    await wait_closed(env, run.label, max_cycles=tile_cycles(base, 2))
    await env.cycles(BOUNDARY_SETTLE)
    consumed = trace.high_cycles("iseq_pending_clr", beat_cycle)
    assert consumed, "no boundary consumed PENDING after the reference tile"
    consume_offset = consumed[0] - beat_cycle
    env.log.info(f"PENDING consumed {consume_offset} cycles after the final beat")
    tiles = 1
    results = []
    cfg = base
    for index, offset in enumerate(range(-4, 4)):
        label = f"UPDATE {offset:+d} cycles from the consuming cycle"
        target = changed if cfg == base else base
        await env.regs.write_shadow(target)
        await env.regs.cmd_update()
        run = good_tile(env, cfg, label, SEED + 140 + index, hold_tail=1)
        env.source.start([run])
        pulse_offset = consume_offset + offset
        accesses_before = len(env.monitor.apb_accesses)
        beat_cycle = await place_held_beat(
            env, run, {pulse_offset - CMD_PULSE_DELAY: [queue_write(env, REG_CMD, CMD_UPDATE)]}
        )
        await wait_closed(env, label, max_cycles=tile_cycles(cfg, 2))
        await env.cycles(BOUNDARY_SETTLE)
        clear = [cycle for cycle in trace.high_cycles("iseq_pending_clr", beat_cycle) if cycle < beat_cycle + 2000]
        assert clear, f"{label}: no boundary consumed PENDING"
        access = env.monitor.apb_accesses[accesses_before]
        assert access.write and access.addr == REG_CMD, f"bench: unexpected APB access {access}"
        # The UPDATE pulses, and PENDING rises, in the cycle after the access
        # phase: the write sets PENDING on the edge that ends its access phase,
        # the boundary clears it on the edge that ends iseq_pending_clr.
        assert access.cycle + 1 == beat_cycle + pulse_offset, f"bench could not place the UPDATE: access in {access.cycle}"
        status = await check_status(env, label, busy=1)
        results.append((offset, access.cycle - clear[0], status.pending))
        await env.check_active(target, f"{label}: after the boundary")
        cfg = target
        tiles += 1
        if status.pending:
            # The next boundary consumes the second UPDATE (same shadow set).
            follow = good_tile(env, cfg, f"{label}: next tile", SEED + 160 + index)
            await send(env, [follow])
            await wait_closed(env, follow.label, max_cycles=tile_cycles(cfg, 2))
            tiles += 1
            await env.cycles(BOUNDARY_SETTLE)
            await check_status(env, f"{label}: after the second boundary", busy=1, pending=0)
        await env.check_sticky(STICKY_TILE_DONE, label)
    await env.finish()
    env.log.info(f"UPDATE offset, access phase - consuming cycle, PENDING after: {results}")
    pendings = [pending for _, _, pending in results]
    assert pendings == sorted(pendings) and 0 in pendings and 1 in pendings, (
        f"PENDING after the boundary does not go from 0 to 1 over the sweep: {results}"
    )
    at_consume = [pending for _, distance, pending in results if distance == 0]
    assert at_consume == [1], f"no single UPDATE written on the consuming edge leaving PENDING set: {results}"
    for _, distance, pending in results:
        assert pending == int(distance >= 0), (
            f"PENDING {pending} after an UPDATE whose access phase is {distance:+d} cycles from the consuming cycle"
        )
    await check_counts(env, tiles, 0, "UPDATE swept over the boundary")
