"""Top-level cocotb tests of arbor_idwt's register interface: reset values,
read-back of the shadow set, read-only and reserved bits, byte strobes,
APB error responses on unmapped and unaligned addresses, the tile and abort
counters and the interrupt.
"""

import cocotb

from arbor_idwt.model.idwt_model import CAUSE_DUP, TileConfig
from arbor_idwt.tb.apb_regs import (
    MAPPED_OFFSETS,
    PHASE_IDLE,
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
    REG_VERSION,
    STICKY_ABORT_DONE,
    STICKY_ALL,
    STICKY_CFG_ERR,
    STICKY_DUP_ERR,
    STICKY_START_ERR,
    STICKY_TILE_DONE,
    encode_size,
)
from arbor_idwt.tb.coefs import beat_run
from arbor_idwt.tb.env import with_changes
from arbor_idwt.top.common import (
    check_counts,
    check_registers,
    check_status,
    good_tile,
    reset_and_check,
    send,
    start_env,
    tile_cycles,
    wait_closed,
)
from arbor_idwt.top.error_tests import forward, with_duplicate
from cases import idwt_cases

SEED = idwt_cases.DIRECTED_SEEDS["config"] + 0x400
READ_ONLY = (REG_ID, REG_PARAM, REG_STATUS, REG_ACT_CFG, REG_ACT_SIZE, REG_TILE_CNT, REG_ABORT_CNT, REG_VERSION)
# CFG's writable fields: ENABLE, SIGNED, RCT, GRAY and LEVELS[11:8].
CFG_FIELDS = 0x0000_0F0F


@cocotb.test()
async def test_registers_after_reset(dut):
    """Every register at its reset value; the shadow set reads back as written
    (16-bit WIDTH and HEIGHT, 4-bit LEVELS, reserved bits zero); IRQ_EN keeps
    11 bits; read-only registers ignore writes without error; byte strobes
    write only their bytes; a reset restores everything."""
    env = await start_env(dut, 20000)
    regs = env.regs
    await check_registers(env, "after reset")
    changed = {}
    for value in (0xFFFF_FFFF, 0x1234_5678, 0):
        await regs.write(REG_CFG, value)
        await regs.write(REG_SIZE, value)
        await regs.write(REG_IRQ_EN, value)
        for offset, mask in ((REG_CFG, CFG_FIELDS), (REG_SIZE, 0xFFFF_FFFF), (REG_IRQ_EN, STICKY_ALL)):
            got = await regs.read(offset)
            assert got == value & mask, f"register {offset:#04x} reads {got:#010x} after writing {value:#010x}"
    for offset in READ_ONLY:
        await regs.write(offset, 0xFFFF_FFFF)
        assert regs.last_pslverr == 0, f"PSLVERR on a write to read-only register {offset:#04x}"
    await regs.write(REG_STICKY, 0xFFFF_FFFF)
    await check_registers(env, "after writes to read-only registers and STICKY", changed={REG_CFG: 0, REG_SIZE: 0})
    # Byte strobes: each byte of SIZE alone, then CFG's bytes.
    await regs.write(REG_SIZE, encode_size(0x1111, 0x2222))
    for byte in range(4):
        await regs.write(REG_SIZE, 0xA5A5_A5A5, strb=1 << byte)
    got = await regs.read(REG_SIZE)
    assert got == 0xA5A5_A5A5, f"SIZE {got:#010x} after four single-byte writes"
    await regs.write(REG_SIZE, 0x0000_0000, strb=0b0101)
    got = await regs.read(REG_SIZE)
    assert got == 0xA500_A500, f"SIZE {got:#010x} after a write of bytes 0 and 2"
    await regs.write(REG_CFG, 0x0000_0F0F, strb=0b0010)
    got = await regs.read(REG_CFG)
    assert got == 0x0000_0F00, f"CFG {got:#010x} after a write of byte 1 (LEVELS) only"
    await regs.write(REG_CFG, 0xFFFF_FF0F, strb=0b1101)
    got = await regs.read(REG_CFG)
    assert got == 0x0000_0F0F, f"CFG {got:#010x} after a write of bytes 0, 2 and 3"
    changed = {REG_CFG: 0x0000_0F0F, REG_SIZE: 0xA500_A500}
    await check_registers(env, "after the byte writes", changed=changed)
    # CMD with no byte strobe for its byte does nothing.
    await regs.write(REG_CMD, 0x0000_0001, strb=0b1110)
    await env.cycles(5)
    await check_status(env, "CMD START without its byte strobe", busy=0, phase=PHASE_IDLE)
    await reset_and_check(env, "reset after register writes")


# Unmapped offsets: past the map and unaligned offsets of mapped registers.
UNMAPPED = (0x34, 0x38, 0x3C, 0x40, 0x80, 0xFC, 0x01, 0x02, 0x03, 0x09, 0x0E, 0x11, 0x22, 0x27, 0x31)


@cocotb.test()
async def test_apb_errors(dut):
    """Unmapped and unaligned addresses: PSLVERR, read data zero, no side
    effect on a write (CFG, CMD, STICKY and IRQ_EN untouched); mapped
    accesses around them answer without error."""
    env = await start_env(dut, 20000)
    regs = env.regs
    await regs.write(REG_IRQ_EN, STICKY_START_ERR)
    for offset in UNMAPPED:
        value = await regs.read(offset, error_expected=True)
        assert regs.last_pslverr == 1 and value == 0, (
            f"read of unmapped {offset:#04x}: PSLVERR {regs.last_pslverr}, data {value:#010x}"
        )
        await regs.write(offset, 0xFFFF_FFFF, error_expected=True)
        assert regs.last_pslverr == 1, f"write to unmapped {offset:#04x} without PSLVERR"
        got = await regs.read(REG_ID)
        assert regs.last_pslverr == 0 and got == 0x41494457, f"ID after the access to {offset:#04x}: {got:#010x}"
    await env.cycles(10)
    await check_registers(env, "after the unmapped accesses", changed={REG_IRQ_EN: STICKY_START_ERR})
    assert int(dut.irq.value) == 0, "irq high after unmapped accesses"
    for offset in MAPPED_OFFSETS:
        if offset != REG_CMD:
            await regs.read(offset)
            assert regs.last_pslverr == 0, f"PSLVERR on a read of mapped {offset:#04x}"


def irq_rises_after(env, cycle):
    return [change for change in env.monitor.irq_changes if change[0] > cycle and change[1] == 1]


async def check_irq_level(env, what):
    sticky = await env.regs.read_sticky()
    enabled = await env.regs.read_irq_en()
    await env.cycles(2)
    level = int(env.dut.irq.value)
    assert level == int(bool(sticky & enabled)), f"{what}: irq {level} with STICKY {sticky:#05x} and IRQ_EN {enabled:#05x}"
    return level


@cocotb.test()
async def test_counters_and_irq(dut):
    """TILE_CNT and ABORT_CNT count final pixels and markers; irq follows
    STICKY & IRQ_EN bit by bit, rises within a few cycles of the event and
    drops when the bits are cleared or masked."""
    cfg = TileConfig(8, 8, 2)
    env = await start_env(dut, 20 * tile_cycles(cfg, 2) + 20000)
    regs = env.regs
    await regs.write_irq_en(STICKY_TILE_DONE)
    await env.begin(cfg)

    first = good_tile(env, cfg, "tile 1", SEED)
    await send(env, [first])
    await wait_closed(env, first.label, max_cycles=tile_cycles(cfg, 2))
    final_cycle = env.monitor.pixels[-1].cycle
    await env.cycles(5)
    rises = irq_rises_after(env, final_cycle - 1)
    assert rises and 0 < rises[0][0] - final_cycle <= 3, f"irq after the final pixel (cycle {final_cycle}): {rises[:1]}"
    env.log.info(f"irq rose {rises[0][0] - final_cycle} cycles after the final pixel")
    await check_counts(env, 1, 0, "tile 1")
    await regs.write(REG_STICKY, 0)
    assert await check_irq_level(env, "STICKY written with zeros") == 1, "writing zeros to STICKY cleared the interrupt"
    await regs.clear_sticky(STICKY_TILE_DONE)
    await env.cycles(3)
    assert int(dut.irq.value) == 0, "irq still high after clearing TILE_DONE"

    # IRQ_EN masks: a disabled event raises nothing until it is enabled.
    await regs.write_irq_en(STICKY_ABORT_DONE)
    second = good_tile(env, cfg, "tile 2", SEED + 1)
    await send(env, [second])
    await wait_closed(env, second.label, max_cycles=tile_cycles(cfg, 2))
    await env.cycles(5)
    assert int(dut.irq.value) == 0, "irq high for a masked TILE_DONE"
    await regs.write_irq_en(STICKY_TILE_DONE | STICKY_ABORT_DONE)
    await env.cycles(3)
    assert int(dut.irq.value) == 1, "irq low with TILE_DONE set and now enabled"
    await regs.write_irq_en(0)
    await env.cycles(3)
    assert int(dut.irq.value) == 0, "irq high with IRQ_EN zero"
    await regs.clear_sticky()

    # An error: DUP_ERR and ABORT_DONE, the marker counted.
    await regs.write_irq_en(STICKY_DUP_ERR)
    beats = with_duplicate(forward(env, cfg, SEED + 2), 30, 3) + forward(env, cfg, SEED + 3)
    outcomes = env.expect_stream(beats, cfg, "duplicate")
    assert outcomes[0].cause == CAUSE_DUP
    await send(env, [beat_run(beats, "duplicate then good")])
    await wait_closed(env, "duplicate #1", max_cycles=tile_cycles(cfg, 3))
    assert await check_irq_level(env, "DUP_ERR") == 1, "irq low after DUP_ERR with it enabled"
    await regs.clear_sticky(STICKY_DUP_ERR)
    await env.cycles(3)
    assert int(dut.irq.value) == 0, "irq high after clearing DUP_ERR (the others masked)"
    await check_counts(env, 3, 1, "after the duplicate")
    await env.check_sticky(STICKY_TILE_DONE | STICKY_ABORT_DONE, "after the duplicate")

    # START_ERR and CFG_ERR.
    await regs.write_irq_en(STICKY_START_ERR | STICKY_CFG_ERR)
    await regs.cmd_start()
    assert await check_irq_level(env, "START_ERR") == 1, "irq low after START_ERR with it enabled"
    await env.check_sticky(STICKY_START_ERR, "START while busy")
    await env.cycles(3)
    assert int(dut.irq.value) == 0, "irq high after clearing START_ERR"
    await regs.write_shadow(with_changes(cfg, levels=3))
    await regs.cmd_update()
    third = good_tile(env, cfg, "tile 3", SEED + 4)
    fourth = good_tile(env, cfg, "tile 4", SEED + 5)
    await send(env, [third, fourth])
    await wait_closed(env, fourth.label, max_cycles=tile_cycles(cfg, 4))
    assert await check_irq_level(env, "CFG_ERR") == 1, "irq low after CFG_ERR with it enabled"
    await env.check_sticky(STICKY_TILE_DONE | STICKY_CFG_ERR, "illegal UPDATE")
    await env.finish()
    await check_counts(env, 5, 1, "end")
