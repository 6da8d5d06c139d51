"""Unit tests of the register unit arbor_dwt_regs through an APB master:
reset values, read/write with byte strobes, read-only and unmapped
accesses, command pulses, PENDING, STICKY with write-one-to-clear, the
interrupt, the counters and the read-only views of the active set and status.
"""

import logging
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge
from cocotbext.apb import ApbBus, ApbMaster

from unit import (
    DEFAULT_PARAMETERS,
    check_unique_suffixes,
    rtl_sources,
    run_unit_case,
    start_clock_and_reset,
    unit_test,
    unit_widths,
)

# Register map, typed from the specification's table (byte offsets).
ID, PARAM, CFG, SIZE, CMD, STATUS = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14
ACT_CFG, ACT_SIZE, STICKY, IRQ_EN, TILE_CNT, ABORT_CNT = 0x18, 0x1C, 0x20, 0x24, 0x28, 0x2C
MAPPED = [ID, PARAM, CFG, SIZE, CMD, STATUS, ACT_CFG, ACT_SIZE, STICKY, IRQ_EN, TILE_CNT, ABORT_CNT]
READ_ONLY = [ID, PARAM, STATUS, ACT_CFG, ACT_SIZE, TILE_CNT, ABORT_CNT]
ID_VALUE = 0x41445754  # "ADWT"
# Implemented bits of the writable registers; the rest read as zero.
CFG_BITS = 0x0000_0F0F  # [0] ENABLE [1] SIGNED [2] RCT [3] GRAY [11:8] LEVELS
SIZE_BITS = 0xFFFF_FFFF  # [15:0] WIDTH [31:16] HEIGHT
STICKY_BITS = 0x3F
START, UPDATE, ABORT = 1 << 0, 1 << 1, 1 << 2
TILE_DONE, ABORT_DONE, CFG_ERR, START_ERR, SHORT_ERR, LONG_ERR = (1 << bit for bit in range(6))
# STICKY bit set by each event input of the unit.
EVENT_BITS = {
    "out_tile_done": TILE_DONE,
    "out_abort_done": ABORT_DONE,
    "cfg_reject": CFG_ERR,
    "ing_short_err": SHORT_ERR,
    "ing_long_err": LONG_ERR,
}
PULSE_INPUTS = ["seq_pending_clr"] + list(EVENT_BITS)
PHASE_IDLE, PHASE_ROW, PHASE_COL, PHASE_DRAIN = 0, 4, 5, 6
# A build whose PARAM fields and reset values all differ from the default.
VARIANT_PARAMETERS = {"PIX_W": 12, "MAX_TILE": 128, "LEVELS_MAX": 4}


def cfg_value(enable, signed_input, rct, gray, levels):
    return enable | signed_input << 1 | rct << 2 | gray << 3 | levels << 8


def size_value(width, height):
    return width | height << 16


def merge_bytes(old, new, strobe):
    mask = 0
    for byte in range(4):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask) | (new & mask)


class RegsBench:
    """Cycle-based bench around an APB master. Every cycle ends at a falling
    edge, where the bench records the unit's outputs and the APB phase, then
    drives the pulse inputs scheduled for that cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.widths = unit_widths()
        self.cycle = 0
        self.trace = {}
        self.schedule = {}
        self.master = None

    def reset_levels(self):
        widths = self.widths
        return {
            "seq_busy": 0,
            "seq_phase": PHASE_IDLE,
            "seq_level": 0,
            "cfg_act_enable": 0,
            "cfg_act_signed": 0,
            "cfg_act_rct": 1,
            "cfg_act_gray": 0,
            "cfg_act_levels": widths.levels_max,
            "cfg_act_log2w": widths.log2_tile,
            "cfg_act_log2h": widths.log2_tile,
        }

    async def start(self):
        idle = {name: 0 for name in PULSE_INPUTS} | self.reset_levels()
        idle |= {"apb_psel": 0, "apb_penable": 0, "apb_pwrite": 0, "apb_paddr": 0, "apb_pwdata": 0, "apb_pstrb": 0}
        await start_clock_and_reset(self.dut, idle)
        self.master = ApbMaster(ApbBus.from_prefix(self.dut, "apb"), self.dut.clk, seednum=7)
        self.master.log.setLevel(logging.WARNING)
        self.master.return_int = True
        assert len(self.dut.seq_level) == self.widths.level_w
        assert len(self.dut.cfg_act_levels) == self.widths.level_w
        assert len(self.dut.cfg_act_log2w) == self.widths.log2w_w

    # --- time ---------------------------------------------------------------

    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        psel = int(dut.apb_psel.value)
        penable = int(dut.apb_penable.value)
        self.trace[self.cycle] = {
            "setup": psel and not penable,
            "access": psel and penable,
            "write": int(dut.apb_pwrite.value),
            "addr": int(dut.apb_paddr.value),
            "start": int(dut.regs_start.value),
            "abort": int(dut.regs_abort.value),
            "pending": int(dut.regs_pending.value),
            "irq": int(dut.irq.value),
            "pready": int(dut.apb_pready.value),
        }
        for name in PULSE_INPUTS:
            getattr(dut, name).value = self.schedule.pop((self.cycle, name), 0)

    async def ticks(self, count):
        for _ in range(count):
            await self.tick()

    def pulse_at(self, cycle, name):
        assert cycle > self.cycle, "a pulse can only be scheduled for a later cycle"
        self.schedule[(cycle, name)] = 1

    async def pulse(self, *names):
        """Pulse the named inputs together in the next cycle."""
        for name in names:
            self.pulse_at(self.cycle + 1, name)
        await self.tick()

    def set_levels(self, **levels):
        for name, value in levels.items():
            getattr(self.dut, name).value = value

    def pulses_between(self, name, first, last):
        return [cycle for cycle in range(first, last + 1) if self.trace[cycle][name]]

    # --- APB ----------------------------------------------------------------

    async def apb(self, coroutine):
        task = cocotb.start_soon(coroutine)
        while not task.done():
            await self.tick()
        await self.tick()
        return task.result()

    async def read(self, address, error=False):
        return await self.apb(self.master.read(address, error_expected=error))

    async def write(self, address, data, strobe=0xF, error=False):
        await self.apb(self.master.write(address, data, strb=strobe, error_expected=error))

    async def write_timed(self, address, data, strobe=0xF, events=(), settle=6):
        """Write with input pulses placed relative to the write's access phase.

        events: (offset, input name) pairs, offset in cycles from the access
        phase cycle (-2 or later). Returns the access phase cycle."""
        call_cycle = self.cycle + 1
        access_cycle = call_cycle + 2  # setup phase in the cycle after the call
        for offset, name in events:
            assert offset >= -2
            self.pulse_at(access_cycle + offset, name)
        await self.tick()
        self.master.write_nowait(address, data, strb=strobe)
        while self.cycle < access_cycle + settle:
            await self.tick()
        entry = self.trace[access_cycle]
        assert entry["access"] and entry["write"] and entry["addr"] == address, (
            f"the APB access phase was expected in cycle {access_cycle}: the bench lost alignment"
        )
        assert self.trace[access_cycle - 1]["setup"]
        return access_cycle

    async def snapshot(self):
        return {address: await self.read(address) for address in MAPPED}

    # --- expected values ----------------------------------------------------

    def param_value(self):
        widths = self.widths
        return widths.pix_w | widths.coef_w << 8 | widths.levels_max << 16 | widths.log2_tile << 24

    def reset_cfg(self):
        return cfg_value(0, 0, 1, 0, self.widths.levels_max)

    def reset_size(self):
        return size_value(self.widths.max_tile, self.widths.max_tile)

    def check_shadow_outputs(self, cfg, size):
        dut = self.dut
        got = {
            "enable": int(dut.regs_shd_enable.value),
            "signed": int(dut.regs_shd_signed.value),
            "rct": int(dut.regs_shd_rct.value),
            "gray": int(dut.regs_shd_gray.value),
            "levels": int(dut.regs_shd_levels.value),
            "width": int(dut.regs_shd_width.value),
            "height": int(dut.regs_shd_height.value),
        }
        expected = {
            "enable": cfg & 1,
            "signed": cfg >> 1 & 1,
            "rct": cfg >> 2 & 1,
            "gray": cfg >> 3 & 1,
            "levels": cfg >> 8 & 0xF,
            "width": size & 0xFFFF,
            "height": size >> 16,
        }
        assert got == expected, f"shadow outputs: expected {expected}, got {got}"

    async def check_register(self, address, expected):
        value = await self.read(address)
        assert value == expected, f"register 0x{address:02x}: expected 0x{expected:08x}, got 0x{value:08x}"


async def started_bench(dut, seed):
    bench = RegsBench(dut, random.Random(seed))
    await bench.start()
    await bench.ticks(2)
    return bench


@unit_test(max_cycles=5_000)
async def regs_reset_values(dut):
    """Every register and every output after reset (specification, Register map)."""
    bench = await started_bench(dut, 301)
    bench.check_shadow_outputs(bench.reset_cfg(), bench.reset_size())
    for name in ("regs_start", "regs_abort", "regs_pending", "irq"):
        assert int(getattr(dut, name).value) == 0, f"{name} high after reset"
    assert int(dut.apb_pready.value) == 1, "apb_pready must always be 1"
    expected = {
        ID: ID_VALUE,
        PARAM: bench.param_value(),
        CFG: bench.reset_cfg(),
        SIZE: bench.reset_size(),
        CMD: 0,
        STATUS: 0,
        ACT_CFG: bench.reset_cfg(),
        ACT_SIZE: bench.reset_size(),
        STICKY: 0,
        IRQ_EN: 0,
        TILE_CNT: 0,
        ABORT_CNT: 0,
    }
    for address, value in expected.items():
        await bench.check_register(address, value)
    # Reading again in the reverse order gives the same values.
    for address in reversed(MAPPED):
        await bench.check_register(address, expected[address])
    first, last = 1, bench.cycle
    assert all(entry["pready"] for entry in bench.trace.values()), "apb_pready low"
    assert bench.pulses_between("start", first, last) == [] and bench.pulses_between("abort", first, last) == []


@unit_test(max_cycles=20_000)
async def regs_rw_byte_strobes(dut):
    """CFG, SIZE and IRQ_EN read back as written, byte by byte under pstrb,
    reserved bits as zero; the shadow outputs follow CFG and SIZE."""
    bench = await started_bench(dut, 302)
    rng = bench.rng
    expected = {CFG: bench.reset_cfg(), SIZE: bench.reset_size(), IRQ_EN: 0}
    implemented = {CFG: CFG_BITS, SIZE: SIZE_BITS, IRQ_EN: STICKY_BITS}
    for step in range(300):
        address = rng.choice(list(expected))
        data = rng.getrandbits(32) if step % 7 else rng.choice((0, 0xFFFF_FFFF))
        strobe = rng.randrange(16) if step % 5 else 0xF
        await bench.write(address, data, strobe)
        expected[address] = merge_bytes(expected[address], data, strobe) & implemented[address]
        bench.check_shadow_outputs(expected[CFG], expected[SIZE])
        check_address = rng.choice(list(expected))
        await bench.check_register(check_address, expected[check_address])
    for address, value in expected.items():
        await bench.check_register(address, value)
    assert int(dut.irq.value) == 0, "irq without any sticky bit"


@unit_test(max_cycles=20_000)
async def regs_read_only_ignore_writes(dut):
    """Writes to ID, PARAM, STATUS, ACT_CFG, ACT_SIZE, TILE_CNT and ABORT_CNT
    complete without error and change nothing; CMD reads as zero."""
    bench = await started_bench(dut, 303)
    rng = bench.rng
    bench.set_levels(seq_busy=1, seq_phase=PHASE_COL, seq_level=1, cfg_act_enable=1, cfg_act_gray=1, cfg_act_rct=0)
    for _ in range(3):
        await bench.pulse("out_tile_done", "out_abort_done")
    await bench.pulse("out_tile_done")
    await bench.write(CFG, 0x0000_0207)
    await bench.write(SIZE, 0x0020_0010)
    before = await bench.snapshot()
    assert before[TILE_CNT] == 4 and before[ABORT_CNT] == 3
    first = bench.cycle
    for address in READ_ONLY:
        for data in (0xFFFF_FFFF, 0, rng.getrandbits(32), before[address] ^ 0xFFFF_FFFF):
            await bench.write(address, data)
    for data in (0, 0xFFFF_FFF8):
        await bench.write(CMD, data)
    after = await bench.snapshot()
    assert after == before, f"a write to a read-only register changed state: {before} -> {after}"
    assert after[CMD] == 0
    bench.check_shadow_outputs(0x0000_0207, 0x0020_0010)
    last = bench.cycle
    assert bench.pulses_between("start", first, last) == [] and bench.pulses_between("abort", first, last) == []
    assert bench.pulses_between("pending", first, last) == []


@unit_test(max_cycles=30_000)
async def regs_unmapped_addresses(dut):
    """Every unmapped or unaligned address: PSLVERR, read data zero, and no side
    effect on any register, shadow output, command or sticky bit."""
    bench = await started_bench(dut, 304)
    await bench.write(IRQ_EN, 0x0000_0015)
    await bench.write(CFG, 0x0000_010B)
    await bench.write(SIZE, 0x1234_5678)
    for name in EVENT_BITS:
        await bench.pulse(name)
    await bench.pulse("out_tile_done")
    bench.set_levels(seq_phase=PHASE_ROW, seq_busy=1, seq_level=2)
    await bench.ticks(3)
    before = await bench.snapshot()
    irq_before = int(dut.irq.value)
    assert before[STICKY] == TILE_DONE | ABORT_DONE | CFG_ERR | SHORT_ERR | LONG_ERR and irq_before == 1
    first = bench.cycle
    unmapped = [address for address in range(256) if address not in MAPPED]
    assert len(unmapped) == 244
    for address in unmapped:
        value = await bench.read(address, error=True)
        assert value == 0, f"read of unmapped address 0x{address:02x} returned 0x{value:08x}, not zero"
        await bench.write(address, 0xFFFF_FFFF, 0xF, error=True)
    after = await bench.snapshot()
    assert after == before, f"an unmapped access changed state: {before} -> {after}"
    bench.check_shadow_outputs(0x0000_010B, 0x1234_5678)
    last = bench.cycle
    for name in ("start", "abort", "pending"):
        assert bench.pulses_between(name, first, last) == [], f"{name} asserted by an unmapped access"
    assert int(dut.irq.value) == irq_before


@unit_test(max_cycles=10_000)
async def regs_cmd_pulses(dut):
    """CMD bits pulse regs_start and regs_abort for exactly one cycle, one cycle
    after the access phase; START while seq_busy is high is not forwarded and
    sets START_ERR; pstrb without byte 0 pulses nothing."""
    bench = await started_bench(dut, 305)

    async def command(data, strobe=0xF):
        access = await bench.write_timed(CMD, data, strobe)
        window = (access - 2, access + 6)
        return access, bench.pulses_between("start", *window), bench.pulses_between("abort", *window)

    access, starts, aborts = await command(START)
    assert starts == [access + 1] and aborts == [], f"START: start pulses {starts}, abort pulses {aborts}"
    access, starts, aborts = await command(ABORT)
    assert starts == [] and aborts == [access + 1], f"ABORT: start pulses {starts}, abort pulses {aborts}"
    access, starts, aborts = await command(START | UPDATE | ABORT)
    assert starts == [access + 1] and aborts == [access + 1], f"all three: {starts}, {aborts}"
    assert bench.trace[access + 2]["pending"] == 1, "UPDATE written with START did not set PENDING"
    await bench.check_register(STICKY, 0)
    await bench.pulse("seq_pending_clr")
    await bench.ticks(1)
    assert int(dut.regs_pending.value) == 0

    # Bits outside CMD[2:0] and writes without byte 0 pulse nothing.
    for data, strobe in ((START | UPDATE | ABORT, 0b1110), (0x0707_0700, 0xF), (0, 0xF)):
        access, starts, aborts = await command(data, strobe)
        assert starts == [] and aborts == [], f"CMD 0x{data:08x} strobe {strobe:04b} pulsed"
        assert int(dut.regs_pending.value) == 0, f"CMD 0x{data:08x} strobe {strobe:04b} set PENDING"

    # START while busy: ignored, START_ERR; ABORT is still forwarded.
    bench.set_levels(seq_busy=1, seq_phase=PHASE_ROW, seq_level=1)
    await bench.ticks(3)
    access, starts, aborts = await command(START)
    assert starts == [], "START forwarded while seq_busy was high"
    await bench.check_register(STICKY, START_ERR)
    access, starts, aborts = await command(START | ABORT)
    assert starts == [] and aborts == [access + 1]
    await bench.write(STICKY, START_ERR)
    await bench.check_register(STICKY, 0)
    bench.set_levels(seq_busy=0, seq_phase=PHASE_IDLE, seq_level=0)
    await bench.ticks(3)
    access, starts, aborts = await command(START)
    assert starts == [access + 1]
    await bench.check_register(STICKY, 0)
    await bench.check_register(CMD, 0)

    # Back-to-back CMD writes: one pulse each.
    first = bench.cycle
    bench.master.write_nowait(CMD, START)
    bench.master.write_nowait(CMD, ABORT)
    bench.master.write_nowait(CMD, START | ABORT)
    await bench.ticks(16)
    accesses = [cycle for cycle in range(first, bench.cycle + 1) if bench.trace[cycle]["access"]]
    assert len(accesses) == 3
    assert bench.pulses_between("start", first, bench.cycle) == [accesses[0] + 1, accesses[2] + 1]
    assert bench.pulses_between("abort", first, bench.cycle) == [accesses[1] + 1, accesses[2] + 1]


@unit_test(max_cycles=10_000)
async def regs_pending_update_and_clear(dut):
    """UPDATE sets PENDING and seq_pending_clr clears it. A clear registered on
    the same edge as the UPDATE's set loses to it, so that no UPDATE is lost;
    a clear in a cycle where PENDING is already visible consumes it."""
    bench = await started_bench(dut, 306)
    access = await bench.write_timed(CMD, UPDATE)
    risen = [cycle for cycle in range(access - 2, access + 6) if bench.trace[cycle]["pending"]]
    assert risen, "UPDATE did not set PENDING"
    visible = risen[0]
    # The command pulses one cycle after the access phase, so PENDING shows
    # in that cycle or, registered from the pulse, in the next one.
    assert visible in (access + 1, access + 2), f"PENDING rose {visible - access} cycles after the access phase"
    dut._log.info("PENDING visible %d cycle(s) after the UPDATE access phase", visible - access)
    assert risen == list(range(visible, access + 6)), "PENDING did not hold"
    await bench.ticks(20)
    assert int(dut.regs_pending.value) == 1, "PENDING did not hold"
    await bench.check_register(STATUS, 1 << 1)
    clear_cycle = bench.cycle + 1
    await bench.pulse("seq_pending_clr")
    await bench.tick()
    assert bench.trace[clear_cycle + 1]["pending"] == 0, "seq_pending_clr did not clear PENDING"
    await bench.check_register(STATUS, 0)
    await bench.pulse("seq_pending_clr")
    await bench.ticks(2)
    assert int(dut.regs_pending.value) == 0

    # Clear pulses around an UPDATE, relative to the cycle PENDING shows in.
    latency = visible - access
    for delta, survives in ((-2, True), (-1, True), (0, False), (1, False)):
        for already_pending in (False, True):
            if already_pending:
                await bench.write(CMD, UPDATE)
                await bench.ticks(2)
                assert int(dut.regs_pending.value) == 1
            offset = latency + delta
            access = await bench.write_timed(CMD, UPDATE, events=[(offset, "seq_pending_clr")])
            assert bench.trace[access + 5]["pending"] == int(survives), (
                f"clear {offset} cycles after the UPDATE access, PENDING visible {latency} cycles after it "
                f"(already pending: {already_pending}): PENDING should {'stay set' if survives else 'be cleared'}"
            )
            await bench.check_register(STATUS, int(survives) << 1)
            await bench.pulse("seq_pending_clr")
            await bench.ticks(2)
            assert int(dut.regs_pending.value) == 0


@unit_test(max_cycles=10_000)
async def regs_start_clears_pending(dut):
    """A forwarded START clears PENDING in its own write and an UPDATE in the
    same write sets it again; a START refused while busy leaves PENDING alone."""
    bench = await started_bench(dut, 312)

    async def pending_after(data):
        access = await bench.write_timed(CMD, data)
        pending = bench.trace[access + 4]["pending"]
        status = await bench.read(STATUS)
        assert status >> 1 & 1 == pending, f"STATUS.PENDING {status >> 1 & 1}, regs_pending {pending}"
        return pending

    for _ in range(2):
        assert await pending_after(UPDATE) == 1
        assert await pending_after(START) == 0, "a forwarded START did not clear PENDING"
        assert await pending_after(START) == 0
        assert await pending_after(START | UPDATE) == 1, "UPDATE with START did not leave PENDING set"
        assert await pending_after(START | UPDATE) == 1
        assert await pending_after(START | ABORT) == 0
        assert await pending_after(UPDATE | ABORT) == 1
        bench.set_levels(seq_busy=1, seq_phase=PHASE_ROW, seq_level=1)
        await bench.ticks(3)
        assert await pending_after(START) == 1, "a START refused while busy cleared PENDING"
        await bench.pulse("seq_pending_clr")
        await bench.ticks(2)
        assert int(dut.regs_pending.value) == 0
        assert await pending_after(START) == 0
        assert await pending_after(START | UPDATE) == 1
        await bench.check_register(STICKY, START_ERR)
        await bench.write(STICKY, START_ERR)
        await bench.pulse("seq_pending_clr")
        bench.set_levels(seq_busy=0, seq_phase=PHASE_IDLE, seq_level=0)
        await bench.ticks(3)
        assert int(dut.regs_pending.value) == 0


@unit_test(max_cycles=20_000)
async def regs_sticky_set_and_clear(dut):
    """Each event input sets its STICKY bit; writing one clears it, writing
    zero or a write without byte 0 does not; an event in the cycle of the
    clearing write wins."""
    bench = await started_bench(dut, 307)
    for name, bit in EVENT_BITS.items():
        await bench.pulse(name)
        await bench.check_register(STICKY, bit)
        await bench.write(STICKY, STICKY_BITS & ~bit)
        await bench.check_register(STICKY, bit)
        await bench.write(STICKY, 0xFFFF_FFFF, strobe=0b1110)
        await bench.check_register(STICKY, bit)
        await bench.write(STICKY, bit)
        await bench.check_register(STICKY, 0)
        # An event in the cycle of the clearing write's access phase wins.
        for offset, survives in ((-2, False), (-1, False), (0, True), (1, True)):
            await bench.pulse(name)
            await bench.write_timed(STICKY, bit, events=[(offset, name)])
            await bench.check_register(STICKY, bit if survives else 0)
            await bench.write(STICKY, bit)
            await bench.check_register(STICKY, 0)
    # START_ERR sets and clears like the others.
    bench.set_levels(seq_busy=1, seq_phase=PHASE_DRAIN, seq_level=1)
    await bench.ticks(2)
    await bench.write(CMD, START)
    await bench.check_register(STICKY, START_ERR)
    await bench.write(STICKY, STICKY_BITS & ~START_ERR)
    await bench.check_register(STICKY, START_ERR)
    await bench.write(STICKY, START_ERR)
    await bench.check_register(STICKY, 0)
    # Several bits at once, random clear masks.
    rng = bench.rng
    expected = 0
    for _ in range(60):
        names = [name for name in EVENT_BITS if rng.random() < 0.4]
        if names:
            await bench.pulse(*names)
            for name in names:
                expected |= EVENT_BITS[name]
        mask = rng.getrandbits(32)
        await bench.write(STICKY, mask)
        expected &= ~mask & STICKY_BITS
        await bench.check_register(STICKY, expected)


@unit_test(max_cycles=20_000)
async def regs_irq_enable(dut):
    """irq is high exactly while STICKY & IRQ_EN is not zero."""
    bench = await started_bench(dut, 308)
    rng = bench.rng
    sticky, enable = 0, 0
    for step in range(200):
        action = rng.randrange(3)
        if action == 0:
            names = [name for name in EVENT_BITS if rng.random() < 0.3]
            if names:
                await bench.pulse(*names)
                for name in names:
                    sticky |= EVENT_BITS[name]
        elif action == 1:
            enable = rng.getrandbits(32)
            await bench.write(IRQ_EN, enable)
            enable &= STICKY_BITS
        else:
            mask = rng.getrandbits(6) if step % 3 else STICKY_BITS
            await bench.write(STICKY, mask)
            sticky &= ~mask
        await bench.ticks(2)
        assert int(dut.irq.value) == int(sticky & enable != 0), (
            f"irq = {int(dut.irq.value)} with STICKY 0x{sticky:02x} and IRQ_EN 0x{enable:02x}"
        )
        if step % 20 == 0:
            await bench.check_register(STICKY, sticky)
            await bench.check_register(IRQ_EN, enable)
    # Every single bit raises irq on its own.
    await bench.write(STICKY, STICKY_BITS)
    for name, bit in EVENT_BITS.items():
        await bench.write(IRQ_EN, bit)
        await bench.ticks(2)
        assert int(dut.irq.value) == 0
        await bench.pulse(name)
        await bench.ticks(2)
        assert int(dut.irq.value) == 1, f"{name} with its enable bit did not raise irq"
        await bench.write(IRQ_EN, STICKY_BITS & ~bit)
        await bench.ticks(2)
        assert int(dut.irq.value) == 0, f"{name} raised irq with its enable bit clear"
        await bench.write(STICKY, bit)


@unit_test(max_cycles=20_000)
async def regs_counters(dut):
    """TILE_CNT counts out_tile_done pulses and ABORT_CNT out_abort_done pulses,
    on consecutive cycles too; reads and STICKY clears leave them alone."""
    bench = await started_bench(dut, 309)
    rng = bench.rng
    tiles, aborts = 0, 0
    for burst in range(40):
        length = rng.randint(1, 12)
        for _ in range(length):
            names = [name for name in ("out_tile_done", "out_abort_done") if rng.random() < 0.6]
            await bench.pulse(*names)
            tiles += "out_tile_done" in names
            aborts += "out_abort_done" in names
        if burst % 4 == 0:
            await bench.write(STICKY, STICKY_BITS)
        await bench.check_register(TILE_CNT, tiles)
        await bench.check_register(ABORT_CNT, aborts)
    # A long run of pulses on every cycle.
    for _ in range(300):
        await bench.pulse("out_tile_done", "out_abort_done")
    tiles += 300
    aborts += 300
    await bench.check_register(TILE_CNT, tiles)
    await bench.check_register(ABORT_CNT, aborts)
    await bench.check_register(TILE_CNT, tiles)
    await bench.check_register(STICKY, TILE_DONE | ABORT_DONE)


@unit_test(max_cycles=20_000)
async def regs_active_set_view(dut):
    """ACT_CFG and ACT_SIZE show the cfg_act_* inputs (sizes in samples)."""
    bench = await started_bench(dut, 310)
    rng = bench.rng
    widths = bench.widths
    for _ in range(150):
        active = {
            "cfg_act_enable": rng.randrange(2),
            "cfg_act_signed": rng.randrange(2),
            "cfg_act_rct": rng.randrange(2),
            "cfg_act_gray": rng.randrange(2),
            "cfg_act_levels": rng.randint(1, widths.levels_max),
            "cfg_act_log2w": rng.randint(3, widths.log2_tile),
            "cfg_act_log2h": rng.randint(3, widths.log2_tile),
        }
        bench.set_levels(**active)
        await bench.ticks(3)
        await bench.check_register(
            ACT_CFG,
            cfg_value(
                active["cfg_act_enable"],
                active["cfg_act_signed"],
                active["cfg_act_rct"],
                active["cfg_act_gray"],
                active["cfg_act_levels"],
            ),
        )
        await bench.check_register(ACT_SIZE, size_value(1 << active["cfg_act_log2w"], 1 << active["cfg_act_log2h"]))
    # The shadow set is independent of the active set.
    bench.check_shadow_outputs(bench.reset_cfg(), bench.reset_size())
    await bench.check_register(CFG, bench.reset_cfg())


@unit_test(max_cycles=20_000)
async def regs_status_view(dut):
    """STATUS shows seq_busy, PENDING, seq_phase and seq_level."""
    bench = await started_bench(dut, 311)
    rng = bench.rng
    pending = 0
    for step in range(150):
        phase = rng.randrange(8)
        level = rng.randint(1, bench.widths.levels_max) if phase in (PHASE_ROW, PHASE_COL, PHASE_DRAIN) else 0
        bench.set_levels(seq_busy=int(phase != PHASE_IDLE), seq_phase=phase, seq_level=level)
        if step % 10 == 3:
            await bench.write(CMD, UPDATE)
            pending = 1
        elif step % 10 == 7:
            await bench.pulse("seq_pending_clr")
            pending = 0
        await bench.ticks(3)
        expected = int(phase != PHASE_IDLE) | pending << 1 | phase << 4 | level << 8
        await bench.check_register(STATUS, expected)


CASES = [
    "regs_reset_values",
    "regs_rw_byte_strobes",
    "regs_read_only_ignore_writes",
    "regs_unmapped_addresses",
    "regs_cmd_pulses",
    "regs_pending_update_and_clear",
    "regs_start_clears_pending",
    "regs_sticky_set_and_clear",
    "regs_irq_enable",
    "regs_counters",
    "regs_active_set_view",
    "regs_status_view",
]
check_unique_suffixes(CASES)
SOURCES = rtl_sources("arbor_dwt_regs.v", "chk/arbor_dwt_apb_chk.sv")


@pytest.mark.parametrize("parameters", [DEFAULT_PARAMETERS, VARIANT_PARAMETERS], ids=["default", "variant"])
@pytest.mark.parametrize("testcase", CASES)
def test_regs(testcase, parameters):
    seed = 1 + CASES.index(testcase)
    run_unit_case("regs", "arbor_dwt_regs", SOURCES, parameters, "unit.test_regs", testcase, seed)
