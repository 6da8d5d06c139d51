"""Unit tests of the context modeller arbor_t1enc_ctx, with its memories in a
bench wrapper (arbor_t1enc_ctx_tb.v) and the bench playing the load (block
tokens, code-block writes in write slots) and the MQ coder (mq_ctx_ready).

Every block's item stream is compared item by item with the model's: blocks
of every size, orientation, sample kind and style set, discarded and
all-zero tokens, items taken with random backpressure, samples outside the
block filled with garbage, and reset in the middle of a block. The bench
also checks the memory slots, the buffer release, STATUS's plane and pass,
and prints each block's cycles beside the modeller's share of the bound.
"""

import random
from collections import deque
from dataclasses import dataclass, field

import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from arbor_t1enc.model import t1_decode as td
from arbor_t1enc.model import t1_model as tm
from arbor_t1enc.tb import codes
from common import sim
from arbor_t1enc.unit.bench import (
    DEFAULT_MAG_W,
    FULL_SWEEP,
    UNIT_DIR,
    HoldCheck,
    pytest_entry,
    reset_in_test,
    start_clock_and_reset,
    unit_mag_w,
    unit_sources,
    unit_test,
)
from cases import t1enc_cases as cases

CBM_ADDR_W = 11
TOKEN_INPUTS = (
    "ld_blk_buf",
    "ld_blk_width",
    "ld_blk_height",
    "ld_blk_orient",
    "ld_blk_style",
    "ld_blk_fmt",
    "ld_blk_seq",
    "ld_blk_planes",
    "ld_blk_discard",
    "ld_blk_cause",
)
IDLE_INPUTS = {"ld_blk_valid": 0, "mq_ctx_ready": 0, "tb_cbm_ce": 0, "tb_cbm_addr": 0, "tb_cbm_wdata": 0}
IDLE_INPUTS.update({name: 0 for name in TOKEN_INPUTS})
# A zero-plane block's buffer is released when the token is taken: allow the
# release pulse this many cycles after the take.
ZERO_RELEASE_CYCLES = 4


def always(_rng):
    return 1


def random_ready(probability):
    return lambda rng: int(rng.random() < probability)


@dataclass
class CtxBlock:
    label: str
    desc: tm.Descriptor
    seq: int
    cause: int
    values: object
    result: tm.BlockResult
    keys: list
    buf: int = None
    words: dict = field(default_factory=dict)
    taken: int = None
    ended: int = None
    released: int = None
    first_key: int = 0

    @property
    def planes(self):
        return self.result.planes

    @property
    def discard(self):
        return self.cause != 0


def ctx_bound(block):
    """The modeller's share of the cycle model, D + E + PASS_OVH P + BLOCK_OVH,
    plus the specification's allowance for an odd width (up to ceil(H/4)
    cycles per pass), and the plain bound without it."""
    cyc = block.result.cycles
    plain = cyc.decisions + cyc.empty + tm.PASS_OVH * cyc.passes + tm.BLOCK_OVH
    odd = ((block.desc.height + 3) // 4) * cyc.passes if block.desc.width % 2 else 0
    return plain, plain + odd


class CtxBench:
    def __init__(self, dut, seed=1, ready=always, garbage=False):
        self.dut = dut
        self.log = dut._log
        self.mag_w = unit_mag_w()
        self.rng = random.Random(seed)
        self.ready = ready
        self.garbage = garbage
        self.blocks = []
        self.errors = []
        self.cycle = 0
        self.keys = []  # expected item keys of every block, in token order
        self.got = 0
        self.hold = HoldCheck("ctx_mq", self.errors)
        self.reset_epoch = 0

    async def start(self):
        await start_clock_and_reset(self.dut, IDLE_INPUTS)

    # Blocks --------------------------------------------------------------------
    def add(self, label, values, orient=tm.ORIENT_LL, style=0, fmt=tm.FMT_SIGN_MAG, cause=0, size=None):
        seq = len(self.blocks) & 0xFF
        if cause:
            width, height = size
            desc = tm.Descriptor(width, height, orient, style, fmt)
            result = tm.code_token(tm.BlockToken(seq, desc, None, None, cause))
        else:
            values = np.asarray(values, dtype=np.int64)
            result = tm.code_block(values, orient, style, fmt, seq, self.mag_w)
            td.check_result(result, values)
            desc = result.desc
        keys = [codes.model_item_key(item) for item in result.items]
        block = CtxBlock(label, desc, seq, cause, values, result, keys)
        self.blocks.append(block)
        return block

    def add_case(self, case):
        return self.add(case.name, cases.make_values(case, self.mag_w), case.orient, case.style, case.fmt)

    def block_words(self, block):
        """The words the load would write (garbage beside the block when asked)."""
        rng = self.rng
        smp_mask = (1 << (self.mag_w + 1)) - 1
        if block.discard:
            # A discarded block's samples up to its end: some rows of noise.
            width, height = block.desc.width, block.desc.height
            mags = [[rng.randrange(1 << self.mag_w) for _ in range(width)] for _ in range(height)]
            signs = [[rng.randrange(2) for _ in range(width)] for _ in range(height)]
            words = codes.cbm_words((mags, signs), block.buf, self.mag_w)
            return dict(list(words.items())[: rng.randrange(len(words) + 1)])
        mags, signs = tm.split_signed(block.values)
        odd_half = (lambda _row: rng.randrange(1, smp_mask + 1)) if self.garbage else None
        words = codes.cbm_words((mags, signs), block.buf, self.mag_w, odd_half)
        if self.garbage:
            # Every other word of the buffer: rows below H and pairs right of W.
            for bank in range(4):
                for stripe in range(16):
                    for pair in range(32):
                        addr = block.buf << 9 | stripe << 5 | pair
                        words.setdefault((bank, addr), rng.randrange(1 << (2 * (self.mag_w + 1))))
        return words

    # The cycle loop -------------------------------------------------------------
    async def run(self, max_cycles=2_000_000, stop=None):
        """Load, offer and code every added block; stop(bench) may end the run early."""
        dut = self.dut
        rng = self.rng
        pending = deque(block for block in self.blocks if block.taken is None and block.buf is None)
        for block in pending:
            block.first_key = len(self.keys)
            self.keys += block.keys
        owner = {0: None, 1: None}  # block holding each buffer (loading, waiting or coding)
        loading = None
        bank_queues = [deque() for _ in range(4)]
        ready_tokens = deque()
        presenting = None
        expect_release = {}  # buffer -> block whose release is due
        status_runs = {}
        coding = None  # block whose token the modeller took last
        key_block = {}
        for block in self.blocks:
            for index in range(block.first_key, block.first_key + len(block.keys)):
                key_block[index] = block
        start = self.cycle
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            if cycle - start > max_cycles:
                raise AssertionError(f"bench: {max_cycles} cycles without finishing ({self.got} of {len(self.keys)} items)")
            slot = int(dut.ctx_slot.value)

            # Memory slot rules.
            if int(dut.ctx_cbm_ce.value):
                if slot != codes.SLOT_READ:
                    self.errors.append(f"cycle {cycle}: code-block read in a write slot")
                addr = int(dut.ctx_cbm_addr.value)
                buf = addr >> 9 & 1
                holder = owner[buf]
                if addr >> 10 or holder is None or holder.taken is None or holder.released is not None:
                    self.errors.append(f"cycle {cycle}: code-block read at {addr:#05x}, a buffer the modeller does not hold")
                elif (addr >> 5 & 0xF) >= (holder.desc.height + 3) // 4 or (addr & 0x1F) >= (holder.desc.width + 1) // 2:
                    self.errors.append(f"cycle {cycle}: code-block read at {addr:#05x} outside {holder.label}")
            stm_ce = int(dut.ctx_stm_ce.value)
            stm_we = int(dut.ctx_stm_we.value)
            for bank in range(2):
                if stm_ce >> bank & 1:
                    write = stm_we >> bank & 1
                    if write and slot != codes.SLOT_WRITE:
                        self.errors.append(f"cycle {cycle}: state write in a read slot (bank {bank})")
                    if not write and slot != codes.SLOT_READ:
                        self.errors.append(f"cycle {cycle}: state read in a write slot (bank {bank})")

            # Buffer release.
            if int(dut.ctx_buf_release.value):
                buf = int(dut.ctx_buf_release_id.value)
                block = expect_release.pop(buf, None)
                if block is None:
                    self.errors.append(f"cycle {cycle}: release of buffer {buf}, which holds no block due for release")
                else:
                    block.released = cycle
                    if block.planes == 0 and cycle - block.taken > ZERO_RELEASE_CYCLES:
                        self.errors.append(
                            f"{block.label}: zero-plane buffer released {cycle - block.taken} cycles after the take"
                        )
                    owner[buf] = None

            # STATUS fields.
            active = int(dut.ctx_active.value)
            plane = int(dut.ctx_plane.value)
            ptype = int(dut.ctx_ptype.value)
            if not active and (plane or ptype):
                self.errors.append(f"cycle {cycle}: ctx_plane {plane}, ctx_ptype {ptype} while not active")
            if active and coding is not None:
                runs = status_runs.setdefault(coding.label, [])
                if not runs or runs[-1] != (plane, ptype):
                    runs.append((plane, ptype))

            # Items.
            mq_ready = int(dut.mq_ctx_ready.value)
            valid = int(dut.ctx_mq_valid.value)
            payload = None
            if valid:
                payload = (int(dut.ctx_mq_op.value), int(dut.ctx_mq_cx.value), int(dut.ctx_mq_bit.value), int(dut.ctx_mq_info.value))
            self.hold.sample(cycle, valid, mq_ready, payload)
            if valid and mq_ready:
                key = codes.item_key(*payload)
                index = self.got
                self.got += 1
                if index >= len(self.keys):
                    self.errors.append(f"cycle {cycle}: extra item {codes.describe_key(key)}")
                else:
                    block = key_block[index]
                    if key != self.keys[index]:
                        offset = index - block.first_key
                        self.errors.append(
                            f"{block.label}: item {offset}: {codes.describe_key(key)}, expected "
                            f"{codes.describe_key(self.keys[index])} ({describe_position(block, offset)})"
                        )
                    if key[0] == "BLOCK_END":
                        block.ended = cycle
            if len(self.errors) > 6:
                break

            # Token transfer.
            if presenting is not None and int(dut.ctx_blk_ready.value):
                block = presenting
                block.taken = cycle
                coding = block
                presenting = None
                if block.discard:
                    owner[block.buf] = None  # the load frees a discarded block's buffer itself
                else:
                    expect_release[block.buf] = block

            # Code-block writes in write slots, driven now for the coming edge.
            if slot == codes.SLOT_WRITE and loading is not None:
                ce = 0
                addr_bus = 0
                data_bus = 0
                data_w = 2 * (self.mag_w + 1)
                for bank in range(4):
                    if bank_queues[bank]:
                        addr, data = bank_queues[bank].popleft()
                        ce |= 1 << bank
                        addr_bus |= addr << (bank * CBM_ADDR_W)
                        data_bus |= data << (bank * data_w)
                dut.tb_cbm_ce.value = ce
                dut.tb_cbm_addr.value = addr_bus
                dut.tb_cbm_wdata.value = data_bus
            else:
                dut.tb_cbm_ce.value = 0
            if loading is not None and not any(bank_queues):
                ready_tokens.append((loading, cycle + 1))
                loading = None
            if loading is None and pending:
                free = [buf for buf in (0, 1) if owner[buf] is None]
                if free:
                    block = pending.popleft()
                    block.buf = free[0]
                    owner[block.buf] = block
                    words = self.block_words(block)
                    for (bank, addr), data in sorted(words.items()):
                        bank_queues[bank].append((addr, data))
                    loading = block

            if stop is not None and stop(self):
                break
            if self.got >= len(self.keys) and not pending and loading is None and not ready_tokens and presenting is None:
                if not expect_release and all(block.ended is not None for block in self.blocks):
                    break

            await RisingEdge(dut.clk)
            if presenting is None and ready_tokens and ready_tokens[0][1] <= self.cycle:
                presenting, _ = ready_tokens.popleft()
                self.drive_token(presenting)
            elif presenting is None:
                dut.ld_blk_valid.value = 0
            dut.mq_ctx_ready.value = self.ready(rng)
        self.status_runs = status_runs

    def drive_token(self, block):
        dut = self.dut
        desc = block.desc
        dut.ld_blk_buf.value = block.buf
        dut.ld_blk_width.value = desc.width
        dut.ld_blk_height.value = desc.height
        dut.ld_blk_orient.value = desc.orient
        dut.ld_blk_style.value = desc.style
        dut.ld_blk_fmt.value = desc.fmt
        dut.ld_blk_seq.value = block.seq
        dut.ld_blk_planes.value = block.planes
        dut.ld_blk_discard.value = int(block.discard)
        dut.ld_blk_cause.value = block.cause
        dut.ld_blk_valid.value = 1

    # Checks ---------------------------------------------------------------------
    def check(self, cycles=True):
        assert not self.errors, "; ".join(self.errors[:6])
        assert self.got == len(self.keys), f"{self.got} items, expected {len(self.keys)}"
        failures = []
        for block in self.blocks:
            if block.discard:
                assert block.released is None, f"{block.label}: the modeller released a discarded block's buffer"
            else:
                assert block.released is not None, f"{block.label}: buffer {block.buf} never released"
                if block.planes:
                    assert block.released >= block.taken, f"{block.label}: released before the take"
                    schedule = [(p["plane"], p["ptype"]) for p in block.result.passes if (p["plane"], p["ptype"]) != (0, 0)]
                    seen = [run for run in self.status_runs.get(block.label, []) if run != (0, 0)]
                    assert seen == schedule, f"{block.label}: ctx_plane/ctx_ptype runs {seen}, pass schedule {schedule}"
            plain, allowed = ctx_bound(block)
            used = block.ended - block.taken
            cyc = block.result.cycles
            self.log.info(
                f"cycles {block.label} ({block.desc.width}x{block.desc.height}): {used} from token to BLOCK_END; "
                f"D {cyc.decisions} + E {cyc.empty} = {cyc.decisions + cyc.empty}, P {cyc.passes}; "
                f"modeller bound {plain}" + (f" (+ odd-width allowance: {allowed})" if allowed != plain else "")
            )
            if cycles and used > allowed:
                failures.append(f"{block.label}: {used} cycles > {allowed}")
        assert not failures, "cycle bound missed: " + "; ".join(failures)


def describe_position(block, offset):
    """Which pass an item offset of a block's stream falls in."""
    count = 1
    for p in block.result.passes:
        span = len(p["symbols"]) + (1 if p["terminated"] else 0) + 1
        if offset < count + span:
            return f"pass {p['k']} {tm.PASS_NAMES[p['ptype']]} plane {p['plane']}, item {offset - count} of the pass"
        count += span
    return "block start or end"


# ---------------------------------------------------------------------------
# Testcases
# ---------------------------------------------------------------------------


async def code_cases(dut, case_list, seed, ready=always, garbage=False, cycles=None):
    bench = CtxBench(dut, seed, ready, garbage)
    await bench.start()
    for case in case_list:
        bench.add_case(case)
    await bench.run()
    bench.check(cycles=ready is always if cycles is None else cycles)
    return bench


@unit_test(max_cycles=300_000)
async def ctx_sizes(dut):
    """Every size of the case list (64x64 .. 1x1, 37x5), random 9-bit samples, each orientation."""
    await code_cases(dut, cases.size_cases(), 1)


@unit_test(max_cycles=300_000)
async def ctx_orients(dut):
    """Every orientation on a random 32x32 block and a sparse 16x12 block (run-length columns)."""
    await code_cases(dut, cases.orient_cases(), 2)


@unit_test(max_cycles=300_000)
async def ctx_styles(dut):
    """Every style set on blocks of 12 planes (raw passes from pass 10 under BYPASS)."""
    await code_cases(dut, cases.style_cases(), 3)


@unit_test(max_cycles=400_000)
async def ctx_kinds(dut):
    """All-zero, one non-zero sample, random at 1..16 bits, the bit patterns of 8 planes, full scale."""
    # The 64 x 64 full-scale and single-sample blocks run at the top level.
    kinds = [case for case in cases.kind_cases() if case.name not in ("full_scale_64x64", "single_64x64")]
    await code_cases(dut, kinds, 4)


@unit_test(max_cycles=300_000)
async def ctx_truncation_blocks(dut):
    """The truncation cases (12x9, every style set) and the 2x2 and 1x4 worked examples."""
    bench = CtxBench(dut, 5)
    await bench.start()
    for case in cases.truncation_cases():
        bench.add_case(case)
    bench.add("example_2x2_ll", [[5, -3], [0, 1]], tm.ORIENT_LL)
    bench.add("example_2x2_hh", [[5, -3], [0, 1]], tm.ORIENT_HH)
    for style in (0, tm.STYLE_SEGMARK, tm.STYLE_TERMALL):
        bench.add(f"example_1x4_{cases.style_name(style)}", [[0], [0], [-2], [0]], tm.ORIENT_LL, style)
    await bench.run()
    bench.check()


@unit_test(max_cycles=600_000)
async def ctx_backpressure(dut):
    """Items taken with mq_ctx_ready random (50 %, then 15 %): the stream unchanged."""
    bench = CtxBench(dut, 6, random_ready(0.5))
    await bench.start()
    for index, style in enumerate(cases.STYLE_SETS):
        case = cases.BlockCase(f"bp_{cases.style_name(style)}", 13, 11, cases.ORIENTS[index % 4], style, "random", 12, 0xB9 + index)
        bench.add_case(case)
    await bench.run()
    bench.check(cycles=False)
    slow = CtxBench(dut, 7, random_ready(0.15))
    slow.cycle = bench.cycle
    slow.add_case(cases.BlockCase("bp_slow_21x5", 21, 5, tm.ORIENT_HH, tm.STYLE_BUILT, "random", 10, 0xB0))
    await slow.run()
    slow.check(cycles=False)


@unit_test(max_cycles=300_000)
async def ctx_tokens(dut):
    """Discarded and all-zero tokens between coded blocks, back to back: the
    marker items, no release of a discarded block's buffer, a zero-plane
    block's buffer released at the take."""
    bench = CtxBench(dut, 8)
    await bench.start()
    rng = np.random.default_rng(0x70C)
    bench.add("coded_a", rng.integers(-300, 301, size=(9, 14)), tm.ORIENT_LH, tm.STYLE_SEGMARK)
    bench.add("short", None, tm.ORIENT_HL, tm.STYLE_RESET, tm.FMT_TWOS, cause=tm.CAUSE_SHORT, size=(8, 8))
    bench.add("zero_a", np.zeros((16, 16), dtype=np.int64), tm.ORIENT_HH)
    bench.add("long_range", None, tm.ORIENT_LL, 0, tm.FMT_TWOS, cause=tm.CAUSE_LONG | tm.CAUSE_RANGE, size=(64, 64))
    bench.add("zero_b", np.zeros((1, 1), dtype=np.int64))
    bench.add("coded_b", rng.integers(-5000, 5001, size=(20, 3)), tm.ORIENT_HL, tm.STYLE_BYPASS | tm.STYLE_TERMALL)
    bench.add("range", None, tm.ORIENT_HH, tm.STYLE_BUILT, tm.FMT_TWOS, cause=tm.CAUSE_RANGE, size=(3, 3))
    bench.add("short_range", None, tm.ORIENT_LH, 0, 0, cause=tm.CAUSE_SHORT | tm.CAUSE_RANGE, size=(1, 5))
    bench.add("coded_c", rng.integers(-1, 2, size=(4, 4)), tm.ORIENT_LL)
    await bench.run()
    bench.check()


@unit_test(max_cycles=400_000)
async def ctx_masking(dut):
    """Garbage in every memory word outside the block, and in the odd half of
    an odd width's last pair: the modeller reads only the block's samples."""
    bench = CtxBench(dut, 9, garbage=True)
    await bench.start()
    rng = np.random.default_rng(0x3A5C)
    for width, height in ((37, 5), (1, 1), (3, 7), (63, 6), (5, 64), (2, 3), (64, 2)):
        bench.add(f"masked_{width}x{height}", rng.integers(-200, 201, size=(height, width)), int(rng.integers(0, 4)))
    await bench.run()
    bench.check()


@unit_test(max_cycles=400_000)
async def ctx_reset(dut):
    """rst_n while a block codes (state memory left holding that block's
    state), then new blocks: the first pass reads every state as zero."""
    rng = np.random.default_rng(0x2E5E7)
    bench = CtxBench(dut, 10)
    await bench.start()
    for stop_items in (40, 2000, 9000):
        bench = CtxBench(dut, 10 + stop_items)
        bench.cycle = 0
        bench.add("before_reset", rng.integers(-2000, 2001, size=(32, 32)), tm.ORIENT_HL, tm.STYLE_SEGMARK)
        await bench.run(stop=lambda b, n=stop_items: b.got >= n)
        assert not bench.errors, "; ".join(bench.errors[:6])
        await reset_in_test(dut, IDLE_INPUTS, ("ctx_mq_valid", "ctx_active", "ctx_buf_release"))
        after = CtxBench(dut, 20 + stop_items)
        after.add("after_reset_a", rng.integers(-90, 91, size=(32, 32)), tm.ORIENT_HL, tm.STYLE_VCAUSAL)
        after.add("after_reset_b", rng.integers(-9, 10, size=(7, 33)), tm.ORIENT_LL)
        await after.run()
        after.check()


@unit_test(max_cycles=300_000)
async def ctx_full_scale(dut):
    """Full-scale samples of the build's MAG_W (every plane coded, PASS_MAX passes)."""
    bench = CtxBench(dut, 11)
    await bench.start()
    mag_w = bench.mag_w
    for index, (width, height) in enumerate(((16, 16), (37, 5), (1, 64), (4, 4))):
        case = cases.BlockCase(f"full_{width}x{height}", width, height, cases.ORIENTS[index], cases.STYLE_SETS[index * 2], "full_scale", mag_w, 0xF5 + index)
        bench.add_case(case)
    await bench.run()
    bench.check()
    assert all(block.planes == mag_w for block in bench.blocks), "a full-scale block without MAG_W planes"


CASES = [
    "ctx_sizes",
    "ctx_orients",
    "ctx_styles",
    "ctx_kinds",
    "ctx_truncation_blocks",
    "ctx_backpressure",
    "ctx_tokens",
    "ctx_masking",
    "ctx_reset",
    "ctx_full_scale",
]
SOURCES = unit_sources("ctx", extra=[sim.RTL / "common" / "arbor_sram_sp.v", UNIT_DIR / "arbor_t1enc_ctx_tb.v"])
test_ctx = pytest_entry("ctx", "arbor_t1enc_ctx_tb", SOURCES, CASES, mag_ws=(DEFAULT_MAG_W,))
test_ctx_widths = pytest_entry(
    "ctx", "arbor_t1enc_ctx_tb", SOURCES, CASES, mag_ws=(8, 18) if FULL_SWEEP else (18,), only=None if FULL_SWEEP else ("ctx_full_scale",)
)
test_ctx_widths.__name__ = "test_ctx_widths"
