"""Unit tests of the register unit arbor_idwt_regs through an APB master:
reset values, read/write with byte strobes, read-only and unmapped
accesses (PSLVERR), the command pulses, START while busy, PENDING, STICKY
with write-one-to-clear and its event sources, the interrupt cycle by
cycle, the counters, and the read-only views of status and the active set.
"""

import logging
import random

from cocotb.triggers import FallingEdge
from cocotbext.apb import ApbBus, ApbMaster

from arbor_dwt.unit import test_regs as dwt_regs
from arbor_idwt.unit.bench import (
    DEFAULT_PARAMETERS,
    pytest_entry,
    rtl_sources,
    start_clock_and_reset,
    unit_params,
    unit_test,
)

# Register map typed from the specification's table (byte offsets).
ID, PARAM, CFG, SIZE, CMD, STATUS = 0x00, 0x04, 0x08, 0x0C, 0x10, 0x14
ACT_CFG, ACT_SIZE, STICKY, IRQ_EN, TILE_CNT, ABORT_CNT, VERSION = 0x18, 0x1C, 0x20, 0x24, 0x28, 0x2C, 0x30
MAPPED = [ID, PARAM, CFG, SIZE, CMD, STATUS, ACT_CFG, ACT_SIZE, STICKY, IRQ_EN, TILE_CNT, ABORT_CNT, VERSION]
ID_VALUE = 0x41494457  # "AIDW"
VERSION_VALUE = 0x100  # major 1, minor 0
CFG_BITS = 0x0000_0F0F  # [0] ENABLE [1] SIGNED [2] RCT [3] GRAY [11:8] LEVELS
SIZE_BITS = 0xFFFF_FFFF
STICKY_BITS = 0x7FF
START, UPDATE, ABORT = 1, 2, 4
TILE_DONE, ABORT_DONE, CFG_ERR, START_ERR = 1 << 0, 1 << 1, 1 << 2, 1 << 3
DUP_ERR, TAG_ERR, LANE_ERR, SHORT_ERR, LONG_ERR, MARK_ERR, CLIP = (1 << bit for bit in range(4, 11))
# STICKY bit of each event input (ilift_sat is three bits, one per engine).
EVENT_BITS = {
    "iout_tile_done": TILE_DONE,
    "iout_abort_done": ABORT_DONE,
    "cfg_reject": CFG_ERR,
    "ild_dup_err": DUP_ERR,
    "ild_tag_err": TAG_ERR,
    "ild_lane_err": LANE_ERR,
    "ild_short_err": SHORT_ERR,
    "ild_long_err": LONG_ERR,
    "ild_mark_err": MARK_ERR,
    "iout_clip": CLIP,
}
SAT_INPUT = "ilift_sat"
PULSE_INPUTS = ["iseq_pending_clr", SAT_INPUT] + list(EVENT_BITS)
PHASE_IDLE, PHASE_BOUND, PHASE_LOAD, PHASE_ROW, PHASE_COL = 0, 1, 2, 4, 5
# A CMD write pulses its commands in the cycle after the access phase.
COMMAND_DELAY = 1
VARIANT_PARAMETERS = {"PIX_W": 12, "MAX_TILE": 128, "LEVELS_MAX": 4}


cfg_value = dwt_regs.cfg_value
merge_bytes = dwt_regs.merge_bytes


def byte_mask(strobe):
    return sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)


class RegsBench(dwt_regs.RegsBench):
    """arbor-dwt's register bench (APB master, cycle trace, scheduled pulses,
    reads and writes, snapshots) on this unit's ports. Each cycle ends at a
    falling edge, where the bench records the APB phase and the unit's
    outputs, then drives the pulse inputs scheduled for that cycle (sampled
    by the edge that ends it, together with the APB phase recorded); a
    scheduled pulse carries a value (ilift_sat is three bits)."""

    def __init__(self, dut, rng):
        super().__init__(dut, rng)
        self.params = unit_params()

    def reset_levels(self):
        params = self.params
        return {
            "iseq_busy": 0,
            "iseq_phase": PHASE_IDLE,
            "iseq_level": 0,
            "cfg_act_enable": 0,
            "cfg_act_signed": 0,
            "cfg_act_rct": 1,
            "cfg_act_gray": 0,
            "cfg_act_levels": params.levels_max,
            "cfg_act_log2w": params.log2_tile,
            "cfg_act_log2h": params.log2_tile,
        }

    async def start(self):
        idle = {name: 0 for name in PULSE_INPUTS} | self.reset_levels()
        idle |= {"apb_psel": 0, "apb_penable": 0, "apb_pwrite": 0, "apb_paddr": 0, "apb_pwdata": 0, "apb_pstrb": 0}
        await start_clock_and_reset(self.dut, idle)
        self.master = ApbMaster(ApbBus.from_prefix(self.dut, "apb"), self.dut.clk)
        self.master.log.setLevel(logging.WARNING)
        self.master.return_int = True
        assert len(self.dut.iseq_level) == self.params.level_w
        assert len(self.dut.cfg_act_log2w) == self.params.log2w_w
        assert len(self.dut.ilift_sat) == 3
        await self.ticks(2)

    async def tick(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        psel = int(dut.apb_psel.value)
        penable = int(dut.apb_penable.value)
        entry = {
            "setup": bool(psel and not penable),
            "access": bool(psel and penable),
            "write": int(dut.apb_pwrite.value),
            "addr": int(dut.apb_paddr.value),
            "wdata": int(dut.apb_pwdata.value),
            "strb": int(dut.apb_pstrb.value),
            "pslverr": int(dut.apb_pslverr.value),
            "pready": int(dut.apb_pready.value),
            "start": int(dut.ireg_start.value),
            "abort": int(dut.ireg_abort.value),
            "pending": int(dut.ireg_pending.value),
            "irq": int(dut.irq.value),
        }
        pulses = {}
        for name in PULSE_INPUTS:
            value = self.schedule.pop((self.cycle, name), 0)
            getattr(dut, name).value = value
            if value:
                pulses[name] = value
        entry["pulses"] = pulses
        self.trace[self.cycle] = entry

    def pulse_at(self, cycle, name, value=1):
        assert cycle > self.cycle, "a pulse can only be scheduled for a later cycle"
        self.schedule[(cycle, name)] = value

    async def pulse(self, name, value=1):
        self.pulse_at(self.cycle + 1, name, value)
        await self.tick()

    async def write_timed(self, address, data, strobe=0xF, events=(), settle=6):
        """A write with pulses placed relative to its access phase: events are
        (offset, input name[, value]) with offset >= -1. Returns the access
        phase cycle."""
        await self.tick()
        self.master.write_nowait(address, data, strb=strobe)
        # The master drives the setup phase from the next falling edge on.
        access = None
        planned = list(events)
        while access is None or self.cycle < access + settle:
            await self.tick()
            entry = self.trace[self.cycle]
            if access is None and entry["setup"] and entry["addr"] == address:
                access = self.cycle + 1
                for event in planned:
                    offset, name = event[0], event[1]
                    value = event[2] if len(event) > 2 else 1
                    assert offset >= -1
                    if offset == -1:
                        # The setup cycle, already under way: drive it now
                        # (the next tick drives it low again).
                        getattr(self.dut, name).value = value
                        entry["pulses"][name] = value
                    else:
                        self.pulse_at(access + offset, name, value)
        entry = self.trace[access]
        assert entry["access"] and entry["write"] and entry["addr"] == address, "the bench lost the APB alignment"
        return access

    def param_value(self):
        params = self.params
        return params.pix_w | params.coef_w << 8 | params.levels_max << 16 | params.log2_tile << 24

    def reset_cfg(self):
        return cfg_value(0, 0, 1, 0, self.params.levels_max)

    def reset_size(self):
        return self.params.max_tile | self.params.max_tile << 16

    def check_shadow_outputs(self, cfg, size):
        """The ireg_shd_* outputs against CFG and SIZE: (field, register value,
        shift, mask) per output."""
        fields = (
            ("enable", cfg, 0, 1),
            ("signed", cfg, 1, 1),
            ("rct", cfg, 2, 1),
            ("gray", cfg, 3, 1),
            ("levels", cfg, 8, 0xF),
            ("width", size, 0, 0xFFFF),
            ("height", size, 16, 0xFFFF),
        )
        got = {name: int(getattr(self.dut, f"ireg_shd_{name}").value) for name, *_ in fields}
        expected = {name: value >> shift & mask for name, value, shift, mask in fields}
        assert got == expected, f"shadow outputs: expected {expected}, got {got}"


async def started_bench(dut, seed):
    bench = RegsBench(dut, random.Random(seed))
    await bench.start()
    return bench


@unit_test(max_cycles=5_000)
async def regs_reset_values(dut):
    """Every register and output after reset, ID, PARAM and VERSION."""
    bench = await started_bench(dut, 401)
    bench.check_shadow_outputs(bench.reset_cfg(), bench.reset_size())
    for name in ("ireg_start", "ireg_abort", "ireg_pending", "irq", "apb_pslverr"):
        assert int(getattr(dut, name).value) == 0, f"{name} high after reset"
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
    for address in MAPPED + list(reversed(MAPPED)):
        await bench.check_register(address, expected[address])
    assert all(entry["pready"] for entry in bench.trace.values()), "apb_pready must always be 1"
    assert not any(entry["pslverr"] for entry in bench.trace.values()), "PSLVERR on a mapped address"


@unit_test(max_cycles=40_000)
async def regs_random_accesses(dut):
    """Random reads and writes, under random byte strobes, of every mapped
    register against a model of the map: CFG, SIZE and IRQ_EN keep their
    implemented bits under pstrb (reserved bits zero, any value readable,
    illegal sets included), the read-only registers and CMD ignore writes
    without error (CMD reads zero, and only bits of byte 0 outside [2:0]
    are written), no command, PENDING or sticky bit moves; the shadow
    outputs follow CFG and SIZE."""
    bench = await started_bench(dut, 402)
    rng = bench.rng
    bench.set_levels(iseq_busy=1, iseq_phase=PHASE_COL, iseq_level=2, cfg_act_enable=1, cfg_act_gray=1, cfg_act_rct=0)
    for name in ("iout_tile_done", "iout_abort_done", "iout_tile_done"):
        await bench.pulse(name)
    await bench.ticks(2)
    model = await bench.snapshot()
    assert model[TILE_CNT] == 2 and model[ABORT_CNT] == 1 and model[STATUS] == 1 | PHASE_COL << 4 | 2 << 8
    writable = {CFG: CFG_BITS, SIZE: SIZE_BITS, IRQ_EN: STICKY_BITS}
    first = bench.cycle
    for step in range(400):
        address = rng.choice([address for address in MAPPED if address not in (STICKY,)])
        if rng.random() < 0.55:
            data = rng.getrandbits(32) if step % 7 else rng.choice((0, 0xFFFF_FFFF))
            if address == CMD:
                data &= ~(START | UPDATE | ABORT)
            strobe = rng.randrange(16) if step % 5 else 0xF
            await bench.write(address, data, strobe)
            if address in writable:
                model[address] = merge_bytes(model[address], data, strobe) & writable[address]
            bench.check_shadow_outputs(model[CFG], model[SIZE])
        else:
            await bench.check_register(address, model[address])
    last = bench.cycle
    for address, value in model.items():
        await bench.check_register(address, value)
    assert not any(bench.trace[c]["pslverr"] for c in range(first, last + 1)), "PSLVERR on a mapped address"
    for name in ("start", "abort", "pending"):
        assert bench.pulses_between(name, first, last) == [], f"{name} moved without a command"


@unit_test(max_cycles=30_000)
async def regs_unmapped_addresses(dut):
    """Every unlisted or unaligned address: PSLVERR, read data zero, no side
    effect on any register, output, command or sticky bit."""
    bench = await started_bench(dut, 404)
    await bench.write(IRQ_EN, 0x0000_0415)
    await bench.write(CFG, 0x0000_010B)
    await bench.write(SIZE, 0x1234_5678)
    for name in ("iout_tile_done", "ild_tag_err", "cfg_reject", "iout_clip"):
        await bench.pulse(name)
    bench.set_levels(iseq_phase=PHASE_ROW, iseq_busy=1, iseq_level=2)
    await bench.ticks(3)
    before = await bench.snapshot()
    irq_before = int(dut.irq.value)
    assert before[STICKY] == TILE_DONE | TAG_ERR | CFG_ERR | CLIP and irq_before == 1
    first = bench.cycle
    unmapped = [address for address in range(256) if address not in MAPPED]
    assert len(unmapped) == 243
    for address in unmapped:
        value = await bench.read(address, error=True)
        assert value == 0, f"read of unmapped address 0x{address:02x} returned 0x{value:08x}"
        await bench.write(address, 0xFFFF_FFFF, 0xF, error=True)
    last = bench.cycle
    accesses = [c for c in range(first, last + 1) if bench.trace[c]["access"]]
    assert len(accesses) == 2 * len(unmapped)
    assert all(bench.trace[c]["pslverr"] for c in accesses), "an unmapped access without PSLVERR"
    after = await bench.snapshot()
    assert after == before, f"an unmapped access changed state: {before} -> {after}"
    bench.check_shadow_outputs(0x0000_010B, 0x1234_5678)
    for name in ("start", "abort", "pending"):
        assert bench.pulses_between(name, first, last) == [], f"{name} from an unmapped access"
    assert int(dut.irq.value) == irq_before


# (busy, CMD data, strobe, START forwarded, ABORT forwarded, START_ERR set)
COMMAND_CASES = [
    (0, START, 0xF, 1, 0, 0),
    (0, ABORT, 0xF, 0, 1, 0),
    (0, START | UPDATE | ABORT, 0xF, 1, 1, 0),
    (0, START | UPDATE | ABORT, 0b1110, 0, 0, 0),  # byte 0 not written
    (0, 0x0707_0700, 0xF, 0, 0, 0),  # bits outside CMD[2:0]
    (0, 0, 0xF, 0, 0, 0),
    (1, START, 0xF, 0, 0, 1),
    (1, START | ABORT, 0xF, 0, 1, 1),
    (1, ABORT | UPDATE, 0x1, 0, 1, 0),
    (0, START, 0x1, 1, 0, 0),
]


@unit_test(max_cycles=10_000)
async def regs_commands(dut):
    """START and ABORT pulse for one cycle, the cycle after the access phase,
    only from bits [2:0] of a write of byte 0; START while busy is not
    forwarded and sets START_ERR (ABORT still is); back-to-back CMD writes
    give one pulse each."""
    bench = await started_bench(dut, 405)
    for busy, data, strobe, start, abort, start_err in COMMAND_CASES:
        bench.set_levels(iseq_busy=busy, iseq_phase=PHASE_LOAD if busy else PHASE_IDLE)
        await bench.ticks(3)
        access = await bench.write_timed(CMD, data, strobe)
        window = (access - 2, access + 6)
        case = f"CMD 0x{data:08x} strobe {strobe:04b} busy {busy}"
        assert bench.pulses_between("start", *window) == [access + COMMAND_DELAY] * start, f"{case}: start pulses"
        assert bench.pulses_between("abort", *window) == [access + COMMAND_DELAY] * abort, f"{case}: abort pulses"
        await bench.check_register(STICKY, START_ERR * start_err)
        await bench.write(STICKY, STICKY_BITS)
        await bench.pulse("iseq_pending_clr")
        await bench.ticks(2)
    bench.set_levels(iseq_busy=0, iseq_phase=PHASE_IDLE)
    first = bench.cycle
    for data in (START, ABORT, START | ABORT):
        bench.master.write_nowait(CMD, data)
    await bench.ticks(16)
    accesses = [c for c in range(first, bench.cycle + 1) if bench.trace[c]["access"]]
    assert len(accesses) == 3
    pulses = [c + COMMAND_DELAY for c in accesses]
    assert bench.pulses_between("start", first, bench.cycle) == [pulses[0], pulses[2]]
    assert bench.pulses_between("abort", first, bench.cycle) == [pulses[1], pulses[2]]


@unit_test(max_cycles=10_000)
async def regs_pending(dut):
    """UPDATE raises PENDING in the cycle after the access phase; the
    boundary's iseq_pending_clr clears it, except on the edge that sets it
    (an UPDATE then stays pending); a forwarded START clears it and an
    UPDATE in the same write sets it again; STATUS.PENDING follows."""
    bench = await started_bench(dut, 406)
    access = await bench.write_timed(CMD, UPDATE)
    observed = [bench.trace[c]["pending"] for c in range(access - 2, access + 6)]
    expected = [int(c >= access + COMMAND_DELAY) for c in range(access - 2, access + 6)]
    assert observed == expected, f"PENDING around the UPDATE access {access}: expected {expected}, got {observed}"
    await bench.check_register(STATUS, 1 << 1)
    await bench.pulse("iseq_pending_clr")
    await bench.ticks(2)
    assert int(dut.ireg_pending.value) == 0, "iseq_pending_clr did not clear PENDING"
    await bench.check_register(STATUS, 0)
    # A clear sampled on the edge that sets PENDING (the access phase's)
    # loses; one a cycle later, with PENDING visible, consumes it.
    for offset, survives in ((0, True), (1, False)):
        access = await bench.write_timed(CMD, UPDATE, events=[(offset, "iseq_pending_clr")])
        assert bench.trace[access + 4]["pending"] == int(survives), f"clear at access + {offset}"
        await bench.pulse("iseq_pending_clr")
        await bench.ticks(2)

    async def pending_after(data):
        access = await bench.write_timed(CMD, data)
        return bench.trace[access + 4]["pending"]

    assert await pending_after(UPDATE) == 1
    assert await pending_after(START) == 0, "a forwarded START did not clear PENDING"
    assert await pending_after(START | UPDATE) == 1, "UPDATE with START did not leave PENDING set"
    assert await pending_after(START | ABORT) == 0
    assert await pending_after(UPDATE | ABORT) == 1
    bench.set_levels(iseq_busy=1, iseq_phase=PHASE_ROW, iseq_level=1)
    await bench.ticks(3)
    assert await pending_after(START) == 1, "a START refused while busy cleared PENDING"


def sticky_model(trace, first, last, sticky=0, irq_en=0):
    """STICKY and IRQ_EN cycle by cycle from the trace (events set at the
    edge ending their pulse, a W1C write clears at the edge of its access
    phase, a set wins a tie, IRQ_EN written at its access edge): returns
    {cycle: (sticky, irq_en)} with the values during each cycle."""
    values = {}
    for cycle in range(first, last + 1):
        values[cycle] = (sticky, irq_en)
        entry = trace[cycle]
        sets = 0
        for name, value in entry["pulses"].items():
            if name == SAT_INPUT:
                sets |= CLIP if value else 0
            elif name in EVENT_BITS:
                sets |= EVENT_BITS[name]
        clears = 0
        if entry["access"] and entry["write"]:
            if entry["addr"] == STICKY:
                clears = entry["wdata"] & byte_mask(entry["strb"]) & STICKY_BITS
            elif entry["addr"] == IRQ_EN:
                irq_en = merge_bytes(irq_en, entry["wdata"], entry["strb"]) & STICKY_BITS
        sticky = (sticky & ~clears) | sets
    return values


@unit_test(max_cycles=40_000)
async def regs_sticky_and_irq(dut):
    """Random event pulses of every source (the three engines' ilift_sat
    bits and iout_clip into CLIP) against random W1C writes, strobes and
    IRQ_EN writes, with events in the cycles around the clearing access:
    STICKY read back and irq compared cycle by cycle with the model."""
    bench = await started_bench(dut, 407)
    rng = bench.rng
    first = bench.cycle + 1
    sources = list(EVENT_BITS) + [SAT_INPUT]
    for round_number in range(120):
        action = rng.random()
        if action < 0.4:
            name = rng.choice(sources)
            value = rng.choice((1, 2, 4, 3, 7)) if name == SAT_INPUT else 1
            await bench.pulse(name, value)
        elif action < 0.75:
            events = []
            for offset in (0, 1, 2):
                if rng.random() < 0.4:
                    name = rng.choice(sources)
                    events.append((offset, name, rng.choice((1, 2, 4)) if name == SAT_INPUT else 1))
            await bench.write_timed(STICKY, rng.getrandbits(11) | (rng.getrandbits(21) << 11), rng.randrange(16), events=events, settle=3)
        elif action < 0.9:
            await bench.write(IRQ_EN, rng.getrandbits(32), rng.choice((0xF, 0x1, 0x2, 0x3)))
        else:
            await bench.ticks(rng.randrange(1, 4))
        if round_number % 10 == 9:
            # Nothing in flight during the read: STICKY holds the model's value.
            await bench.ticks(2)
            sticky, _ = sticky_model(bench.trace, first, bench.cycle)[bench.cycle]
            await bench.check_register(STICKY, sticky)
    await bench.ticks(3)
    last = bench.cycle
    model = sticky_model(bench.trace, first, last)
    wrong = [(c, bench.trace[c]["irq"], model[c]) for c in range(first, last + 1) if bench.trace[c]["irq"] != int(bool(model[c][0] & model[c][1]))]
    assert not wrong, f"irq differs from STICKY & IRQ_EN in cycles (cycle, irq, (sticky, irq_en)): {wrong[:5]}"
    sticky, irq_en = model[last]
    await bench.check_register(STICKY, sticky)
    await bench.check_register(IRQ_EN, irq_en)
    assert any(entry["irq"] for entry in bench.trace.values()) and not all(entry["irq"] for entry in bench.trace.values())


@unit_test(max_cycles=10_000)
async def regs_sticky_tie(dut):
    """An event in the cycle of the clearing write's access phase wins; one
    a cycle earlier is cleared; one a cycle later sets the bit again."""
    bench = await started_bench(dut, 408)
    for name, bit in list(EVENT_BITS.items()) + [(SAT_INPUT, CLIP)]:
        for offset, survives in ((-1, False), (0, True), (1, True)):
            await bench.pulse(name, 1)
            await bench.ticks(2)
            await bench.check_register(STICKY, bit)
            await bench.write_timed(STICKY, bit, events=[(offset, name)])
            await bench.check_register(STICKY, bit if survives else 0)
            await bench.write(STICKY, STICKY_BITS)
            await bench.check_register(STICKY, 0)


@unit_test(max_cycles=20_000)
async def regs_counters(dut):
    """TILE_CNT counts iout_tile_done pulses and ABORT_CNT iout_abort_done
    pulses, back to back and together."""
    bench = await started_bench(dut, 409)
    rng = bench.rng
    tiles = aborts = 0
    for _ in range(300):
        choice = rng.randrange(4)
        if choice == 0:
            await bench.pulse("iout_tile_done")
            tiles += 1
        elif choice == 1:
            await bench.pulse("iout_abort_done")
            aborts += 1
        elif choice == 2:
            bench.pulse_at(bench.cycle + 1, "iout_tile_done")
            await bench.pulse("iout_abort_done")
            tiles += 1
            aborts += 1
        else:
            await bench.ticks(1)
    await bench.ticks(2)
    await bench.check_register(TILE_CNT, tiles)
    await bench.check_register(ABORT_CNT, aborts)
    await bench.check_register(STICKY, TILE_DONE | ABORT_DONE)


@unit_test(max_cycles=10_000)
async def regs_status_and_active_views(dut):
    """STATUS shows BUSY, PENDING, PHASE and LEVEL from the sequencer;
    ACT_CFG and ACT_SIZE show the active set (sides 1 << log2)."""
    bench = await started_bench(dut, 410)
    rng = bench.rng
    params = bench.params
    for _ in range(40):
        phase = rng.randrange(8)
        level = rng.randrange(params.levels_max + 1) if phase in (PHASE_ROW, PHASE_COL, 6) else 0
        bench.set_levels(iseq_busy=int(phase != PHASE_IDLE), iseq_phase=phase, iseq_level=level)
        log2w = rng.randrange(3, params.log2_tile + 1)
        log2h = rng.randrange(3, params.log2_tile + 1)
        active = dict(
            cfg_act_enable=rng.randrange(2),
            cfg_act_signed=rng.randrange(2),
            cfg_act_rct=rng.randrange(2),
            cfg_act_gray=rng.randrange(2),
            cfg_act_levels=rng.randrange(1, params.levels_max + 1),
            cfg_act_log2w=log2w,
            cfg_act_log2h=log2h,
        )
        bench.set_levels(**active)
        await bench.ticks(2)
        await bench.check_register(STATUS, int(phase != PHASE_IDLE) | phase << 4 | level << 8)
        expected_cfg = cfg_value(active["cfg_act_enable"], active["cfg_act_signed"], active["cfg_act_rct"], active["cfg_act_gray"], active["cfg_act_levels"])
        await bench.check_register(ACT_CFG, expected_cfg)
        await bench.check_register(ACT_SIZE, (1 << log2w) | (1 << log2h) << 16)
    bench.set_levels(iseq_busy=0, iseq_phase=PHASE_IDLE, iseq_level=0)
    await bench.write(CMD, UPDATE)
    await bench.check_register(STATUS, 1 << 1)


CASES = [
    "regs_reset_values",
    "regs_random_accesses",
    "regs_unmapped_addresses",
    "regs_commands",
    "regs_pending",
    "regs_sticky_and_irq",
    "regs_sticky_tie",
    "regs_counters",
    "regs_status_and_active_views",
]
SOURCES = rtl_sources("arbor_idwt/arbor_idwt_regs.v", "arbor_idwt/chk/arbor_idwt_regs_chk.sv")
test_regs = pytest_entry("regs", SOURCES, CASES, [DEFAULT_PARAMETERS, VARIANT_PARAMETERS], ["default", "variant"])
