"""Unit tests of the inverse lifting engine arbor_idwt_lift against the model:
lines of every legal length in the row-pass order (one context, one sample
per clock) and the column-pass order (two contexts interleaved), with
bubbles, at the exact latencies LIFT_LAT and LIFT_TAIL_LAT, with the
saturation rule and the ilift_sat pulse.
"""

import random

import numpy as np
from cocotb.triggers import FallingEdge

from arbor_dwt.model.dwt_model import lift53_forward_1d

# The row-pass order (lines one after the other) and the column-pass order
# (the contexts' lines interleaved sample by sample) drive any bench with
# bubble() and send_sample(line, index), as this one has.
from arbor_dwt.unit.test_lift import send_column_groups, send_lines_in_order
from arbor_idwt.model.idwt_model import (
    LIFT_CONTEXTS,
    LIFT_LAT,
    LIFT_TAIL_GAP,
    LIFT_TAIL_LAT,
    engine_result_sample,
    inverse_lifting_1d,
)
from arbor_idwt.unit.bench import (
    pytest_entry,
    rtl_sources,
    signal_value,
    start_clock_and_reset,
    unit_params,
    unit_test,
)

INPUT_PORTS = ("iseq_lift_valid", "iseq_lift_ctx", "iseq_lift_first", "iseq_lift_last", "iseq_lift_data")
IDLE_INPUTS = dict.fromkeys(INPUT_PORTS, 0)
# Even lengths of at least 4 that are not a level-array side: the engine's
# contract (section Lifting equations) covers them too.
OTHER_EVEN_LENGTHS = [6, 10, 12, 14, 20, 30, 34, 62]
# Cycles after the last sample by which every pair and pulse has left.
FLUSH_CYCLES = LIFT_TAIL_LAT + 6


def legal_lengths(params):
    """Every line length a pass presents: a level-array side, 4 .. MAX_TILE."""
    return [1 << bits for bits in range(2, params.log2_tile + 1)]


def is_trigger(index):
    """Odd samples y[2n+1] with n >= 1 return a pair (the last sample included)."""
    return index % 2 == 1 and index >= 3


class Line:
    """One interleaved line (y[2n] = L[n], y[2n+1] = H[n]) of one context, with
    the cycles its samples were driven. complete=False: cut short by the next
    first-of-line sample of its context, no last flag."""

    def __init__(self, context, samples, complete=True):
        self.context = context
        self.samples = [int(value) for value in samples]
        self.complete = complete
        self.cycles = []

    def _model(self, coef_w):
        if self.complete:
            return inverse_lifting_1d(self.samples, coef_w)
        # Pairs triggered inside the prefix depend on the prefix only: pad it
        # to an even line two pairs longer.
        padded = self.samples + [0] * (4 + len(self.samples) % 2)
        return inverse_lifting_1d(padded, coef_w)

    def expected_pairs(self, coef_w):
        """(cycle, ctx, tail, even, odd) of every pair the line returns."""
        values, _ = self._model(coef_w)
        pairs = []
        for index in range(len(self.cycles)):
            if is_trigger(index):
                pair = (index - 1) // 2 - 1
                pairs.append((self.cycles[index] + LIFT_LAT, self.context, 0, int(values[2 * pair]), int(values[2 * pair + 1])))
        if self.complete:
            last = len(self.samples) - 1
            pair = last // 2
            pairs.append((self.cycles[last] + LIFT_TAIL_LAT, self.context, 1, int(values[2 * pair]), int(values[2 * pair + 1])))
        return pairs

    def saturation_cycles(self, coef_w):
        """Cycles of the samples whose arrival computes a saturated result."""
        values, saturated = self._model(coef_w)
        length = len(values)
        cycles = []
        for index in np.flatnonzero(saturated):
            sample = engine_result_sample(int(index), length)
            if not self.complete and (sample >= len(self.cycles) or index == length - 1):
                continue
            cycles.append(self.cycles[sample])
        return cycles


def exact_line(rng, params, length):
    """A line the forward transform made of samples within half COEF_BOUND:
    every coefficient and every inverse result fits COEF_W, nothing saturates."""
    bound = params.coef_bound // 2
    samples = [rng.randint(-bound, bound) for _ in range(length)]
    if rng.random() < 0.2:
        samples = [rng.choice((-bound, bound)) for _ in range(length)]
    low, high = lift53_forward_1d(samples)
    line = [0] * length
    line[0::2] = [int(v) for v in low]
    line[1::2] = [int(v) for v in high]
    return line


def wild_line(rng, params, length):
    """Uniform coefficients over the whole COEF_W range: results saturate."""
    return [rng.randint(params.coef_min, params.coef_max) for _ in range(length)]


class LiftBench:
    """Cycle-based bench: at each falling edge it samples the engine outputs of
    this cycle, then drives the sample (or a bubble) the engine takes at the
    next rising edge. A sample "at cycle c" is the one driven at falling edge
    c, as the specification counts cycles. The bench never drives a trigger
    LIFT_TAIL_GAP cycles after a last sample (the sequencer's rule); it
    inserts a bubble there instead and counts it."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.params = unit_params()
        self.cycle = 0
        self.pairs = []
        self.sat_pulses = []
        self.last_cycles = set()
        self.gap_bubbles = 0
        coef_w = self.params.coef_w
        assert len(dut.iseq_lift_data) == coef_w, "iseq_lift_data is not COEF_W wide"
        assert len(dut.ilift_even) == coef_w and len(dut.ilift_odd) == coef_w, "pair ports are not COEF_W wide"
        assert len(dut.iseq_lift_ctx) == 1, "CTX_W is 1"

    async def start(self):
        await start_clock_and_reset(self.dut, IDLE_INPUTS)

    def sample_outputs(self):
        dut = self.dut
        coef_w = self.params.coef_w
        if int(dut.ilift_valid.value):
            self.pairs.append(
                (
                    self.cycle,
                    int(dut.ilift_ctx.value),
                    int(dut.ilift_tail.value),
                    signal_value(dut.ilift_even, coef_w),
                    signal_value(dut.ilift_odd, coef_w),
                )
            )
        if int(dut.ilift_sat.value):
            self.sat_pulses.append(self.cycle)

    async def step(self, sample=None):
        """Finish the current cycle: sample outputs, drive `sample` (context,
        first, last, value) or a bubble with junk on the other inputs."""
        self.sample_outputs()
        coef_w = self.params.coef_w
        if sample is None:
            rng = self.rng
            values = (0, rng.randrange(LIFT_CONTEXTS), rng.randrange(2), rng.randrange(2), rng.getrandbits(coef_w))
        else:
            context, first, last, value = sample
            values = (1, context, int(first), int(last), int(value) & ((1 << coef_w) - 1))
            if last:
                self.last_cycles.add(self.cycle)
        for port, value in zip(INPUT_PORTS, values):
            getattr(self.dut, port).value = value
        await FallingEdge(self.dut.clk)
        self.cycle += 1

    async def send_sample(self, line, index):
        while is_trigger(index) and (self.cycle - LIFT_TAIL_GAP) in self.last_cycles:
            self.gap_bubbles += 1
            await self.bubble()
        line.cycles.append(self.cycle)
        first = index == 0
        last = line.complete and index == len(line.samples) - 1
        await self.step((line.context, first, last, line.samples[index]))

    async def bubble(self):
        await self.step(None)

    async def flush(self):
        for _ in range(FLUSH_CYCLES):
            await self.bubble()

    def check(self, lines, saturation_expected=None):
        """Every pair at its cycle with its context, tail flag and values, no
        other pair; ilift_sat pulses exactly around the saturating samples."""
        coef_w = self.params.coef_w
        expected = []
        sat_cycles = []
        for line in lines:
            assert not line.complete or len(line.cycles) == len(line.samples)
            expected.extend(line.expected_pairs(coef_w))
            sat_cycles.extend(line.saturation_cycles(coef_w))
        assert expected, "the test sent no trigger sample"
        expected.sort()
        observed = sorted(self.pairs)
        by_cycle = {entry[0]: entry for entry in observed}
        assert len(by_cycle) == len(observed)
        expected_cycles = {entry[0] for entry in expected}
        stray = [entry for entry in observed if entry[0] not in expected_cycles]
        assert not stray, f"pairs (cycle, ctx, tail, even, odd) with no trigger: {stray[:4]}"
        for entry in expected:
            got = by_cycle.get(entry[0])
            assert got is not None, f"missing pair (cycle, ctx, tail, even, odd) = {entry}"
            assert got == entry, f"pair (cycle, ctx, tail, even, odd): expected {entry}, got {got}"
        assert len(observed) == len(expected)
        # ilift_sat: a pulse within LIFT_TAIL_LAT after each saturating
        # sample, and none without one.
        pulses = set(self.sat_pulses)
        for cycle in sat_cycles:
            window = range(cycle + 1, cycle + LIFT_TAIL_LAT + 1)
            assert any(pulse in pulses for pulse in window), f"no ilift_sat after the saturating sample of cycle {cycle}"
        sources = set(sat_cycles)
        for pulse in sorted(pulses):
            window = range(pulse - LIFT_TAIL_LAT, pulse)
            assert any(cycle in sources for cycle in window), f"ilift_sat at cycle {pulse} with no saturating result"
        if saturation_expected is not None:
            assert bool(sat_cycles) == saturation_expected, "the case did not (or did) saturate as it was built to"


def row_lines(rng, params, lengths, maker, contexts=(0,)):
    return [Line(rng.choice(contexts), maker(rng, params, length)) for length in lengths]


def column_groups(rng, params, lengths, maker):
    return [[Line(context, maker(rng, params, length)) for context in range(LIFT_CONTEXTS)] for length in lengths]


def shuffled(rng, values, repeat):
    values = list(values) * repeat
    rng.shuffle(values)
    return values


@unit_test(max_cycles=2_000)
async def lift_worked_example(dut):
    """The specification's example, typed from it: y = (10, 0, -2, 9, 2, -1, 7,
    -18) on cycles 0 .. 7 gives (10, 3) at 7, (-4, 7) at 9, (0, 5) at 11 and
    the tail (12, -6) at 13; nothing before the first sample."""
    bench = LiftBench(dut, random.Random(11))
    await bench.start()
    for _ in range(12):
        await bench.bubble()
    assert bench.pairs == [] and bench.sat_pulses == [], "outputs without any sample"
    start = bench.cycle
    line = Line(1, [10, 0, -2, 9, 2, -1, 7, -18])
    await send_lines_in_order(bench, [line], 0.0)
    await bench.flush()
    assert bench.pairs == [
        (start + 7, 1, 0, 10, 3),
        (start + 9, 1, 0, -4, 7),
        (start + 11, 1, 0, 0, 5),
        (start + 13, 1, 1, 12, -6),
    ], f"worked example: got {bench.pairs}"
    assert bench.sat_pulses == []
    bench.check([line], saturation_expected=False)


async def run_orders(dut, seed, rows=0, columns=0, bubbles=0.0, maker=exact_line, lengths=None):
    """Lines of `lengths` (default every legal length) `rows` times each in the
    row-pass order, contexts 0 and 1 by turns, then column pairs `columns`
    times each in the column-pass order, with bubbles; checked against the
    model. Returns the bench."""
    rng = random.Random(seed)
    bench = LiftBench(dut, rng)
    await bench.start()
    lengths = lengths or legal_lengths(bench.params)
    lines = row_lines(rng, bench.params, shuffled(rng, lengths, rows), maker, (0, 1))
    await send_lines_in_order(bench, lines, bubbles)
    groups = column_groups(rng, bench.params, shuffled(rng, lengths, columns), maker)
    await send_column_groups(bench, groups, bubbles)
    await bench.flush()
    bench.check(lines + [line for group in groups for line in group], saturation_expected=maker is wild_line)
    return bench


@unit_test(max_cycles=30_000)
async def lift_row_order_back_to_back(dut):
    """Row pass: lines of every legal length, one sample per clock, the next
    line's first sample right after the previous line's last, contexts 0
    and 1 by turns."""
    bench = await run_orders(dut, 101, rows=6)
    assert bench.gap_bubbles == 0, "the row-pass order needs no gap bubble"


@unit_test(max_cycles=60_000)
async def lift_row_order_with_bubbles(dut):
    """Row pass with random bubbles between any two samples."""
    await run_orders(dut, 102, rows=5, bubbles=0.35)


@unit_test(max_cycles=30_000)
async def lift_column_order_back_to_back(dut):
    """Column pass: contexts 0 and 1 interleaved sample by sample, column
    pairs of every legal length back to back."""
    bench = await run_orders(dut, 103, columns=4)
    assert bench.gap_bubbles == 0, "the column-pass order needs no gap bubble"


@unit_test(max_cycles=60_000)
async def lift_column_order_with_bubbles(dut):
    """Column-pass order with random bubbles."""
    await run_orders(dut, 104, columns=4, bubbles=0.3)


@unit_test(max_cycles=60_000)
async def lift_context_mix(dut):
    """The two contexts are independent: their lines interleaved in a random
    order, with bubbles, each context starting its next line at once."""
    rng = random.Random(105)
    bench = LiftBench(dut, rng)
    await bench.start()
    queues = [
        [Line(context, exact_line(rng, bench.params, length)) for length in shuffled(rng, legal_lengths(bench.params), 3)]
        for context in range(LIFT_CONTEXTS)
    ]
    # A random merge of the two contexts' sample sequences, each kept in order.
    sequences = [[(line, index) for line in queue for index in range(len(line.samples))] for queue in queues]
    merged = []
    while any(sequences):
        merged.append(rng.choice([sequence for sequence in sequences if sequence]).pop(0))
    for line, index in merged:
        while rng.random() < 0.15:
            await bench.bubble()
        await bench.send_sample(line, index)
    await bench.flush()
    bench.check([line for queue in queues for line in queue], saturation_expected=False)


@unit_test(max_cycles=30_000)
async def lift_other_even_lengths(dut):
    """Even lengths that are not powers of two, both orders, with bubbles."""
    await run_orders(dut, 106, rows=2, columns=1, bubbles=0.1, lengths=OTHER_EVEN_LENGTHS)


@unit_test(max_cycles=40_000)
async def lift_saturation_back_to_back(dut):
    """Coefficients over the whole COEF_W range (as after lossy quantization),
    both orders, one sample per clock: both steps saturate; every result is
    the saturated model value and ilift_sat pulses for them."""
    await run_orders(dut, 107, rows=4, columns=3, maker=wild_line)


@unit_test(max_cycles=40_000)
async def lift_saturation_with_bubbles(dut):
    """Saturating coefficients in both orders with bubbles."""
    await run_orders(dut, 108, rows=2, columns=2, bubbles=0.3, maker=wild_line)


@unit_test(max_cycles=20_000)
async def lift_extreme_values(dut):
    """Patterns of the most positive and most negative COEF_W values: each
    step's sum at its widest (COEF_W + 2 and COEF_W + 1 bits), saturating in
    both directions; the exact sign of every floor matters."""
    rng = random.Random(109)
    bench = LiftBench(dut, rng)
    await bench.start()
    low, high = bench.params.coef_min, bench.params.coef_max
    patterns = [
        [low, high],  # x[2n] = low - ((2 high + 2) >> 2): below the range
        [high, low],  # x[2n] = high - ((2 low + 2) >> 2): above it
        [high, high],
        [low, low],
        [low, high, high, low],
        [high, low, low, high],
        [0, high, 0, low],
        [0, low],
        [-1, -1],
        [-1, 1, 1, -1],
    ]
    lines = []
    for pattern in patterns:
        for length in legal_lengths(bench.params):
            lines.append(Line(rng.randrange(LIFT_CONTEXTS), [pattern[index % len(pattern)] for index in range(length)]))
    await send_lines_in_order(bench, lines, 0.0)
    groups = []
    for pattern in patterns[:6]:
        length = rng.choice(legal_lengths(bench.params))
        groups.append([Line(context, [pattern[(index + context) % len(pattern)] for index in range(length)]) for context in range(LIFT_CONTEXTS)])
    await send_column_groups(bench, groups, 0.0)
    await bench.flush()
    bench.check(lines + [line for group in groups for line in group], saturation_expected=True)
    values = {entry[3] for entry in bench.pairs} | {entry[4] for entry in bench.pairs}
    assert low in values and high in values, "the saturation bounds were not reached"


@unit_test(max_cycles=20_000)
async def lift_restart_mid_line(dut):
    """A first-of-line sample resets its context: a line cut short (as by an
    abort flush) yields only its triggered pairs, no tail, and leaves no
    trace in the next line of its context or in the other context."""
    rng = random.Random(110)
    bench = LiftBench(dut, rng)
    await bench.start()
    lines = []
    for cut_length in (1, 2, 3, 4, 5, 6, 7, 9, 12, 17, 31):
        context = rng.randrange(LIFT_CONTEXTS)
        partial = Line(context, exact_line(rng, bench.params, cut_length + cut_length % 2)[:cut_length], complete=False)
        full = Line(context, exact_line(rng, bench.params, rng.choice(legal_lengths(bench.params))))
        lines += [partial, full]
        await send_lines_in_order(bench, [partial, full], 0.2)
    # Cut short in the column order: context 1 restarts while context 0 goes on.
    keep = Line(0, exact_line(rng, bench.params, 16))
    cut = Line(1, exact_line(rng, bench.params, 16)[:7], complete=False)
    again = Line(1, exact_line(rng, bench.params, 8))
    for index in range(16):
        await bench.send_sample(keep, index)
        if index < 7:
            await bench.send_sample(cut, index)
        elif index - 7 < len(again.samples):
            await bench.send_sample(again, index - 7)
        else:
            await bench.bubble()
    lines += [keep, cut, again]
    await bench.flush()
    bench.check(lines, saturation_expected=False)


CASES = [
    "lift_worked_example",
    "lift_row_order_back_to_back",
    "lift_row_order_with_bubbles",
    "lift_column_order_back_to_back",
    "lift_column_order_with_bubbles",
    "lift_context_mix",
    "lift_other_even_lengths",
    "lift_saturation_back_to_back",
    "lift_saturation_with_bubbles",
    "lift_extreme_values",
    "lift_restart_mid_line",
]
SOURCES = rtl_sources("arbor_idwt/arbor_idwt_lift.v", "arbor_idwt/chk/arbor_idwt_lift_chk.sv")
test_lift = pytest_entry("lift", SOURCES, CASES)
