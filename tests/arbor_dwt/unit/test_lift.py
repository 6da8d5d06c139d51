"""Unit tests of the lifting engine arbor_dwt_lift: the streaming 1-D 5/3
forward transform against the NumPy model, in row-pass and column-pass
sample orders, with bubbles, at the exact output latency LIFT_LAT.
"""

import random

import pytest
from cocotb.triggers import FallingEdge

from arbor_dwt.model.dwt_model import from_twos, lift53_forward_1d, to_twos
from arbor_dwt.unit.bench import (
    DEFAULT_PARAMETERS,
    WIDE_PARAMETERS,
    check_unique_suffixes,
    rtl_sources,
    run_unit_case,
    start_clock_and_reset,
    unit_test,
    unit_widths,
)

LIFT_LAT = 4
CONTEXTS = 4
POWER_OF_TWO_LENGTHS = [4, 8, 16, 32, 64]
OTHER_EVEN_LENGTHS = [6, 10, 12, 14, 20, 30, 34, 62]
ALL_LENGTHS = POWER_OF_TWO_LENGTHS + OTHER_EVEN_LENGTHS

IDLE_INPUTS = {
    "seq_lift_valid": 0,
    "seq_lift_ctx": 0,
    "seq_lift_first": 0,
    "seq_lift_last": 0,
    "seq_lift_data": 0,
}


class Line:
    """One line of samples for one context, with the cycles its samples were driven."""

    def __init__(self, context, samples, complete=True):
        self.context = context
        self.samples = [int(value) for value in samples]
        self.complete = complete
        self.cycles = []

    def expected_pairs(self):
        """(cycle, context, lo, hi) of every pair this line must produce.

        Pair n is triggered by sample 2n+2, the last pair by sample N-1.
        A line cut short (complete=False) produces only the pairs whose
        trigger sample was sent; their values do not depend on later samples."""
        length = len(self.samples)
        if self.complete:
            low, high = lift53_forward_1d(self.samples)
            triggers = [2 * n + 2 for n in range(length // 2 - 1)] + [length - 1]
        else:
            # Any even-length extension gives the same leading pairs.
            padded = self.samples + [0] * (4 + (len(self.samples) % 2))
            low, high = lift53_forward_1d(padded)
            triggers = [2 * n + 2 for n in range((length - 1) // 2)]
        pairs = []
        for pair_index, trigger in enumerate(triggers):
            pairs.append(
                (
                    self.cycles[trigger] + LIFT_LAT,
                    self.context,
                    int(low[pair_index]),
                    int(high[pair_index]),
                )
            )
        return pairs


def random_line_values(rng, widths, length):
    """Samples inside the bound a pass input has at some level (specification,
    section Coefficient width): M_k for a column pass (a level's first pass),
    2 M_k (column H) for the row pass after it, with M_1 = 2^PIX_W - 1."""
    level = rng.randint(1, widths.levels_max)
    bound = widths.level_input_bound(level)
    if rng.random() < 0.5:
        bound *= 2
    if rng.random() < 0.2:
        return [rng.choice((-bound, bound, rng.randint(-bound, bound))) for _ in range(length)]
    return [rng.randint(-bound, bound) for _ in range(length)]


class LiftBench:
    """Cycle-based bench: at each falling edge it samples the engine outputs of
    this cycle, then drives the sample (or bubble) the engine takes at the next
    rising edge. Cycle numbers are falling-edge counts."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.widths = unit_widths()
        self.cycle = 0
        self.observed = []
        assert len(dut.seq_lift_data) == self.widths.coef_w, "seq_lift_data is not COEF_W wide"
        assert len(dut.lift_lo) == self.widths.coef_w, "lift_lo is not COEF_W wide"
        assert len(dut.lift_hi) == self.widths.coef_w, "lift_hi is not COEF_W wide"

    async def start(self):
        await start_clock_and_reset(self.dut, IDLE_INPUTS)

    def sample_outputs(self):
        dut = self.dut
        if int(dut.lift_valid.value):
            coef_w = self.widths.coef_w
            self.observed.append(
                (
                    self.cycle,
                    int(dut.lift_ctx.value),
                    from_twos(int(dut.lift_lo.value), coef_w),
                    from_twos(int(dut.lift_hi.value), coef_w),
                )
            )

    async def step(self, sample=None):
        """Finish the current cycle: sample outputs, drive `sample` for this cycle
        (None is a bubble with junk on the other inputs), wait for the next."""
        dut = self.dut
        self.sample_outputs()
        if sample is None:
            dut.seq_lift_valid.value = 0
            dut.seq_lift_ctx.value = self.rng.randrange(CONTEXTS)
            dut.seq_lift_first.value = self.rng.randrange(2)
            dut.seq_lift_last.value = self.rng.randrange(2)
            dut.seq_lift_data.value = self.rng.getrandbits(self.widths.coef_w)
        else:
            context, first, last, value = sample
            dut.seq_lift_valid.value = 1
            dut.seq_lift_ctx.value = context
            dut.seq_lift_first.value = int(first)
            dut.seq_lift_last.value = int(last)
            dut.seq_lift_data.value = to_twos(value, self.widths.coef_w)
        await FallingEdge(dut.clk)
        self.cycle += 1

    async def send_sample(self, line, index):
        line.cycles.append(self.cycle)
        first = index == 0
        last = line.complete and index == len(line.samples) - 1
        await self.step((line.context, first, last, line.samples[index]))

    async def bubble(self):
        await self.step(None)

    async def flush(self):
        for _ in range(LIFT_LAT + 8):
            await self.bubble()

    def check(self, lines):
        expected = []
        for line in lines:
            assert len(line.cycles) == len(line.samples) or not line.complete
            expected.extend(line.expected_pairs())
        expected.sort()
        observed = sorted(self.observed)
        assert len(expected) > 0, "the test sent no trigger sample"
        expected_cycles = {entry[0] for entry in expected}
        for entry in observed:
            assert entry[0] in expected_cycles, f"output pair with no trigger {LIFT_LAT} cycles before: {entry}"
        observed_by_cycle = {entry[0]: entry for entry in observed}
        for entry in expected:
            got = observed_by_cycle.get(entry[0])
            assert got is not None, f"missing output pair (cycle, ctx, lo, hi) = {entry}"
            assert got == entry, f"output pair (cycle, ctx, lo, hi): expected {entry}, got {got}"
        assert len(observed) == len(expected)


async def send_lines_in_order(bench, lines, bubble_probability):
    """Row-pass order: every line of one context after the other."""
    for line in lines:
        for index in range(len(line.samples)):
            while bench.rng.random() < bubble_probability:
                await bench.bubble()
            await bench.send_sample(line, index)


async def send_column_groups(bench, groups, bubble_probability):
    """Column-pass order: four lines of equal length, one sample of each context
    per row step, contexts 0, 1, 2, 3."""
    for group in groups:
        for index in range(len(group[0].samples)):
            for line in group:
                while bench.rng.random() < bubble_probability:
                    await bench.bubble()
                await bench.send_sample(line, index)


def make_lines(rng, widths, context, lengths):
    return [Line(context, random_line_values(rng, widths, length)) for length in lengths]


def make_column_groups(rng, widths, lengths):
    return [
        [Line(context, random_line_values(rng, widths, length)) for context in range(CONTEXTS)]
        for length in lengths
    ]


@unit_test(max_cycles=2_000)
async def lift_worked_example(dut):
    """The example of the specification, section Lifting: x = (10, 3, -4, 7)
    gives L = (10, -1), H = (0, 11). Typed from the specification."""
    bench = LiftBench(dut, random.Random(11))
    await bench.start()
    for _ in range(10):
        await bench.bubble()
    assert bench.observed == [], "lift_valid high without any sample"
    start = bench.cycle
    samples = [(0, True, False, 10), (0, False, False, 3), (0, False, False, -4), (0, False, True, 7)]
    for sample in samples:
        await bench.step(sample)
    await bench.flush()
    assert bench.observed == [
        (start + 2 + LIFT_LAT, 0, 10, 0),
        (start + 3 + LIFT_LAT, 0, -1, 11),
    ], f"worked example: got {bench.observed}"
    # The model agrees with the specification's example.
    low, high = lift53_forward_1d([10, 3, -4, 7])
    assert [int(v) for v in low] == [10, -1] and [int(v) for v in high] == [0, 11]


@unit_test(max_cycles=20_000)
async def lift_one_context_back_to_back(dut):
    """Row pass: lines of every length on context 0, one sample per clock,
    the next line's first sample right after the previous line's last."""
    rng = random.Random(101)
    bench = LiftBench(dut, rng)
    await bench.start()
    lengths = ALL_LENGTHS * 4
    rng.shuffle(lengths)
    lines = make_lines(rng, bench.widths, 0, lengths)
    await send_lines_in_order(bench, lines, 0.0)
    await bench.flush()
    bench.check(lines)


@unit_test(max_cycles=20_000)
async def lift_other_context_back_to_back(dut):
    """Row pass on a context other than 0: the context is carried to lift_ctx."""
    rng = random.Random(102)
    bench = LiftBench(dut, rng)
    await bench.start()
    lines = []
    for context in (3, 1, 2):
        lines += make_lines(rng, bench.widths, context, POWER_OF_TWO_LENGTHS + [6, 10])
    await send_lines_in_order(bench, lines, 0.0)
    await bench.flush()
    bench.check(lines)


@unit_test(max_cycles=40_000)
async def lift_one_context_with_bubbles(dut):
    """Row pass with random bubbles between any two samples."""
    rng = random.Random(103)
    bench = LiftBench(dut, rng)
    await bench.start()
    lengths = ALL_LENGTHS * 3
    rng.shuffle(lengths)
    lines = make_lines(rng, bench.widths, 0, lengths)
    await send_lines_in_order(bench, lines, 0.35)
    await bench.flush()
    bench.check(lines)


@unit_test(max_cycles=40_000)
async def lift_four_contexts_column_order(dut):
    """Column pass: four interleaved contexts, one sample per clock, groups of
    every length back to back."""
    rng = random.Random(104)
    bench = LiftBench(dut, rng)
    await bench.start()
    lengths = ALL_LENGTHS * 2
    rng.shuffle(lengths)
    groups = make_column_groups(rng, bench.widths, lengths)
    await send_column_groups(bench, groups, 0.0)
    await bench.flush()
    bench.check([line for group in groups for line in group])


@unit_test(max_cycles=60_000)
async def lift_four_contexts_with_bubbles(dut):
    """Column pass order with random bubbles."""
    rng = random.Random(105)
    bench = LiftBench(dut, rng)
    await bench.start()
    lengths = ALL_LENGTHS * 2
    rng.shuffle(lengths)
    groups = make_column_groups(rng, bench.widths, lengths)
    await send_column_groups(bench, groups, 0.3)
    await bench.flush()
    bench.check([line for group in groups for line in group])


@unit_test(max_cycles=60_000)
async def lift_random_context_mix(dut):
    """Contexts are independent: lines of the four contexts interleaved in a
    random order, with bubbles, each context restarting with a new line."""
    rng = random.Random(106)
    bench = LiftBench(dut, rng)
    await bench.start()
    queues = []
    for context in range(CONTEXTS):
        lengths = ALL_LENGTHS[:]
        rng.shuffle(lengths)
        queues.append(make_lines(rng, bench.widths, context, lengths))
    all_lines = [line for queue in queues for line in queue]
    positions = [[0, 0] for _ in range(CONTEXTS)]  # line index, sample index
    while True:
        pending = [ctx for ctx in range(CONTEXTS) if positions[ctx][0] < len(queues[ctx])]
        if not pending:
            break
        if rng.random() < 0.2:
            await bench.bubble()
            continue
        context = rng.choice(pending)
        line_index, sample_index = positions[context]
        line = queues[context][line_index]
        await bench.send_sample(line, sample_index)
        sample_index += 1
        if sample_index == len(line.samples):
            positions[context] = [line_index + 1, 0]
        else:
            positions[context] = [line_index, sample_index]
    await bench.flush()
    bench.check(all_lines)


@unit_test(max_cycles=20_000)
async def lift_restart_mid_line(dut):
    """A first-of-line sample resets its context: a line cut short (as by an
    abort) yields only its triggered pairs and leaves no trace in the next line."""
    rng = random.Random(107)
    bench = LiftBench(dut, rng)
    await bench.start()
    lines = []
    for cut_length in (1, 2, 3, 4, 5, 7, 9, 12, 17):
        context = rng.randrange(CONTEXTS)
        partial = Line(context, random_line_values(rng, bench.widths, cut_length), complete=False)
        full = Line(context, random_line_values(rng, bench.widths, rng.choice(ALL_LENGTHS)))
        lines += [partial, full]
        await send_lines_in_order(bench, [partial, full], 0.2)
    await bench.flush()
    bench.check(lines)


@unit_test(max_cycles=20_000)
async def lift_extreme_values(dut):
    """Largest input magnitude the last level can present (2 M_L, the column H
    bound feeding the row pass) in the patterns that maximise |H| and |L|:
    the results must be exact, that is nothing wraps. The column-pass groups
    get the same magnitude, above their own bound M_L, as a margin."""
    rng = random.Random(108)
    bench = LiftBench(dut, rng)
    await bench.start()
    extreme = 2 * bench.widths.level_input_bound(bench.widths.levels_max)
    assert 4 * (extreme // 2) <= bench.widths.coef_bound
    patterns = [
        [extreme] * 4,
        [-extreme] * 4,
        [extreme, -extreme],
        [-extreme, extreme],
        # L = 3/4 x[2n] + 1/4 (x[2n-1] + x[2n+1]) - 1/8 (x[2n-2] + x[2n+2]) at its largest
        [extreme, extreme, -extreme, extreme],
        [-extreme, -extreme, extreme, -extreme],
        [-extreme, extreme, extreme, extreme],
        [extreme, -extreme, -extreme, -extreme],
    ]
    lines = []
    for pattern in patterns:
        for length in POWER_OF_TWO_LENGTHS + [6, 10]:
            values = [pattern[index % len(pattern)] for index in range(length)]
            lines.append(Line(0, values))
    for _ in range(20):
        length = rng.choice(ALL_LENGTHS)
        lines.append(Line(0, [rng.choice((-extreme, extreme)) for _ in range(length)]))
    await send_lines_in_order(bench, lines, 0.0)
    groups = []
    for _ in range(6):
        length = rng.choice(ALL_LENGTHS)
        groups.append(
            [Line(context, [rng.choice((-extreme, extreme)) for _ in range(length)]) for context in range(CONTEXTS)]
        )
    await send_column_groups(bench, groups, 0.0)
    await bench.flush()
    bench.check(lines + [line for group in groups for line in group])
    largest = max(max(abs(entry[2]), abs(entry[3])) for entry in bench.observed)
    assert largest > extreme, "extreme patterns did not reach beyond the input magnitude"


@unit_test(max_cycles=20_000)
async def lift_closed_context_sample(dut):
    """A sample without the first-of-line flag into a context whose line is
    closed (never opened since reset, or past its last sample) produces no
    output and leaves the other contexts' lines exact: column-pass order with
    the closed context's slot taken by such samples, and all four contexts
    closed between groups. A first-of-line sample then opens the context anew."""
    rng = random.Random(109)
    bench = LiftBench(dut, rng)
    await bench.start()
    stray_cycles = []

    async def send_stray(context):
        # The last-of-line flag is left random: outside a line it means nothing.
        value = random_line_values(rng, bench.widths, 1)[0]
        stray_cycles.append(bench.cycle)
        await bench.step((context, False, bool(rng.randrange(2)), value))

    # Never opened since reset: every context, in and out of order.
    for context in (0, 1, 2, 3, 3, 2, 1, 0, 2, 0, 3, 1):
        await send_stray(context)
    lines = []
    lengths = [4, 6, 8, 10, 16, 4, 12, 8, 6]
    for group_index, length in enumerate(lengths):
        # Context 3 first, never opened; then each context just after its line closed.
        closed = CONTEXTS - 1 - group_index % CONTEXTS
        group = {
            context: Line(context, random_line_values(rng, bench.widths, length))
            for context in range(CONTEXTS)
            if context != closed
        }
        for index in range(length):
            for context in range(CONTEXTS):
                while rng.random() < 0.15:
                    await bench.bubble()
                if context == closed:
                    await send_stray(context)
                else:
                    await bench.send_sample(group[context], index)
        lines += group.values()
        # Between groups every context is closed.
        for context in rng.sample(range(CONTEXTS), CONTEXTS):
            await send_stray(context)
    # Every context reopened by a first-of-line sample after the strays.
    final_group = make_column_groups(rng, bench.widths, [8])
    await send_column_groups(bench, final_group, 0.0)
    lines += final_group[0]
    await bench.flush()
    caused = [entry for entry in bench.observed if entry[0] - LIFT_LAT in stray_cycles]
    assert not caused, f"output pairs {LIFT_LAT} cycles after samples outside a line: {caused[:5]}"
    bench.check(lines)


CASES = [
    "lift_worked_example",
    "lift_one_context_back_to_back",
    "lift_other_context_back_to_back",
    "lift_one_context_with_bubbles",
    "lift_four_contexts_column_order",
    "lift_four_contexts_with_bubbles",
    "lift_random_context_mix",
    "lift_restart_mid_line",
    "lift_extreme_values",
    "lift_closed_context_sample",
]
check_unique_suffixes(CASES)
SOURCES = rtl_sources("arbor_dwt/arbor_dwt_lift.v", "arbor_dwt/chk/arbor_dwt_lift_chk.sv")


@pytest.mark.parametrize("parameters", [DEFAULT_PARAMETERS, WIDE_PARAMETERS], ids=["pix8", "pix12"])
@pytest.mark.parametrize("testcase", CASES)
def test_lift(testcase, parameters):
    seed = 1 + CASES.index(testcase)
    run_unit_case("lift", "arbor_dwt_lift", SOURCES, parameters, "arbor_dwt.unit.test_lift", testcase, seed)
