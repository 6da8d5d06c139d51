"""Unit tests of the packer and output unit arbor_t1enc_out against the
model's output unit: the MQ coder's items of real blocks (every style set,
markers, all-zero blocks) and of random pass tables (byte counts and EXTRA
values that exercise the truncation-length rule), packed into codeword
words and records word for word; the done pulses, out_active, the hold
rule, one record word per clock with no bubble after a stall, the input
stall per record, and reset while a record is going out.
"""

import random

from cocotb.triggers import FallingEdge, RisingEdge

from arbor_t1enc.model import t1_decode as td
from arbor_t1enc.model import t1_model as tm
from arbor_t1enc.tb import codes
from arbor_t1enc.unit.bench import (
    DEFAULT_MAG_W,
    HoldCheck,
    ItemSource,
    pytest_entry,
    reset_in_test,
    start_clock_and_reset,
    unit_mag_w,
    unit_sources,
    unit_test,
)
from cases import t1enc_cases as cases

IDLE_INPUTS = {"mq_out_valid": 0, "mq_out_kind": 0, "mq_out_byte": 0, "mq_out_info": 0, "cw_ready": 0}
# A done pulse follows its final word's transfer within this many cycles.
DONE_LATENCY = 2


def always(_rng):
    return 1


def random_ready(probability):
    return lambda rng: int(rng.random() < probability)


class OutBench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.log = dut._log
        self.mag_w = unit_mag_w()
        self.rng = random.Random(seed)
        self.errors = []
        self.cycle = 0
        self.hold = HoldCheck("cw", self.errors)

    async def start(self):
        await start_clock_and_reset(self.dut, IDLE_INPUTS)

    async def run(self, out_items, in_gap=0.0, ready=always, label="", stop=None, settle=32):
        """Drive the items, take the words; returns the words with their cycles and the figures."""
        dut = self.dut
        rng = self.rng
        signals = [codes.out_item_signals(item) for item in out_items]
        source = ItemSource(dut, "mq_out_valid", ("mq_out_kind", "mq_out_byte", "mq_out_info"), signals, in_gap, rng)
        want, _ = tm.out_unit(out_items)
        got = []
        ready_now = 0
        ready_log = []
        stalls = []  # input stall cycles per block
        stall = 0
        done_pulses = {"out_block_done": [], "out_marker_done": []}
        active_log = []
        idle = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            item = source.sample(int(dut.out_mq_ready.value))
            if item is not None and item[0] == codes.KIND_BLOCK_END:
                stalls.append(stall)
                stall = 0
            elif source.stalled:
                stall += 1
            valid = int(dut.cw_valid.value)
            payload = None
            if valid:
                payload = (int(dut.cw_data.value), int(dut.cw_rec.value), int(dut.cw_bytes.value), int(dut.cw_last.value))
            self.hold.sample(cycle, valid, ready_now, payload)
            ready_log.append(ready_now)
            if valid and ready_now:
                word = codes.word_of(*payload)
                position = len(got)
                got.append((cycle, word))
                if position >= len(want):
                    self.errors.append(f"{label}: extra word {codes.describe_word(word)}")
                elif word != want[position]:
                    self.errors.append(
                        f"{label}: word {position} {codes.describe_word(word)}, expected {codes.describe_word(want[position])}"
                    )
            for name in done_pulses:
                if int(getattr(dut, name).value):
                    done_pulses[name].append(cycle)
            active_log.append(int(dut.out_active.value))
            if len(self.errors) > 5:
                break
            if stop is not None and stop(len(got)):
                break
            if source.done and len(got) >= len(want):
                idle += 1
                if idle >= settle:
                    break
            await RisingEdge(dut.clk)
            source.drive()
            ready_now = ready(rng)
            dut.cw_ready.value = ready_now
        return dict(want=want, got=got, stalls=stalls, done=done_pulses, ready_log=ready_log, active=active_log, start=self.cycle - len(ready_log))

    def check(self, figures, label, rate=False):
        assert not self.errors, f"{label}: " + "; ".join(self.errors[:6])
        want, got = figures["want"], figures["got"]
        assert len(got) == len(want), f"{label}: {len(got)} words, expected {len(want)}"
        # Done pulses: one per record, just after its final word.
        finals = [(cycle, word) for cycle, word in got if word.last]
        blocks, markers = [], []
        parsed = [td.parse_block_words(words) for words in td.split_records([w for _, w in got])]
        for (cycle, _), block in zip(finals, parsed):
            (markers if block.rtype == tm.REC_MARKER else blocks).append(cycle)
        for name, cycles in (("out_block_done", blocks), ("out_marker_done", markers)):
            pulses = figures["done"][name]
            assert len(pulses) == len(cycles), f"{label}: {len(pulses)} {name} pulses for {len(cycles)} records"
            for pulse, final in zip(pulses, cycles):
                assert 0 < pulse - final <= DONE_LATENCY, f"{label}: {name} in cycle {pulse}, final word in cycle {final}"
        # Record words: one per clock whenever cw_ready stayed high.
        start = figures["start"]
        ready_log = figures["ready_log"]
        for (c1, w1), (c2, w2) in zip(got, got[1:]):
            if w1.rec and w2.rec and not w1.last and c2 - c1 > 1:
                if all(ready_log[c - start - 1] for c in range(c1 + 1, c2 + 1)):
                    raise AssertionError(f"{label}: bubble between record words in cycles {c1} and {c2} with cw_ready high")
        if rate:
            limit = 2 + tm.pass_max(self.mag_w)
            worst = max(figures["stalls"]) if figures["stalls"] else 0
            self.log.info(f"{label}: input stalls per block {figures['stalls']} (limit 2 + PASS_MAX = {limit})")
            assert worst <= limit, f"{label}: the input stalled {worst} cycles in a block, above 2 + PASS_MAX = {limit}"


def block_out_items(case, mag_w):
    values = cases.make_values(case, mag_w)
    result = tm.code_block(values, case.orient, case.style, case.fmt, 0, mag_w)
    td.check_result(result, values)
    return result.mq_out


def marker_items(seq, cause):
    return tm.code_token(tm.BlockToken(seq, tm.Descriptor(5, 7, 2, tm.STYLE_RESET, 1), None, None, cause)).mq_out


def random_table_items(rng, blocks):
    """Blocks of random bytes between pass items with random EXTRA (0 on the last
    pass, which is terminated): the running-minimum rule and every byte count."""
    items = []
    for seq in range(blocks):
        planes = rng.randint(1, 17)
        passes = 3 * planes - 2
        items.append(tm.OutItem(tm.KIND_BLOCK_START, None, tm.StartInfo(rng.randrange(4), rng.randrange(64) & tm.STYLE_BUILT, rng.randrange(2)), None))
        for k in range(passes):
            for _ in range(rng.choice([0, 0, 1, 2, 3, 5, 17, 60])):
                items.append(tm.OutItem(tm.KIND_BYTE, rng.randrange(256), None, None))
            last = k == passes - 1
            extra = 0 if last else rng.choice([0, 1, 2, 5])
            ptype = (tm.PASS_SPP, tm.PASS_MRP, tm.PASS_CUP)[(k - 1) % 3] if k else tm.PASS_CUP
            info = tm.PassInfo(k, ptype, 0, rng.random() < 0.3, last or rng.random() < 0.4, rng.random() < 0.5)
            items.append(tm.OutItem(tm.KIND_PASS, None, info, extra))
        items.append(tm.OutItem(tm.KIND_BLOCK_END, None, tm.EndInfo(seq, planes, passes, 0, 0), None))
    return items


# ---------------------------------------------------------------------------
# Testcases
# ---------------------------------------------------------------------------


@unit_test(max_cycles=200_000)
async def out_blocks(dut):
    """The MQ coder's items of blocks in every style set, markers and an all-zero
    block, at full rate: words exact, done pulses, no record bubble, input stall
    per record within 2 + PASS_MAX."""
    bench = OutBench(dut, 1)
    await bench.start()
    items = []
    for index, style in enumerate(cases.STYLE_SETS):
        items += block_out_items(cases.BlockCase(f"out_{index}", 11 + index, 7, cases.ORIENTS[index % 4], style, "random", 12, 0x0A7 + index), bench.mag_w)
        if index % 3 == 1:
            items += marker_items(index, [tm.CAUSE_SHORT, tm.CAUSE_LONG, tm.CAUSE_RANGE | tm.CAUSE_SHORT][index % 3])
    items += block_out_items(cases.BlockCase("out_zero", 3, 3, kind="zero"), bench.mag_w)
    items += block_out_items(cases.BlockCase("out_1x1", 1, 1, kind="single", bits=1), bench.mag_w)
    figures = await bench.run(items, label="blocks")
    bench.check(figures, "blocks", rate=True)


@unit_test(max_cycles=300_000)
async def out_pass_tables(dut):
    """Random pass tables: byte counts 0..60 between passes, EXTRA 0, 1, 2, 5:
    every L_k the running minimum, every codeword length 0..3 mod 4."""
    bench = OutBench(dut, 2)
    await bench.start()
    rng = random.Random(0x7AB1E)
    items = random_table_items(rng, 24)
    figures = await bench.run(items, 0.1, random_ready(0.85), label="pass tables")
    bench.check(figures, "pass tables")
    lengths = {len(block["codeword"]) % 4 for block in tm.out_unit(items)[1]}
    assert lengths == {0, 1, 2, 3}, f"bench: codeword lengths mod 4 {sorted(lengths)}"


@unit_test(max_cycles=400_000)
async def out_backpressure(dut):
    """cw_ready random and held low for long stretches: nothing lost, payload held."""
    bench = OutBench(dut, 3)
    await bench.start()
    rng = random.Random(0xB4C)
    items = random_table_items(rng, 8)
    figures = await bench.run(items, 0.0, random_ready(0.25), label="random 25 %")
    bench.check(figures, "random 25 %")
    state = {"left": 0, "level": 0}

    def holds(rng):
        if state["left"] == 0:
            state["level"] ^= 1
            state["left"] = rng.randint(1, 20) if state["level"] else rng.randint(64, 2000)
        state["left"] -= 1
        return state["level"]

    items = random_table_items(rng, 3)
    figures = await bench.run(items, 0.0, holds, label="long holds")
    bench.check(figures, "long holds")


@unit_test(max_cycles=200_000)
async def out_reset_in_record(dut):
    """rst_n while a record is going out under backpressure: after release the
    unit is idle (no word, out_active low) and the next blocks come out exactly."""
    bench = OutBench(dut, 4)
    await bench.start()
    rng = random.Random(0x5E70)
    items = random_table_items(rng, 3)
    want, _ = tm.out_unit(items)
    first_record = next(i for i, w in enumerate(want) if w.rec)
    await bench.run(items, 0.0, random_ready(0.3), label="before reset", stop=lambda n: n >= first_record + 2)
    assert not bench.errors, "; ".join(bench.errors[:6])
    await reset_in_test(dut, IDLE_INPUTS, ("cw_valid", "out_active", "out_block_done", "out_marker_done"))
    bench.hold.stalled = None
    figures = await bench.run(random_table_items(rng, 4), 0.0, random_ready(0.7), label="after reset")
    bench.check(figures, "after reset")


CASES = ["out_blocks", "out_pass_tables", "out_backpressure", "out_reset_in_record"]
SOURCES = unit_sources("out")
test_out = pytest_entry("out", "arbor_t1enc_out", SOURCES, CASES, mag_ws=(DEFAULT_MAG_W,))
