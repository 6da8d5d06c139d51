"""Unit tests of the register unit arbor_dwt_regs through an APB master:
reset values, read/write with byte strobes, read-only and unmapped
accesses, command pulses, PENDING, STICKY with write-one-to-clear, the
interrupt, the counters, VERSION and the read-only views of the active set
and status.
"""

import logging
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge
from cocotbext.apb import ApbBus, ApbMaster

from arbor_dwt.unit.bench import (
    DEFAULT_PARAMETERS,
    check_unique_suffixes,
    rtl_sources,
    run_unit_case,
    start_clock_and_reset,
    unit_test,
    unit_widths,
)

# Register map, typed from the specification's table on purpose, independent
# of every other testbench (byte offsets).
ID, PARAM, CFG, SIZE, CMD, STATUS = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14
ACT_CFG, ACT_SIZE, STICKY, IRQ_EN, TILE_CNT, ABORT_CNT = 0x18, 0x1C, 0x20, 0x24, 0x28, 0x2C
VERSION = 0x30
MAPPED = [ID, PARAM, CFG, SIZE, CMD, STATUS, ACT_CFG, ACT_SIZE, STICKY, IRQ_EN, TILE_CNT, ABORT_CNT, VERSION]
READ_ONLY = [ID, PARAM, STATUS, ACT_CFG, ACT_SIZE, TILE_CNT, ABORT_CNT, VERSION]
ID_VALUE = 0x41445754  # "ADWT"
# Release 2.0 (the specification, Register map): [15:8] MAJOR = 2, [7:0] MINOR = 0.
VERSION_MAJOR, VERSION_MINOR = 2, 0
VERSION_VALUE = VERSION_MAJOR << 8 | VERSION_MINOR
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
# Specification, section Commands: a CMD write pulses its commands in the
# cycle after the access phase, and PENDING rises in that same cycle.
COMMAND_DELAY = 1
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
            "wdata": int(dut.apb_pwdata.value),
            "strb": int(dut.apb_pstrb.value),
            "start": int(dut.regs_start.value),
            "abort": int(dut.regs_abort.value),
            "pending": int(dut.regs_pending.value),
            "irq": int(dut.irq.value),
            "pready": int(dut.apb_pready.value),
        }
        driven = []
        for name in PULSE_INPUTS:
            value = self.schedule.pop((self.cycle, name), 0)
            getattr(dut, name).value = value
            if value:
                driven.append(name)
        # Sampled by the rising edge that ends this cycle, with the APB phase above.
        self.trace[self.cycle]["pulses"] = tuple(driven)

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
        VERSION: VERSION_VALUE,
    }
    assert sorted(expected) == sorted(MAPPED)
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
    assert len(unmapped) == 256 - len(MAPPED) == 243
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
    """CMD bits pulse regs_start and regs_abort for exactly one cycle, in the
    cycle after the access phase; START while seq_busy is high is not forwarded and
    sets START_ERR; pstrb without byte 0 pulses nothing."""
    bench = await started_bench(dut, 305)

    async def command(data, strobe=0xF):
        access = await bench.write_timed(CMD, data, strobe)
        window = (access - 2, access + 6)
        return access, bench.pulses_between("start", *window), bench.pulses_between("abort", *window)

    access, starts, aborts = await command(START)
    assert starts == [access + COMMAND_DELAY] and aborts == [], f"START: start pulses {starts}, abort pulses {aborts}"
    access, starts, aborts = await command(ABORT)
    assert starts == [] and aborts == [access + COMMAND_DELAY], f"ABORT: start pulses {starts}, abort pulses {aborts}"
    access, starts, aborts = await command(START | UPDATE | ABORT)
    assert starts == [access + COMMAND_DELAY] and aborts == [access + COMMAND_DELAY], f"all three: {starts}, {aborts}"
    assert bench.trace[access]["pending"] == 0 and bench.trace[access + COMMAND_DELAY]["pending"] == 1, (
        "UPDATE written with START did not raise PENDING in the cycle after the access phase"
    )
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
    assert starts == [] and aborts == [access + COMMAND_DELAY]
    await bench.write(STICKY, START_ERR)
    await bench.check_register(STICKY, 0)
    bench.set_levels(seq_busy=0, seq_phase=PHASE_IDLE, seq_level=0)
    await bench.ticks(3)
    access, starts, aborts = await command(START)
    assert starts == [access + COMMAND_DELAY]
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
    pulse_cycles = [cycle + COMMAND_DELAY for cycle in accesses]
    assert bench.pulses_between("start", first, bench.cycle) == [pulse_cycles[0], pulse_cycles[2]]
    assert bench.pulses_between("abort", first, bench.cycle) == [pulse_cycles[1], pulse_cycles[2]]


@unit_test(max_cycles=10_000)
async def regs_pending_update_and_clear(dut):
    """UPDATE sets PENDING in the cycle after the access phase and
    seq_pending_clr clears it. A clear registered on the same edge as the
    UPDATE's set loses to it, so that no UPDATE is lost; a clear in a cycle
    where PENDING is already visible consumes it."""
    bench = await started_bench(dut, 306)
    access = await bench.write_timed(CMD, UPDATE)
    window = range(access - 2, access + 6)
    observed = [bench.trace[cycle]["pending"] for cycle in window]
    expected = [int(cycle >= access + COMMAND_DELAY) for cycle in window]
    assert observed == expected, (
        f"PENDING in cycles {access - 2} .. {access + 5} around the UPDATE access phase in cycle {access}: "
        f"expected {expected}, got {observed}"
    )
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

    # Clear pulses around an UPDATE, relative to the cycle the specification
    # makes PENDING rise in: a clear sampled on the edge that sets PENDING, or
    # earlier, leaves it set; one sampled while PENDING is visible clears it.
    for delta, survives in ((-2, True), (-1, True), (0, False), (1, False)):
        for already_pending in (False, True):
            if already_pending:
                await bench.write(CMD, UPDATE)
                await bench.ticks(2)
                assert int(dut.regs_pending.value) == 1
            offset = COMMAND_DELAY + delta
            access = await bench.write_timed(CMD, UPDATE, events=[(offset, "seq_pending_clr")])
            # PENDING cycle by cycle: the UPDATE's set lands on the edge before
            # the cycle PENDING rises in, the clear on the edge that ends its
            # pulse, and the set wins a tie.
            expected, value = [], int(already_pending)
            for cycle in range(access - 2, access + 6):
                expected.append(value)
                if cycle == access + COMMAND_DELAY - 1:
                    value = 1
                elif cycle == access + offset:
                    value = 0
            observed = [bench.trace[cycle]["pending"] for cycle in range(access - 2, access + 6)]
            assert observed == expected and expected[-1] == int(survives), (
                f"clear {offset} cycles after the UPDATE access (already pending: {already_pending}): "
                f"PENDING in cycles access-2 .. access+5 expected {expected}, got {observed}"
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


class StickyIrqModel:
    """STICKY, IRQ_EN and irq cycle by cycle, from the bench's stimulus alone
    (specification, section Register map): an event pulse sets its bit on the
    edge that ends the pulse; a write-one-to-clear takes effect on the edge of
    the write's access phase and loses to a set on that edge; IRQ_EN loads on
    the edge of its access phase; irq is high in exactly the cycles in which
    STICKY & IRQ_EN is not zero."""

    def __init__(self, bench):
        self.bench = bench
        self.next_cycle = 1  # cycle 1 follows reset: every register at its reset value
        self.sticky = 0
        self.enable = 0
        self.irq_before = 0
        self.irq_rises = 0
        self.set_clear_ties = 0

    def advance(self):
        """Check irq in every cycle the bench recorded since the last call."""
        trace = self.bench.trace
        while self.next_cycle <= self.bench.cycle:
            cycle = self.next_cycle
            entry = trace[cycle]
            expected = int(self.sticky & self.enable != 0)
            if entry["irq"] != expected:
                recent = range(max(1, cycle - 3), cycle + 1)
                stimulus = [
                    (c, trace[c]["pulses"], hex(trace[c]["addr"]) if trace[c]["access"] and trace[c]["write"] else None)
                    for c in recent
                ]
                raise AssertionError(
                    f"cycle {cycle}: irq {entry['irq']}, expected {expected} from STICKY 0x{self.sticky:02x} "
                    f"and IRQ_EN 0x{self.enable:02x}; (cycle, pulses, write address) before it: {stimulus}"
                )
            self.irq_rises += expected and not self.irq_before
            self.irq_before = expected
            # What the rising edge that ends this cycle does.
            sets = 0
            for name in entry["pulses"]:
                sets |= EVENT_BITS.get(name, 0)
            clears = 0
            if entry["access"] and entry["write"]:
                assert entry["addr"] in (STICKY, IRQ_EN), "only STICKY and IRQ_EN writes are modelled here"
                if entry["strb"] & 1:
                    if entry["addr"] == STICKY:
                        clears = entry["wdata"] & STICKY_BITS
                    else:
                        self.enable = entry["wdata"] & STICKY_BITS
            self.set_clear_ties += bool(sets & clears & self.sticky)
            self.sticky = (self.sticky & ~clears) | sets
            self.next_cycle += 1

    async def settle(self):
        """Let every scheduled pulse play out, then bring the model up to date."""
        while self.bench.schedule:
            await self.bench.tick()
        await self.bench.ticks(2)
        self.advance()


@unit_test(max_cycles=30_000)
async def regs_irq_enable(dut):
    """irq is high in exactly the cycles in which STICKY & IRQ_EN is not zero,
    checked in every cycle against StickyIrqModel while event pulses, clearing
    writes and IRQ_EN writes land on, before and after each other's edges."""
    bench = await started_bench(dut, 308)
    rng = bench.rng
    model = StickyIrqModel(bench)
    names = list(EVENT_BITS)
    for step in range(300):
        action = rng.randrange(4)
        if action == 0:
            # A burst of pulses: several inputs together, on consecutive cycles or apart.
            for _ in range(rng.randint(1, 4)):
                gap = rng.randint(1, 3)
                for name in names:
                    if rng.random() < 0.3:
                        bench.pulse_at(bench.cycle + gap, name)
                await bench.ticks(gap)
        else:
            if action < 3:
                address, data = STICKY, rng.getrandbits(6) if step % 4 else STICKY_BITS
            else:
                address, data = IRQ_EN, rng.getrandbits(32)
            strobe = 0xF if rng.random() < 0.8 else rng.randrange(16)
            # Pulses on the write's own edge, the edges next to it, and further off.
            events = [(rng.randint(-2, 3), rng.choice(names)) for _ in range(rng.randint(0, 3))]
            await bench.write_timed(address, data, strobe, events=events, settle=rng.randint(2, 5))
        model.advance()
        if step % 20 == 19:
            await model.settle()
            await bench.check_register(STICKY, model.sticky)
            await bench.check_register(IRQ_EN, model.enable)
    await model.settle()
    dut._log.info(
        "irq checked in %d cycles: %d rises, %d set/clear ties",
        model.next_cycle - 1,
        model.irq_rises,
        model.set_clear_ties,
    )
    assert model.irq_rises >= 20 and model.set_clear_ties >= 5, (
        f"stimulus too weak: {model.irq_rises} irq rises, {model.set_clear_ties} set/clear ties"
    )

    # Each bit on its own, the cycles spelled out: irq rises in the cycle after
    # the pulse, falls in the cycle after the clearing write's access phase,
    # and follows IRQ_EN in the cycle after its write's access phase.
    await bench.write(STICKY, STICKY_BITS)
    for name, bit in EVENT_BITS.items():
        await bench.write(IRQ_EN, bit)
        pulse_cycle = bench.cycle + 1
        await bench.pulse(name)
        await bench.ticks(2)
        irq = [bench.trace[cycle]["irq"] for cycle in range(pulse_cycle - 1, pulse_cycle + 3)]
        assert irq == [0, 0, 1, 1], f"{name}: irq in the cycle before its pulse, the pulse's cycle and two after: {irq}"
        access = await bench.write_timed(STICKY, bit, settle=3)
        irq = [bench.trace[cycle]["irq"] for cycle in range(access - 1, access + 3)]
        assert irq == [1, 1, 0, 0], f"{name}: irq around the clearing write's access phase: {irq}"
        await bench.write(IRQ_EN, STICKY_BITS & ~bit)
        await bench.pulse(name)
        await bench.ticks(3)
        assert int(dut.irq.value) == 0, f"{name} raised irq with its enable bit clear"
        access = await bench.write_timed(IRQ_EN, bit, settle=3)
        irq = [bench.trace[cycle]["irq"] for cycle in range(access - 1, access + 3)]
        assert irq == [0, 0, 1, 1], f"{name}: irq around the IRQ_EN write that enables it: {irq}"
        await bench.write(STICKY, bit)
        model.advance()
    await model.settle()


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


@unit_test(max_cycles=20_000)
async def regs_version(dut):
    """VERSION reads 0x00000200 (MAJOR 2, MINOR 0) at any parameter set, with
    no error; writes of any data and strobes complete without error and change
    nothing; its value is a constant through counter, sticky, command and
    status activity; the addresses next to it are unmapped."""
    bench = await started_bench(dut, 313)
    rng = bench.rng
    value = await bench.read(VERSION)
    assert value == VERSION_VALUE, f"VERSION reads 0x{value:08x}, expected 0x{VERSION_VALUE:08x} (release 2.0)"
    assert (value >> 8 & 0xFF, value & 0xFF, value >> 16) == (VERSION_MAJOR, VERSION_MINOR, 0)
    for data, strobe in ((0xFFFF_FFFF, 0xF), (0, 0xF), (0x0000_0201, 0b0011), (0xFFFF_FFFF, 0b0001), (0x1234_5678, 0)):
        await bench.write(VERSION, data, strobe)
        await bench.check_register(VERSION, VERSION_VALUE)
    first = bench.cycle
    for _ in range(20):
        names = [name for name in EVENT_BITS if rng.random() < 0.5]
        if names:
            await bench.pulse(*names)
        bench.set_levels(seq_busy=1, seq_phase=rng.choice((PHASE_ROW, PHASE_COL)), seq_level=rng.randint(1, 2))
        await bench.write(CMD, rng.choice((UPDATE, ABORT, START)))
        await bench.write(VERSION, rng.getrandbits(32), rng.randrange(16))
        await bench.check_register(VERSION, VERSION_VALUE)
    bench.set_levels(seq_busy=0, seq_phase=PHASE_IDLE, seq_level=0)
    await bench.write(STICKY, STICKY_BITS)
    await bench.check_register(VERSION, VERSION_VALUE)
    assert bench.pulses_between("start", first, bench.cycle) == [], "START forwarded while seq_busy was high"
    # The word after VERSION and the unaligned addresses inside it are unmapped.
    for address in (VERSION + 1, VERSION + 2, VERSION + 3, VERSION + 4):
        assert await bench.read(address, error=True) == 0
        await bench.write(address, 0xFFFF_FFFF, error=True)
    await bench.check_register(VERSION, VERSION_VALUE)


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
    "regs_version",
]
check_unique_suffixes(CASES)
SOURCES = rtl_sources("arbor_dwt/arbor_dwt_regs.v", "arbor_dwt/chk/arbor_dwt_apb_chk.sv")


@pytest.mark.parametrize("parameters", [DEFAULT_PARAMETERS, VARIANT_PARAMETERS], ids=["default", "variant"])
@pytest.mark.parametrize("testcase", CASES)
def test_regs(testcase, parameters):
    seed = 1 + CASES.index(testcase)
    run_unit_case("regs", "arbor_dwt_regs", SOURCES, parameters, "arbor_dwt.unit.test_regs", testcase, seed)
