"""Unit tests of the register file and descriptor queue arbor_t1enc_regs,
with a cycle-exact APB requester and the bench driving the units' status
and event inputs: reset values, ID, PARAM and VERSION, PSLVERR on every
unmapped and unaligned address with no side effect, read-only registers,
the descriptor checks, the queue (order, head fields, QFULL, a push to a
full queue, the pop counted at the setup edge), STATUS from its inputs,
W1C sticky bits with set winning over clear, irq timing, and the counters.
"""

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from arbor_t1enc.model import t1_model as tm
from common import sim
from arbor_t1enc.tb.apb_regs import (
    ID_VALUE,
    MAPPED_OFFSETS,
    READ_ONLY,
    REG_BLOCK_CNT,
    REG_DESC,
    REG_ERROR_CNT,
    REG_ID,
    REG_IRQ_EN,
    REG_PARAM,
    REG_STATUS,
    REG_STICKY,
    REG_VERSION,
    STICKY_ALL,
    STICKY_BLOCK_DONE,
    STICKY_DESC_ERR,
    STICKY_LONG_ERR,
    STICKY_MARKER_DONE,
    STICKY_QFULL_ERR,
    STICKY_RANGE_ERR,
    STICKY_SHORT_ERR,
    VERSION_VALUE,
    ApbPins,
    decode_status,
    unmapped_offsets,
)
from arbor_t1enc.unit.bench import (
    CLOCK_NS,
    DEFAULT_MAG_W,
    FULL_SWEEP,
    pytest_entry,
    start_clock_and_reset,
    unit_mag_w,
    unit_sources,
    unit_test,
)

IDLE_INPUTS = {
    "apb_psel": 0,
    "apb_penable": 0,
    "apb_pwrite": 0,
    "apb_paddr": 0,
    "apb_pwdata": 0,
    "apb_pstrb": 0,
    "ld_desc_pop": 0,
    "ld_active": 0,
    "ctx_active": 0,
    "ctx_plane": 0,
    "ctx_ptype": 0,
    "out_active": 0,
    "ld_short_err": 0,
    "ld_long_err": 0,
    "ld_range_err": 0,
    "out_block_done": 0,
    "out_marker_done": 0,
}
EVENT_INPUTS = {
    "out_block_done": STICKY_BLOCK_DONE,
    "out_marker_done": STICKY_MARKER_DONE,
    "ld_short_err": STICKY_SHORT_ERR,
    "ld_long_err": STICKY_LONG_ERR,
    "ld_range_err": STICKY_RANGE_ERR,
}
HEAD_OUTPUTS = ("regs_desc_width", "regs_desc_height", "regs_desc_orient", "regs_desc_style", "regs_desc_fmt")


def legal_desc(rng):
    style = rng.randrange(64) & tm.STYLE_BUILT
    return tm.Descriptor(rng.randint(1, 64), rng.randint(1, 64), rng.randrange(4), style, rng.randrange(2))


class RegsBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.log = dut._log
        self.mag_w = unit_mag_w()
        self.rng = random.Random(seed)
        self.apb = ApbPins(dut)
        self.pop_times = set()  # sim times (ns) of the rising edges that sample a pop

    async def start(self):
        await start_clock_and_reset(self.dut, IDLE_INPUTS)
        await RisingEdge(self.dut.clk)

    async def read(self, addr, expect_err=False, what=""):
        access = await self.apb.read(addr)
        assert access.pready == 1, f"{what}: PREADY low at {addr:#04x}"
        assert access.pslverr == int(expect_err), f"{what}: read {addr:#04x} PSLVERR {access.pslverr}, expected {int(expect_err)}"
        return access.rdata

    async def write(self, addr, value, strb=0xF, expect_err=False, what=""):
        access = await self.apb.write(addr, value, strb)
        assert access.pready == 1, f"{what}: PREADY low at {addr:#04x}"
        assert access.pslverr == int(expect_err), (
            f"{what}: write {addr:#04x} <- {value:#010x} strb {strb:#x}: PSLVERR {access.pslverr}, expected {int(expect_err)}"
        )
        return access

    async def status(self):
        return decode_status(await self.read(REG_STATUS))

    async def pulse(self, name, value=1):
        """Drive an input for one cycle, from just after the current rising edge."""
        getattr(self.dut, name).value = value
        await self.apb.edge()
        getattr(self.dut, name).value = 0

    async def pop(self):
        self.pop_times.add(get_sim_time("ns") + CLOCK_NS)
        await self.pulse("ld_desc_pop")

    def head(self):
        dut = self.dut
        return tm.Descriptor(
            int(dut.regs_desc_width.value),
            int(dut.regs_desc_height.value),
            int(dut.regs_desc_orient.value),
            int(dut.regs_desc_style.value),
            int(dut.regs_desc_fmt.value),
        )

    async def drain(self):
        """Pop until the queue is empty; the popped heads in order."""
        heads = []
        for _ in range(8):
            await FallingEdge(self.dut.clk)
            if not int(self.dut.regs_desc_valid.value):
                await RisingEdge(self.dut.clk)
                return heads
            heads.append(self.head())
            await RisingEdge(self.dut.clk)
            await self.pop()
        raise AssertionError("queue never empty after 8 pops")

    async def check_sticky(self, expected, what):
        value = await self.read(REG_STICKY, what=what)
        assert value == expected, f"{what}: STICKY {value:#04x}, expected {expected:#04x}"


# ---------------------------------------------------------------------------
# Testcases
# ---------------------------------------------------------------------------


@unit_test(max_cycles=20_000)
async def regs_reset_values(dut):
    """Every register after reset; ID, PARAM of the build, VERSION 1.0; no irq, no descriptor."""
    bench = RegsBench(dut)
    await bench.start()
    assert int(dut.irq.value) == 0 and int(dut.regs_desc_valid.value) == 0
    want = {
        REG_ID: ID_VALUE,
        REG_PARAM: tm.param_word(bench.mag_w),
        REG_VERSION: VERSION_VALUE,
        REG_DESC: 0,
        REG_STATUS: 0,
        REG_STICKY: 0,
        REG_IRQ_EN: 0,
        REG_BLOCK_CNT: 0,
        REG_ERROR_CNT: 0,
    }
    for addr, value in want.items():
        got = await bench.read(addr, what="reset value")
        assert got == value, f"register {addr:#04x}: {got:#010x} after reset, expected {value:#010x}"


@unit_test(max_cycles=40_000)
async def regs_unmapped(dut):
    """Every unlisted or unaligned byte address: PSLVERR, read data zero, and a
    write of ones changes nothing (queue, STICKY, IRQ_EN, counters)."""
    bench = RegsBench(dut)
    await bench.start()
    for addr in unmapped_offsets():
        rdata = await bench.read(addr, expect_err=True, what="unmapped read")
        assert rdata == 0, f"unmapped read {addr:#04x}: data {rdata:#010x}"
        await bench.write(addr, 0xFFFFFFFF, expect_err=True, what="unmapped write")
        await bench.write(addr, 0x00000101, expect_err=True, what="unmapped write")
    assert int(dut.regs_desc_valid.value) == 0, "an unmapped write pushed a descriptor"
    for addr in (REG_STATUS, REG_STICKY, REG_IRQ_EN, REG_BLOCK_CNT, REG_ERROR_CNT):
        value = await bench.read(addr, what="after unmapped writes")
        assert value == 0, f"register {addr:#04x} is {value:#010x} after unmapped writes"
    for addr in MAPPED_OFFSETS:
        await bench.read(addr, what="mapped read")


@unit_test(max_cycles=20_000)
async def regs_read_only(dut):
    """Writes to read-only registers: no error, no change; DESC reads 0."""
    bench = RegsBench(dut)
    await bench.start()
    before = {addr: await bench.read(addr) for addr in READ_ONLY}
    for addr in READ_ONLY:
        await bench.write(addr, 0xFFFFFFFF, what="read-only write")
        await bench.write(addr, 0x5A5A5A5A, what="read-only write")
    for addr in READ_ONLY:
        got = await bench.read(addr)
        assert got == before[addr], f"read-only {addr:#04x} changed: {before[addr]:#010x} -> {got:#010x}"
    await bench.write(REG_DESC, tm.Descriptor(3, 4).word(), what="push")
    assert await bench.read(REG_DESC) == 0, "DESC reads 0"


@unit_test(max_cycles=60_000)
async def regs_desc_checks(dut):
    """Illegal descriptors (WIDTH or HEIGHT 0 or above 64, PTERM, each reserved
    bit, any strobe bit 0): PSLVERR, DESC_ERR, nothing pushed; legal extremes push."""
    bench = RegsBench(dut, 2)
    await bench.start()
    good = tm.Descriptor(64, 64, 3, tm.STYLE_BUILT, 1).word()
    illegal = []
    for width in (0, 65, 100, 127):
        illegal.append((tm.Descriptor(width, 5).word(), 0xF))
    for height in (0, 65, 127):
        illegal.append((tm.Descriptor(5, height).word(), 0xF))
    illegal.append((tm.Descriptor(5, 5, 0, tm.STYLE_PTERM).word(), 0xF))
    illegal.append((tm.Descriptor(5, 5, 0, tm.STYLE_PTERM | tm.STYLE_BYPASS).word(), 0xF))
    for bit in range(32):
        if (1 << bit) & tm.DESC_RESERVED_MASK:
            illegal.append((good | 1 << bit, 0xF))
    for strb in range(15):
        illegal.append((good, strb))
    for word, strb in illegal:
        assert tm.descriptor_error(word, strb) is not None, f"bench: {word:#x} strb {strb:#x} is legal"
        await bench.write(REG_DESC, word, strb, expect_err=True, what=f"illegal descriptor ({tm.descriptor_error(word, strb)})")
        assert int(dut.regs_desc_valid.value) == 0, f"illegal descriptor {word:#010x} strb {strb:#x} was pushed"
        await bench.check_sticky(STICKY_DESC_ERR, "after an illegal descriptor")
        await bench.write(REG_STICKY, STICKY_DESC_ERR)
        await bench.check_sticky(0, "DESC_ERR cleared")
    # Legal extremes.
    extremes = [tm.Descriptor(1, 1), tm.Descriptor(64, 64, 3, tm.STYLE_BUILT, 1), tm.Descriptor(64, 1, 1), tm.Descriptor(1, 64, 2, tm.STYLE_SEGMARK)]
    for desc in extremes:
        await bench.write(REG_DESC, desc.word(), what=f"legal {desc}")
    heads = await bench.drain()
    assert heads == extremes, f"queue gave {heads}, pushed {extremes}"
    await bench.check_sticky(0, "after legal pushes")
    # Illegal at a full queue is DESC_ERR only.
    for desc in extremes:
        await bench.write(REG_DESC, desc.word())
    await bench.write(REG_DESC, tm.Descriptor(0, 1).word(), expect_err=True, what="illegal at full")
    await bench.check_sticky(STICKY_DESC_ERR, "illegal descriptor at a full queue")
    await bench.drain()


@unit_test(max_cycles=60_000)
async def regs_queue(dut):
    """Order, head fields, QCOUNT and QFULL; a push to a full queue answered
    with PSLVERR, dropped, QFULL_ERR; the head stable between pops."""
    bench = RegsBench(dut, 3)
    await bench.start()
    rng = bench.rng
    head_changes = []

    async def watch_head():
        previous = None
        while True:
            await FallingEdge(dut.clk)
            valid = int(dut.regs_desc_valid.value)
            current = bench.head() if valid else None
            if previous is not None and current is not None and current != previous:
                edge = get_sim_time("ns") - CLOCK_NS / 2
                if edge not in bench.pop_times:
                    head_changes.append((edge, previous, current))
            previous = current

    watcher = cocotb.start_soon(watch_head())
    model = []
    pops = 0
    for step in range(300):
        action = rng.random()
        if action < 0.55:
            desc = legal_desc(rng)
            full = len(model) == tm.QUEUE_DEPTH
            await bench.write(REG_DESC, desc.word(), expect_err=full, what=f"push {step} (queue {len(model)})")
            if full:
                await bench.check_sticky(STICKY_QFULL_ERR, "push to a full queue")
                await bench.write(REG_STICKY, STICKY_ALL)
            else:
                model.append(desc)
        elif model:
            await FallingEdge(dut.clk)
            assert int(dut.regs_desc_valid.value) == 1
            assert bench.head() == model[0], f"head {bench.head()}, expected {model[0]}"
            await RisingEdge(dut.clk)
            await bench.pop()
            model.pop(0)
            pops += 1
        status = await bench.status()
        assert status.qcount == len(model), f"QCOUNT {status.qcount}, {len(model)} queued"
        assert status.qfull == int(len(model) == tm.QUEUE_DEPTH), f"QFULL {status.qfull} at {len(model)}"
        assert status.busy == int(bool(model)), f"BUSY {status.busy} with {len(model)} queued and no unit active"
        assert int(dut.regs_desc_valid.value) == int(bool(model))
    watcher.cancel()
    # A head may change only at a pop edge or on the push into an empty queue.
    assert pops > 50, "bench: too few pops"
    assert not head_changes, f"head changed with no pop: {head_changes[:3]}"


@unit_test(max_cycles=20_000)
async def regs_full_with_pop(dut):
    """Full is judged at the edge that ends the setup phase, counting a pop at
    that edge: a push whose setup ends with a pop is taken; one edge earlier
    it is refused."""
    bench = RegsBench(dut, 4)
    await bench.start()
    descs = [tm.Descriptor(i + 1, i + 2) for i in range(tm.QUEUE_DEPTH)]
    for desc in descs:
        await bench.write(REG_DESC, desc.word())
    extra = tm.Descriptor(9, 9, 1)
    # Pop in the access phase (the edge after the setup edge): refused.
    async def pop_after(edges):
        for _ in range(edges):
            await RisingEdge(dut.clk)
        dut.ld_desc_pop.value = 1
        await RisingEdge(dut.clk)
        dut.ld_desc_pop.value = 0

    # The setup phase starts now and ends at the next edge; a pop driven now is at that edge.
    dut.ld_desc_pop.value = 1
    task = cocotb.start_soon(_release_after_one_edge(dut))
    access = await bench.apb.write(REG_DESC, extra.word())
    await task
    assert access.pslverr == 0, "a push whose setup edge carries a pop was refused"
    status = await bench.status()
    assert status.qcount == tm.QUEUE_DEPTH, f"QCOUNT {status.qcount} after a pop and a push at a full queue"
    # Now full again: a pop at the access edge (one after setup) does not make room.
    task = cocotb.start_soon(pop_after(1))
    access = await bench.apb.write(REG_DESC, tm.Descriptor(7, 7).word())
    await task
    assert access.pslverr == 1, "a push whose setup edge found the queue full was accepted"
    await bench.check_sticky(STICKY_QFULL_ERR, "refused push")
    heads = await bench.drain()
    assert heads == descs[2:] + [extra], f"queue {heads}"


async def _release_after_one_edge(dut):
    await RisingEdge(dut.clk)
    dut.ld_desc_pop.value = 0


@unit_test(max_cycles=40_000)
async def regs_status(dut):
    """STATUS from the units: BUSY, LOAD, CODE, QFULL, QCOUNT, PLANE, PASS."""
    bench = RegsBench(dut, 5)
    await bench.start()
    rng = bench.rng
    queued = 0
    for _ in range(200):
        ld, ctx, out = rng.randrange(2), rng.randrange(2), rng.randrange(2)
        plane, ptype = (rng.randrange(32), rng.randrange(3)) if ctx else (0, 0)
        dut.ld_active.value = ld
        dut.ctx_active.value = ctx
        dut.out_active.value = out
        dut.ctx_plane.value = plane
        dut.ctx_ptype.value = ptype
        if rng.random() < 0.3 and queued < tm.QUEUE_DEPTH:
            await bench.write(REG_DESC, legal_desc(rng).word())
            queued += 1
        elif rng.random() < 0.3 and queued:
            await bench.pop()
            queued -= 1
        for _ in range(2):
            await bench.apb.edge()
        status = await bench.status()
        want = (int(bool(queued or ld or ctx or out)), ld, ctx, int(queued == tm.QUEUE_DEPTH), queued, plane, ptype)
        got = (status.busy, status.load, status.code, status.qfull, status.qcount, status.plane, status.ptype)
        assert got == want, f"STATUS (busy load code qfull qcount plane pass) {got}, expected {want} ({status.raw:#010x})"
        assert status.raw & ~0x31F7F == 0, f"STATUS reserved bits set: {status.raw:#010x}"


@unit_test(max_cycles=40_000)
async def regs_sticky_irq(dut):
    """Each event sets its bit at the edge that ends its pulse, with irq at the
    same edge when enabled; W1C clears only the bits written; a set in the
    cycle of a clear wins; IRQ_EN holds seven bits."""
    bench = RegsBench(dut, 6)
    await bench.start()
    await bench.write(REG_IRQ_EN, 0xFFFFFFFF)
    assert await bench.read(REG_IRQ_EN) == STICKY_ALL, "IRQ_EN reserved bits read as zero"
    await bench.write(REG_IRQ_EN, 0)
    for name, bit in EVENT_INPUTS.items():
        for enabled in (0, 1):
            await bench.write(REG_IRQ_EN, bit if enabled else STICKY_ALL & ~bit)
            await bench.pulse(name)
            await FallingEdge(dut.clk)
            irq = int(dut.irq.value)
            assert irq == enabled, f"{name}: irq {irq} one cycle after the pulse with IRQ_EN {'set' if enabled else 'clear'}"
            await RisingEdge(dut.clk)
            await bench.check_sticky(bit, f"{name}")
            await bench.write(REG_STICKY, STICKY_ALL & ~bit)
            await bench.check_sticky(bit, f"{name}: W1C of the other bits")
            await bench.write(REG_STICKY, bit)
            await bench.check_sticky(0, f"{name}: W1C")
            await FallingEdge(dut.clk)
            assert int(dut.irq.value) == 0, f"{name}: irq still high after the clear"
            await RisingEdge(dut.clk)
    # Set and clear in the same cycle: the pulse during the access phase of the W1C.
    await bench.write(REG_IRQ_EN, STICKY_ALL)
    for name, bit in EVENT_INPUTS.items():
        await bench.pulse(name)
        await bench.apb.edge()

        async def pulse_in_access():
            await RisingEdge(dut.clk)
            getattr(dut, name).value = 1
            await RisingEdge(dut.clk)
            getattr(dut, name).value = 0

        task = cocotb.start_soon(pulse_in_access())
        await bench.write(REG_STICKY, bit)
        await task
        await bench.check_sticky(bit, f"{name}: set in the cycle of its clear")
        await FallingEdge(dut.clk)
        assert int(dut.irq.value) == 1, f"{name}: irq low with the bit set"
        await RisingEdge(dut.clk)
        await bench.write(REG_STICKY, bit)
        await bench.check_sticky(0, f"{name}: cleared")
    # irq follows IRQ_EN too: enabling a set bit raises it, disabling drops it.
    await bench.pulse("ld_range_err")
    await bench.write(REG_IRQ_EN, 0)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 0, "irq high with IRQ_EN clear"
    await RisingEdge(dut.clk)
    await bench.write(REG_IRQ_EN, STICKY_RANGE_ERR)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 1, "irq low after enabling a set bit"
    await RisingEdge(dut.clk)
    # DESC_ERR and QFULL_ERR raise irq as the others do.
    await bench.write(REG_STICKY, STICKY_ALL)
    await bench.write(REG_IRQ_EN, STICKY_DESC_ERR | STICKY_QFULL_ERR)
    await bench.write(REG_DESC, 0, expect_err=True)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 1, "irq low after DESC_ERR"
    await RisingEdge(dut.clk)
    await bench.check_sticky(STICKY_DESC_ERR, "DESC_ERR")


@unit_test(max_cycles=40_000)
async def regs_counters(dut):
    """BLOCK_CNT and ERROR_CNT count their done pulses, back to back and apart."""
    bench = RegsBench(dut, 7)
    await bench.start()
    rng = bench.rng
    blocks = errors = 0
    for _ in range(60):
        run = rng.randint(1, 20)
        both = rng.random() < 0.3
        kind = rng.choice(["out_block_done", "out_marker_done"])
        if both:
            dut.out_block_done.value = 1
            dut.out_marker_done.value = 1
        else:
            getattr(dut, kind).value = 1
        for _ in range(run):
            await bench.apb.edge()
        dut.out_block_done.value = 0
        dut.out_marker_done.value = 0
        if both:
            blocks += run
            errors += run
        elif kind == "out_block_done":
            blocks += run
        else:
            errors += run
        got = (await bench.read(REG_BLOCK_CNT), await bench.read(REG_ERROR_CNT))
        assert got == (blocks, errors), f"counters {got}, expected {(blocks, errors)}"
    sticky = await bench.read(REG_STICKY)
    assert sticky == STICKY_BLOCK_DONE | STICKY_MARKER_DONE, f"STICKY {sticky:#x}"


CASES = [
    "regs_reset_values",
    "regs_unmapped",
    "regs_read_only",
    "regs_desc_checks",
    "regs_queue",
    "regs_full_with_pop",
    "regs_status",
    "regs_sticky_irq",
    "regs_counters",
]
SOURCES = unit_sources("regs", extra=[sim.RTL / "arbor_t1enc" / "chk" / "arbor_t1enc_apb_chk.sv"])
test_regs = pytest_entry("regs", "arbor_t1enc_regs", SOURCES, CASES, mag_ws=(DEFAULT_MAG_W,))
if FULL_SWEEP:
    test_regs_widths = pytest_entry("regs", "arbor_t1enc_regs", SOURCES, CASES, mag_ws=(8, 18), only=("regs_reset_values",))
    test_regs_widths.__name__ = "test_regs_widths"
