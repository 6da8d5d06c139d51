"""Top-level cocotb tests of arbor-dwt's register interface: reset values,
the release number (VERSION), APB error responses, read-only and reserved
bits, byte strobes, the tile and abort counters and the interrupt.
"""

import cocotb

from arbor_dwt.model.dwt_model import TileConfig
from arbor_dwt.tb.apb_regs import (
    CMD_START,
    MAPPED_OFFSETS,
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
    VERSION_MAJOR,
    VERSION_MINOR,
    VERSION_VALUE,
    cfg_word,
)
from arbor_dwt.tb.env import with_changes
from arbor_dwt.tb.pixels import long_segment, short_segment, tile_segment
from arbor_dwt.top.common import (
    check_counts,
    check_idle_ports,
    check_registers,
    image,
    reset_config,
    start_env,
    wait_closed,
)

# ---------------------------------------------------------------------------
# Reset values and APB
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
    after_reset = reset_config(env.params)
    waiting = image(env, "noise", after_reset)
    env.expected(waiting, after_reset)
    env.source.start([tile_segment(waiting, env.pix_w)])
    await env.cycles(200)
    assert not env.monitor.pixels, "a pixel was taken before START"
    assert not env.monitor.beats, "a beat came out before START"
    status = await env.regs.read_status()
    assert status.raw == 0, f"STATUS {status} while idle"
    # The waiting pixel stays valid: the valid/ready rule forbids withdrawing it.
    await env.finish()


@cocotb.test()
async def test_version_release(dut):
    """Reset, then one APB read of VERSION: release 2.0, MAJOR in [15:8] and
    MINOR in [7:0], the upper half zero, no PSLVERR. test_registers_after_reset
    reads it too, among all registers; this one names the release in its
    failure."""
    env = await start_env(dut, 2000)
    value = await env.regs.read_version()
    assert env.regs.last_pslverr == 0, "PSLVERR on the read of VERSION"
    assert value == VERSION_VALUE, (
        f"VERSION reads {value:#010x} (release {value >> 8 & 0xFF}.{value & 0xFF}), "
        f"expected {VERSION_VALUE:#010x} (release {VERSION_MAJOR}.{VERSION_MINOR})"
    )
    await env.finish()


@cocotb.test()
async def test_apb_errors(dut):
    """Unmapped and unaligned addresses: PSLVERR, read data zero, no side
    effect. Read-only writes ignored without error, reserved bits zero, PSTRB."""
    env = await start_env(dut, 20000)
    regs = env.regs
    unmapped = [0x34, 0x38, 0x3C, 0x40, 0x80, 0xFC]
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
    after_reset = reset_config(env.params)
    await regs.write(REG_CFG, cfg_word(after_reset))
    await regs.write(REG_CFG, 0x00000A0F, strb=0b0010)
    cfg = await regs.read(REG_CFG)
    assert cfg == (cfg_word(after_reset) & 0xFF) | 0x0A00, f"CFG after a write of byte 1 only reads {cfg:#x}"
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
