"""Unit tests of the vertical unit arbor_idwt_vlift, with the bench playing the
sequencer and the engines (ROW(1) row pairs in raster order, then the two
flush rows of tokens) and the three state register files (a model of the
common 1R1W wrapper: read data in the cycle after a read, the old word on a
read and write of one word, undefined after a cycle without a read).

Expected pixels are computed here, column by column, from the lifting
equations and the saturation rule of the specification (sections Lifting
equations and Widths and saturation), and cross-checked against the
model's one-dimensional inverse; the timing (VL_LAT, the stages of the
saturation pulses) from section Level 1: row pass and vertical unit.
"""

import random

import numpy as np
from cocotb.triggers import FallingEdge

from arbor_dwt.model.dwt_model import lift53_forward_1d
from arbor_idwt.model.idwt_model import inverse_lifting_1d
from arbor_idwt.unit.bench import (
    pack_signed,
    pytest_entry,
    rtl_sources,
    start_clock_and_reset,
    unit_params,
    unit_test,
)

LANES = 3
# Specification, section Level 1: row pass and vertical unit.
VL_LAT = 8
STEP1_PULSE = 5  # a column's step-1 result at v4, its ivl_sat pulse one cycle later
STEP2_PULSE = 7  # step 2 at v6
VL_RF_DATA_W = 64
INPUTS = (
    "iseq_vl_valid",
    "iseq_vl_flush",
    "iseq_vl_odd",
    "iseq_vl_pair",
    "iseq_pix_valid",
    "iseq_pix_last",
    "iseq_mark",
    "iseq_desc_signed",
    "iseq_desc_rct",
    "iseq_desc_gray",
    "ilift_even",
    "ilift_odd",
    "ilift_sat",
    "vl_rf_rdata",
)
IDLE_INPUTS = dict.fromkeys(INPUTS, 0)
DRAIN_CYCLES = VL_LAT + 6
# Cycles between two inputs of one column at the least: a row of the
# narrowest tile (the unit's hazard rule).
MIN_COLUMN_GAP = 8


# ---------------------------------------------------------------------------
# Expected values, from the specification's equations
# ---------------------------------------------------------------------------


def saturate(value, coef_w):
    low, high = -(1 << (coef_w - 1)), (1 << (coef_w - 1)) - 1
    return min(max(value, low), high), not low <= value <= high


def vertical_column(line, coef_w):
    """Inverse 5/3 of one column y (y[2n] = L[n], y[2n+1] = H[n]) with sat at
    the two points: (x, step1_sat, step2_sat), the flags by result index."""
    length = len(line)
    low, high = line[0::2], line[1::2]
    x = [0] * length
    step1 = [False] * length
    step2 = [False] * length
    for n in range(length // 2):
        left = high[n - 1] if n > 0 else high[0]
        x[2 * n], step1[2 * n] = saturate(low[n] - ((left + high[n] + 2) >> 2), coef_w)
    for n in range(length // 2):
        right = x[2 * n + 2] if 2 * n + 2 < length else x[length - 2]
        x[2 * n + 1], step2[2 * n + 1] = saturate(high[n] + ((x[2 * n] + right) >> 1), coef_w)
    return x, step1, step2


class Tile:
    """One tile's level-1 rows after HOR_SR (per lane an H x W array) and the
    rebuilt samples with the saturations, per lane."""

    def __init__(self, lanes_rows, coef_w, cross_check=True):
        self.rows = [np.asarray(rows, dtype=np.int64) for rows in lanes_rows]
        self.height, self.width = self.rows[0].shape
        self.samples = []
        self.step1 = []
        self.step2 = []
        for rows in self.rows:
            columns = [vertical_column([int(v) for v in rows[:, c]], coef_w) for c in range(self.width)]
            samples = np.array([column[0] for column in columns], dtype=np.int64).T
            self.samples.append(samples)
            self.step1.append(np.array([column[1] for column in columns]).T)
            self.step2.append(np.array([column[2] for column in columns]).T)
            if cross_check:
                reference, _ = inverse_lifting_1d(rows, coef_w, axis=0)
                assert np.array_equal(reference, samples), "the test's column inverse disagrees with the model's"


def exact_tile(rng, params, width, height):
    """Rows a forward column lifting made of samples within half COEF_BOUND:
    nothing saturates."""
    bound = params.coef_bound // 2
    lanes = []
    for _ in range(LANES):
        samples = np.array([[rng.randint(-bound, bound) for _ in range(width)] for _ in range(height)])
        if rng.random() < 0.2:
            samples = np.array([[rng.choice((-bound, bound)) for _ in range(width)] for _ in range(height)])
        rows = np.zeros((height, width), dtype=np.int64)
        for column in range(width):
            low, high = lift53_forward_1d([int(v) for v in samples[:, column]])
            rows[0::2, column] = low
            rows[1::2, column] = high
        lanes.append(rows)
    return Tile(lanes, params.coef_w)


def wild_tile(rng, params, width, height):
    """Rows uniform over the whole COEF_W range: results saturate."""
    lanes = [
        np.array([[rng.randint(params.coef_min, params.coef_max) for _ in range(width)] for _ in range(height)])
        for _ in range(LANES)
    ]
    return Tile(lanes, params.coef_w)


def extreme_tile(rng, params, width, height):
    """Rows of the two bounds only: both steps saturate in both directions."""
    choices = (params.coef_min, params.coef_max)
    lanes = [np.array([[rng.choice(choices) for _ in range(width)] for _ in range(height)]) for _ in range(LANES)]
    return Tile(lanes, params.coef_w)


def schedule(tile, rng, gap_probability, cut=None):
    """The tile's input events in order: (input row, q), rows 0 .. H-1 then the
    flush rows H (A) and H + 1 (B); cut: the number of events kept."""
    events = [(row, q) for row in range(tile.height + 2) for q in range(tile.width // 2)]
    if cut is not None:
        events = events[:cut]
    spaced = []
    for event in events:
        extra = 0
        while rng.random() < gap_probability:
            extra += 1
        spaced.append((event, extra))
    return spaced


# ---------------------------------------------------------------------------
# Bench
# ---------------------------------------------------------------------------


class VliftBench:
    """Cycle-based bench. At each falling edge it puts the state files' read
    data of this cycle on vl_rf_rdata, samples the outputs and the state-file
    ports of this cycle (performing the write and preparing the next read
    data), then drives the inputs of this cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.params = unit_params()
        self.cycle = 0
        words = 1 << self.params.log2_tile
        self.words = [[rng.getrandbits(VL_RF_DATA_W) for _ in range(words)] for _ in range(LANES)]
        self.next_rdata = 0
        self.expected = {}  # cycle -> (last, even lanes, odd lanes)
        self.expected_sat = set()  # (cycle, lane)
        self.sat_seen = set()
        self.history = {}  # cycle -> (mark, signed, rct, gray)
        self.pairs_seen = 0
        self.pairs_expected = 0
        self.errors = []
        assert len(dut.vl_rf_rdata) == LANES * VL_RF_DATA_W, "vl_rf_rdata is not 3 x VL_RF_DATA_W"
        assert len(dut.ivl_even) == self.params.coef_bus_w

    async def start(self):
        await start_clock_and_reset(self.dut, IDLE_INPUTS)

    def _state_files(self):
        dut = self.dut
        ren = int(dut.ivl_rf_ren.value)
        wen = int(dut.ivl_rf_wen.value)
        if ren:
            address = int(dut.ivl_rf_raddr.value)
            data = 0
            for lane in range(LANES):
                data |= self.words[lane][address] << (lane * VL_RF_DATA_W)
            self.next_rdata = data
        else:
            self.next_rdata = self.rng.getrandbits(LANES * VL_RF_DATA_W)
        if wen:
            address = int(dut.ivl_rf_waddr.value)
            mask = int(dut.ivl_rf_wmask.value)
            wdata = int(dut.ivl_rf_wdata.value)
            for lane in range(LANES):
                lane_data = (wdata >> (lane * VL_RF_DATA_W)) & ((1 << VL_RF_DATA_W) - 1)
                old = self.words[lane][address]
                self.words[lane][address] = (old & ~mask) | (lane_data & mask)

    def _sample(self):
        dut = self.dut
        params = self.params
        cycle = self.cycle
        valid = int(dut.ivl_pix_valid.value)
        want = self.expected.pop(cycle, None)
        if valid:
            self.pairs_seen += 1
            last = int(dut.ivl_pix_last.value)
            even = unpack(int(dut.ivl_even.value), params.coef_w)
            odd = unpack(int(dut.ivl_odd.value), params.coef_w)
            got = (last, tuple(even), tuple(odd))
            if want is None:
                self.errors.append(f"cycle {cycle}: pixel pair {got} with none due")
            elif got != want:
                self.errors.append(f"cycle {cycle}: pixel pair {got}, expected {want}")
        elif want is not None:
            self.errors.append(f"cycle {cycle}: no pixel pair, expected {want}")
        elif int(dut.ivl_pix_last.value):
            self.errors.append(f"cycle {cycle}: ivl_pix_last without ivl_pix_valid")
        sat = int(dut.ivl_sat.value)
        for lane in range(LANES):
            if (sat >> lane) & 1:
                self.sat_seen.add((cycle, lane))
        then = self.history.get(cycle - VL_LAT)
        if then is not None:
            got = (
                int(dut.ivl_mark.value),
                int(dut.ivl_desc_signed.value),
                int(dut.ivl_desc_rct.value),
                int(dut.ivl_desc_gray.value),
            )
            if got != then:
                self.errors.append(f"cycle {cycle}: marker and mode {got}, {VL_LAT} cycles after {then}")

    async def step(self, event=None, tile=None, mark=False, engine_sat=0):
        """Finish the current cycle. event: (input row, q) of tile handed over
        in this cycle (a row pair, or a token in the flush rows)."""
        dut = self.dut
        params = self.params
        coef_w = params.coef_w
        dut.vl_rf_rdata.value = self.next_rdata
        self._sample()
        self._state_files()
        signed, rct, gray = (self.rng.getrandbits(1) for _ in range(3))
        assert not (mark and event is not None and event[0] >= 2), "bench: a marker never meets a pixel pair"
        dut.iseq_mark.value = int(mark)
        dut.iseq_desc_signed.value = signed
        dut.iseq_desc_rct.value = rct
        dut.iseq_desc_gray.value = gray
        self.history[self.cycle] = (int(mark), signed, rct, gray)
        dut.ilift_sat.value = engine_sat
        for lane in range(LANES):
            if (engine_sat >> lane) & 1:
                self.expected_sat.add((self.cycle + 1, lane))
        if event is None:
            dut.iseq_vl_valid.value = 0
            dut.iseq_vl_flush.value = self.rng.getrandbits(1)
            dut.iseq_vl_odd.value = self.rng.getrandbits(1)
            dut.iseq_vl_pair.value = self.rng.getrandbits(params.log2_tile - 1)
            dut.iseq_pix_valid.value = 0
            dut.iseq_pix_last.value = 0
            dut.ilift_even.value = self.rng.getrandbits(params.coef_bus_w)
            dut.ilift_odd.value = self.rng.getrandbits(params.coef_bus_w)
        else:
            self._hand(event, tile, coef_w)
        await FallingEdge(dut.clk)
        self.cycle += 1

    def _hand(self, event, tile, coef_w):
        dut = self.dut
        row, q = event
        flush = row >= tile.height
        pixels = row >= 2
        last = row == tile.height + 1 and q == tile.width // 2 - 1
        dut.iseq_vl_valid.value = 1
        dut.iseq_vl_flush.value = int(flush)
        dut.iseq_vl_odd.value = row % 2
        dut.iseq_vl_pair.value = q
        dut.iseq_pix_valid.value = int(pixels)
        dut.iseq_pix_last.value = int(last)
        if flush:
            # A token carries no engine data.
            dut.ilift_even.value = self.rng.getrandbits(self.params.coef_bus_w)
            dut.ilift_odd.value = self.rng.getrandbits(self.params.coef_bus_w)
        else:
            dut.ilift_even.value = pack_signed([tile.rows[lane][row, 2 * q] for lane in range(LANES)], coef_w)
            dut.ilift_odd.value = pack_signed([tile.rows[lane][row, 2 * q + 1] for lane in range(LANES)], coef_w)
        if pixels:
            out_row = row - 2
            even = tuple(int(tile.samples[lane][out_row, 2 * q]) for lane in range(LANES))
            odd = tuple(int(tile.samples[lane][out_row, 2 * q + 1]) for lane in range(LANES))
            self.expected[self.cycle + VL_LAT] = (int(last), even, odd)
            self.pairs_expected += 1
        # Saturations computed in this input row: step 1 of x[row - 1] in an
        # H row, step 2 of x[row - 2] in an H row from 1 on and in flush B.
        for offset in range(2):
            column = 2 * q + offset
            issue = self.cycle + offset
            for lane in range(LANES):
                if row % 2 == 1 and row < tile.height and tile.step1[lane][row - 1, column]:
                    self.expected_sat.add((issue + STEP1_PULSE, lane))
                if row % 2 == 1 and row >= 3 and tile.step2[lane][row - 2, column]:
                    self.expected_sat.add((issue + STEP2_PULSE, lane))

    async def run_tile(self, tile, gap_probability=0.0, cut=None, marks=False, engine_sat=False):
        """Hand a tile over, pairs two cycles apart plus random gaps."""
        for event, extra in schedule(tile, self.rng, gap_probability, cut):
            for _ in range(extra):
                await self.idle(marks, engine_sat)
            await self.step(event=event, tile=tile, engine_sat=self._engine_sat(engine_sat))
            await self.step(engine_sat=self._engine_sat(engine_sat))

    def _engine_sat(self, enabled):
        return self.rng.getrandbits(LANES) if enabled and self.rng.random() < 0.1 else 0

    async def idle(self, marks=False, engine_sat=False):
        await self.step(mark=marks and self.rng.random() < 0.3, engine_sat=self._engine_sat(engine_sat))

    async def drain(self):
        for _ in range(DRAIN_CYCLES):
            await self.step()

    def check(self, saturation_expected=None):
        assert not self.errors, "; ".join(self.errors[:5])
        assert not self.expected, f"{len(self.expected)} pixel pairs never came out"
        assert self.pairs_seen == self.pairs_expected, f"{self.pairs_seen} pixel pairs for {self.pairs_expected} inputs"
        missing = sorted(self.expected_sat - self.sat_seen)[:5]
        extra = sorted(self.sat_seen - self.expected_sat)[:5]
        assert not missing and not extra, f"ivl_sat (cycle, lane): missing {missing}, unexpected {extra}"
        if saturation_expected is not None:
            assert bool(self.expected_sat) == saturation_expected, f"saturation {'not ' if saturation_expected else ''}reached"


def unpack(word, width):
    values = []
    for lane in range(LANES):
        field = (word >> (lane * width)) & ((1 << width) - 1)
        values.append(field - (1 << width) if field >> (width - 1) else field)
    return values


def legal_sides(params):
    return [1 << bits for bits in range(3, params.log2_tile + 1)]


# ---------------------------------------------------------------------------
# Testcases
# ---------------------------------------------------------------------------


@unit_test(max_cycles=20_000)
async def vlift_smallest_tile(dut):
    """An 8 x 8 tile, pairs back to back: pixel pairs of rows 0 .. 5 two input
    rows behind, rows 6 and 7 from the flush, each VL_LAT after its input."""
    rng = random.Random(1)
    bench = VliftBench(dut, rng)
    await bench.start()
    await bench.run_tile(exact_tile(rng, bench.params, 8, 8))
    await bench.drain()
    bench.check(saturation_expected=False)


@unit_test(max_cycles=400_000)
async def vlift_every_size_back_to_back(dut):
    """Every legal width and height, tiles back to back with no gap between
    one tile's last token and the next tile's first pair: nothing of a tile
    reaches the next."""
    rng = random.Random(2)
    bench = VliftBench(dut, rng)
    await bench.start()
    sides = legal_sides(bench.params)
    for width in sides:
        for height in sides:
            await bench.run_tile(exact_tile(rng, bench.params, width, height))
    await bench.drain()
    bench.check(saturation_expected=False)


@unit_test(max_cycles=200_000)
async def vlift_with_gaps(dut):
    """Pairs and tokens with random gaps (as credit stalls make them), with
    markers and engine saturation pulses in the gaps: the same pixels, each
    VL_LAT after its input; markers, mode and ilift_sat delayed alongside."""
    rng = random.Random(3)
    bench = VliftBench(dut, rng)
    await bench.start()
    for _ in range(6):
        width, height = rng.choice(legal_sides(bench.params)), rng.choice(legal_sides(bench.params))
        await bench.run_tile(exact_tile(rng, bench.params, width, height), gap_probability=0.3, marks=True, engine_sat=True)
        for _ in range(rng.randrange(4)):
            await bench.idle(marks=True, engine_sat=True)
    await bench.drain()
    bench.check()


@unit_test(max_cycles=200_000)
async def vlift_saturation(dut):
    """Rows over the whole COEF_W range and rows of the bounds only: both
    steps saturate, to both bounds, in H rows and in flush row B; results are
    the saturated values and ivl_sat pulses per lane exactly for used results
    (not for the discarded ones of rows 0 and 1)."""
    rng = random.Random(4)
    bench = VliftBench(dut, rng)
    await bench.start()
    for maker in (wild_tile, extreme_tile, wild_tile, extreme_tile):
        width, height = rng.choice(legal_sides(bench.params)), rng.choice(legal_sides(bench.params))
        await bench.run_tile(maker(rng, bench.params, width, height), gap_probability=0.1)
    await bench.drain()
    bench.check(saturation_expected=True)


@unit_test(max_cycles=200_000)
async def vlift_cut_short(dut):
    """A tile cut short (as by an ABORT) in ROW(1) or in its flush: every
    pixel pair of the inputs handed over comes out exact; the next tile,
    of another size, is rebuilt exactly from its own rows only."""
    rng = random.Random(5)
    bench = VliftBench(dut, rng)
    await bench.start()
    for _ in range(8):
        width, height = rng.choice(legal_sides(bench.params)), rng.choice(legal_sides(bench.params))
        cut_tile = wild_tile(rng, bench.params, width, height) if rng.random() < 0.5 else exact_tile(rng, bench.params, width, height)
        events = (height + 2) * width // 2
        await bench.run_tile(cut_tile, gap_probability=0.1, cut=rng.randrange(1, events))
        # A column comes back no sooner than a row of the smallest tile
        # later (after an ABORT the next tile's ROW(1) is a load away).
        for _ in range(MIN_COLUMN_GAP + rng.randrange(3)):
            await bench.idle(marks=True)
        width, height = rng.choice(legal_sides(bench.params)), rng.choice(legal_sides(bench.params))
        await bench.run_tile(exact_tile(rng, bench.params, width, height))
    await bench.drain()
    bench.check()


CASES = [
    "vlift_smallest_tile",
    "vlift_every_size_back_to_back",
    "vlift_with_gaps",
    "vlift_saturation",
    "vlift_cut_short",
]
SOURCES = rtl_sources("arbor_idwt/arbor_idwt_vlift.v", "arbor_idwt/chk/arbor_idwt_vlift_chk.sv")
test_vlift = pytest_entry("vlift", SOURCES, CASES)
