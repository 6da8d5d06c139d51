"""Unit tests of the MQ coder arbor_t1enc_mq against the model's MQ unit:
the case list's long decision sequences (0xFF bytes, carries, two byte-outs
in a decision, every Qe index), real item streams of coded blocks in every
style set, random legal segment streams (empty MQ and raw segments, raw
segments ending on 0xFF, pass ends in every segment state, RESET), output
backpressure random and held long, reset in the middle of a stream, and the
rate: one decision per clock except for extra byte-outs and terminations.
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
    unit_sources,
    unit_test,
)
from cases import t1enc_cases as cases

ITEM_FIELDS = ("ctx_mq_op", "ctx_mq_cx", "ctx_mq_bit", "ctx_mq_info")
IDLE_INPUTS = {
    "ctx_mq_valid": 0,
    "ctx_mq_op": 0,
    "ctx_mq_cx": 0,
    "ctx_mq_bit": 0,
    "ctx_mq_info": 0,
    "out_mq_ready": 0,
}


def model_unit(items):
    unit = tm.MQUnit()
    for item in items:
        unit.process(item)
    return unit


def always(_rng):
    return 1


def random_ready(probability):
    return lambda rng: int(rng.random() < probability)


class LongHolds:
    """out_mq_ready low for long stretches, high in short bursts."""

    def __init__(self, low=(200, 3000), high=(1, 40)):
        self.low = low
        self.high = high
        self.level = 0
        self.left = 0

    def __call__(self, rng):
        if self.left == 0:
            self.level ^= 1
            span = self.high if self.level else self.low
            self.left = rng.randint(*span)
        self.left -= 1
        return self.level


class MqBench:
    """Drives an item stream into ctx_mq_* and takes mq_out_*, one loop per cycle:
    sample at the falling edge, drive after the rising edge."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.log = dut._log
        self.errors = []
        self.cycle = 0
        self.hold = HoldCheck("mq_out", self.errors)

    async def start(self):
        await start_clock_and_reset(self.dut, IDLE_INPUTS)

    async def run(self, items, expected_keys, in_gap=0.0, ready=always, settle=64, label="", stop_after=None):
        """Send items, collect output items; returns (got keys, stall cycles, busy cycles).

        stop_after: return once that many items have been taken (the stream
        is then left unfinished, for a reset test)."""
        dut = self.dut
        rng = self.rng
        source = ItemSource(dut, "ctx_mq_valid", ITEM_FIELDS, [codes.item_signals(item) for item in items], in_gap, rng)
        got = []
        stalls = 0
        first_cycle = None
        last_take = None
        idle_after = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if source.stalled and first_cycle is None:
                first_cycle = self.cycle
            if source.sample(int(dut.mq_ctx_ready.value)) is not None:
                last_take = self.cycle
            elif source.stalled:
                stalls += 1
            out_ready = int(dut.out_mq_ready.value)
            valid = int(dut.mq_out_valid.value)
            payload = None
            if valid:
                payload = (int(dut.mq_out_kind.value), int(dut.mq_out_byte.value), int(dut.mq_out_info.value))
            self.hold.sample(self.cycle, valid, out_ready, payload)
            if valid and out_ready:
                key = codes.out_key(*payload)
                position = len(got)
                got.append(key)
                if position >= len(expected_keys):
                    self.errors.append(f"{label}: extra output item {codes.describe_key(key)}")
                elif key != expected_keys[position]:
                    context = ", ".join(codes.describe_key(k) for k in expected_keys[max(0, position - 3) : position])
                    self.errors.append(
                        f"{label}: output item {position}: {codes.describe_key(key)}, expected "
                        f"{codes.describe_key(expected_keys[position])} (after {context})"
                    )
                if len(self.errors) > 5:
                    break
            if stop_after is not None and source.index >= stop_after:
                break
            if source.done and len(got) >= len(expected_keys):
                idle_after += 1
                if idle_after >= settle:
                    break
            await RisingEdge(dut.clk)
            source.drive()
            dut.out_mq_ready.value = ready(rng)
        busy = (last_take - first_cycle + 1) if last_take is not None else 0
        return got, stalls, busy

    def check(self, got, expected_keys, label):
        assert not self.errors, f"{label}: " + "; ".join(self.errors[:6])
        assert len(got) == len(expected_keys), f"{label}: {len(got)} output items, expected {len(expected_keys)}"

    async def stream(self, items, label, in_gap=0.0, ready=always):
        unit = model_unit(items)
        expected = [codes.model_out_key(o) for o in unit.out]
        got, stalls, busy = await self.run(items, expected, in_gap, ready, label=label)
        self.check(got, expected, label)
        bytes_out = sum(1 for key in expected if key[0] == "BYTE")
        self.log.info(f"{label}: {len(items)} items, {bytes_out} bytes, {len(expected)} output items match the model")
        return unit, stalls, busy


def describe_stats(unit):
    return f"MQ {unit.mq.stats}, raw {unit.raw.stats}, {len(unit.mq.qe_seen)} Qe indices"


# ---------------------------------------------------------------------------
# Item stream generators
# ---------------------------------------------------------------------------


def block_items(case):
    """The modeller's item stream of a block case (the model's decoder checks it first)."""
    values = cases.make_values(case)
    result = tm.code_block(values, case.orient, case.style, case.fmt)
    td.check_result(result, values)
    return result.items


def random_segment_stream(rng, blocks):
    """A legal item stream of random blocks: MQ and raw passes, terminated or
    open across pass ends, empty segments, raw runs of ones, RESET, markers."""
    items = []
    for seq in range(blocks):
        style = rng.randrange(64) & tm.STYLE_BUILT
        items.append(tm.Item(tm.OP_BLOCK_START, None, None, tm.StartInfo(rng.randrange(4), style, rng.randrange(2))))
        if rng.random() < 0.1:
            items.append(tm.Item(tm.OP_BLOCK_END, None, None, tm.EndInfo(seq, 0, 0, rng.randrange(1, 8), 1)))
            continue
        passes = rng.randint(1, 14)
        segment = None
        for k in range(passes):
            kind = segment or rng.choice(["mq", "mq", "raw"])
            shape = rng.random()
            if shape < 0.15:
                count = 0
            elif shape < 0.3:
                count = rng.randint(1, 4)
            else:
                count = rng.randint(5, 400)
            if kind == "mq":
                contexts = rng.sample(range(tm.NUM_CONTEXTS), rng.randint(1, 3))
                probability = rng.choice([0.5, 0.3, 0.1, 0.02, 0.9])
                for _ in range(count):
                    items.append(tm.Item(tm.OP_MQ, rng.choice(contexts), int(rng.random() < probability), None))
            else:
                ones = rng.random() < 0.3
                if ones and rng.random() < 0.5:
                    # 0xFF, then 7-bit 0x7F bytes: ends on a held 0xFF with no bit after it
                    count = rng.choice([8, 23, 38])
                for _ in range(count):
                    items.append(tm.Item(tm.OP_RAW, None, 1 if ones or rng.random() < 0.5 else 0, None))
            last = k == passes - 1
            terminated = last or rng.random() < 0.5
            if terminated:
                items.append(tm.Item(tm.OP_MQ_TERM if kind == "mq" else tm.OP_RAW_TERM, None, None, None))
            info = tm.PassInfo(k, rng.randrange(3), 0, kind == "raw", terminated, rng.random() < 0.3)
            items.append(tm.Item(tm.OP_PASS_END, None, None, info))
            segment = None if terminated else kind
        items.append(tm.Item(tm.OP_BLOCK_END, None, None, tm.EndInfo(seq & 0xFF, rng.randint(1, 17), passes, 0, 0)))
    return items


def same_context_stream(rng, length):
    """Back-to-back decisions of one context: MPS runs, LPS after MPS, LPS after
    LPS, the SWITCH states, with a second context interleaved at distance 1 and 2."""
    items = [tm.Item(tm.OP_BLOCK_START, None, None, tm.StartInfo(0, 0, 0))]
    k = 0
    while len(items) < length:
        cx = rng.randrange(tm.NUM_CONTEXTS)
        other = (cx + 1 + rng.randrange(tm.NUM_CONTEXTS - 1)) % tm.NUM_CONTEXTS
        pattern = rng.choice(["alternate", "lps_runs", "mps_then_lps", "interleave"])
        for step in range(rng.randint(4, 60)):
            if pattern == "alternate":
                items.append(tm.Item(tm.OP_MQ, cx, step & 1, None))
            elif pattern == "lps_runs":
                items.append(tm.Item(tm.OP_MQ, cx, int(rng.random() < 0.7), None))
            elif pattern == "mps_then_lps":
                items.append(tm.Item(tm.OP_MQ, cx, int(step % 7 == 6), None))
            else:
                items.append(tm.Item(tm.OP_MQ, cx if step % 3 else other, int(rng.random() < 0.4), None))
        if rng.random() < 0.2:
            items.append(tm.Item(tm.OP_MQ_TERM, None, None, None))
            items.append(tm.Item(tm.OP_PASS_END, None, None, tm.PassInfo(k, 0, 0, False, True, rng.random() < 0.5)))
            k += 1
    items.append(tm.Item(tm.OP_MQ_TERM, None, None, None))
    items.append(tm.Item(tm.OP_PASS_END, None, None, tm.PassInfo(k, 0, 0, False, True, False)))
    items.append(tm.Item(tm.OP_BLOCK_END, None, None, tm.EndInfo(0, 1, k + 1, 0, 0)))
    return items


def rate_bound(unit, items):
    """Input stall cycles the specification allows: X (byte-outs beyond the
    first within one decision) plus MQ_TERM_CYC per termination."""
    extra = sum(max(0, n - 1) for n in unit.decision_byteouts)
    return extra + tm.MQ_TERM_CYC * unit.terminations, extra


# ---------------------------------------------------------------------------
# Testcases
# ---------------------------------------------------------------------------


async def run_mq_case(dut, index, in_gap, ready):
    case = cases.MQ_CASES[index]
    bench = MqBench(dut, seed=case.seed & 0xFFFF)
    await bench.start()
    items = cases.mq_item_stream(case)
    unit, _, _ = await bench.stream(items, case.name, in_gap, ready)
    bench.log.info(f"{case.name}: {describe_stats(unit)}")
    return unit


@unit_test(max_cycles=300_000)
async def mq_case_uniform(dut):
    """Context 18 at random bits: random-looking bytes, many 0xFF and carries; random input gaps."""
    unit = await run_mq_case(dut, 0, 0.1, random_ready(0.9))
    stats = unit.mq.stats
    assert stats["carry"] > 0 and stats["stuff"] > 0 and stats["carry_to_ff"] > 0, f"case too weak: {stats}"


@unit_test(max_cycles=400_000)
async def mq_case_runs(dut):
    """Long runs in one context: Qe down to 0x0001, two byte-outs in a decision; full rate."""
    unit = await run_mq_case(dut, 1, 0.0, always)
    stats = unit.mq.stats
    assert stats["max_byteouts"] >= 2, f"case too weak: {stats}"


@unit_test(max_cycles=300_000)
async def mq_case_mixed(dut):
    """Runs of one context at a probability per run: the fast-attack states; random backpressure."""
    await run_mq_case(dut, 2, 0.05, random_ready(0.6))


@unit_test(max_cycles=400_000)
async def mq_block_streams(dut):
    """Item streams of coded blocks in every style set (raw segments, RESET,
    TERMALL, SEGMARK), back to back with a marker and an all-zero block."""
    bench = MqBench(dut, seed=11)
    await bench.start()
    items = []
    for index, style in enumerate(cases.STYLE_SETS):
        case = cases.BlockCase(
            f"mq_{cases.style_name(style)}", 12, 10, cases.ORIENTS[index % 4], style, "random", 12, 0x51A0 + index
        )
        items += block_items(case)
    items += [
        tm.Item(tm.OP_BLOCK_START, None, None, tm.StartInfo(1, 0, 1)),
        tm.Item(tm.OP_BLOCK_END, None, None, tm.EndInfo(9, 0, 0, tm.CAUSE_SHORT, 1)),
    ]
    items += block_items(cases.BlockCase("mq_zero", 5, 5, kind="zero"))
    items += block_items(cases.BlockCase("mq_after", 9, 7, tm.ORIENT_HH, tm.STYLE_BUILT, "random", 14, 0x51AF))
    unit, _, _ = await bench.stream(items, "block streams", 0.05, random_ready(0.8))
    assert unit.raw.stats["held_ff"] > 0, f"streams too weak: {describe_stats(unit)}"
    bench.log.info(describe_stats(unit))


@unit_test(max_cycles=400_000)
async def mq_random_segments(dut):
    """Random legal segment streams: empty MQ (0xFF 0x7F) and raw segments, raw
    runs of ones (held and dropped 0xFF), EXTRA in every segment state, RESET."""
    bench = MqBench(dut, seed=12)
    await bench.start()
    rng = random.Random(0xA11CE)
    items = random_segment_stream(rng, 60)
    unit, _, _ = await bench.stream(items, "random segments", 0.2, random_ready(0.7))
    extras = {key[1] >> codes.PASS_EXTRA_LSB & 7 for key in map(codes.model_out_key, unit.out) if key[0] == "PASS"}
    assert {0, 1, 2, 5} <= extras, f"stream reaches EXTRA values {sorted(extras)} only"
    assert unit.raw.stats["dropped_ff"] > 0, f"stream too weak: {describe_stats(unit)}"
    bench.log.info(f"EXTRA values {sorted(extras)}; {describe_stats(unit)}")


@unit_test(max_cycles=300_000)
async def mq_same_context(dut):
    """Back-to-back decisions of one context (forwarding), at full rate and with gaps."""
    bench = MqBench(dut, seed=13)
    await bench.start()
    rng = random.Random(0xF0D)
    await bench.stream(same_context_stream(rng, 20000), "same context, full rate")
    await bench.stream(same_context_stream(rng, 20000), "same context, gaps", 0.3, random_ready(0.8))


@unit_test(max_cycles=600_000)
async def mq_backpressure_long(dut):
    """out_mq_ready held low for up to 3,000 cycles at a time: nothing lost or reordered."""
    bench = MqBench(dut, seed=14)
    await bench.start()
    rng = random.Random(0xB00)
    items = random_segment_stream(rng, 4)
    await bench.stream(items, "long holds", 0.0, LongHolds())


@unit_test(max_cycles=300_000)
async def mq_reset_mid_stream(dut):
    """rst_n in the middle of a stream (decisions, raw bits, a record pending):
    after release the coder codes a fresh stream exactly."""
    bench = MqBench(dut, seed=15)
    await bench.start()
    rng = random.Random(0x5E7)
    for cut in (37, 1500, 4000):
        first = random_segment_stream(rng, 8)
        expected = [codes.model_out_key(o) for o in tm.mq_unit(first)]
        await bench.run(first, expected, 0.1, random_ready(0.5), label=f"before reset at {cut}", stop_after=min(cut, len(first) - 1))
        assert not bench.errors, "; ".join(bench.errors[:6])
        await reset_in_test(dut, IDLE_INPUTS, ("mq_out_valid",))
        bench.hold.stalled = None
        await bench.stream(random_segment_stream(rng, 5), f"after reset at {cut}", 0.1, random_ready(0.8))


@unit_test(max_cycles=400_000)
async def mq_rate(dut):
    """One item per clock: with the output always ready the coder stalls its
    input for no more than the extra byte-outs plus MQ_TERM_CYC per termination."""
    bench = MqBench(dut, seed=16)
    await bench.start()
    streams = [
        ("runs prefix", cases.mq_item_stream(cases.MQCase("rate_runs", "runs", 24000, cases.MQ_CASES[1].seed))),
        ("uniform prefix", cases.mq_item_stream(cases.MQCase("rate_uni", "uniform", 10000, cases.MQ_CASES[0].seed))),
        ("block 32x32", block_items(cases.BlockCase("rate_block", 32, 32, tm.ORIENT_HL, 0, "random", 9, 0x7A7E))),
    ]
    failures = []
    for label, items in streams:
        unit, stalls, busy = await bench.stream(items, label)
        allowed, extra = rate_bound(unit, items)
        bench.log.info(
            f"rate {label}: {len(items)} items in {busy} cycles, input stalled {stalls} cycles; "
            f"allowed X {extra} + {tm.MQ_TERM_CYC} x {unit.terminations} terminations = {allowed}"
        )
        if stalls > allowed:
            failures.append(f"{label}: {stalls} stall cycles > {allowed}")
    assert not failures, "rate: " + "; ".join(failures)


CASES = [
    "mq_case_uniform",
    "mq_case_runs",
    "mq_case_mixed",
    "mq_block_streams",
    "mq_random_segments",
    "mq_same_context",
    "mq_backpressure_long",
    "mq_reset_mid_stream",
    "mq_rate",
]
SOURCES = unit_sources("mq")
test_mq = pytest_entry("mq", "arbor_t1enc_mq", SOURCES, CASES, mag_ws=(DEFAULT_MAG_W,))
