"""Unit tests of the output unit arbor_dwt_out, with the bench playing the
sequencer (beat tags, engine data, markers, credits counted from out_pop)
and the DMA consumer (coef_ready): order, lane masking, marker format,
the done pulses, no loss under backpressure, one beat per clock, and the
output register's timing cycle by cycle (latency, credits, no bubble).
"""

import random
from collections import deque

import pytest
from cocotb.triggers import FallingEdge, Timer

from arbor_dwt.model.dwt_model import (
    BAND_HH,
    BAND_HL,
    BAND_LH,
    BAND_LL,
    LANES_ALL,
    LANES_GRAY,
    TileConfig,
    abort_marker,
    emission_order,
)
from arbor_dwt.unit.bench import (
    DEFAULT_PARAMETERS,
    WIDE_PARAMETERS,
    check_unique_suffixes,
    pack_signed,
    rtl_sources,
    run_unit_case,
    start_clock_and_reset,
    unit_test,
    unit_widths,
)

# The credit pool the FIFO and the output register share, and the most beats
# the FIFO itself then holds (the specification, section Flow control and
# credits).
OUT_CREDITS = 32
FIFO_MOST = OUT_CREDITS - 1
# The credits a read that creates beats needs (the last word of a row at the
# last level completes two pairs of two beats).
BEATS_PER_READ_MAX = 4
# Cycles from the cycle a beat's tags are presented to the first cycle it can
# be on the port: input register, FIFO, output register.
PORT_LATENCY = 3
BEAT_TAGS = ("seq_beat_band_lo", "seq_beat_band_hi", "seq_beat_level", "seq_beat_row", "seq_beat_col")
IDLE_INPUTS = {
    "seq_beat_lo_valid": 0,
    "seq_beat_hi_valid": 0,
    "seq_beat_band_lo": 0,
    "seq_beat_band_hi": 0,
    "seq_beat_level": 0,
    "seq_beat_row": 0,
    "seq_beat_col": 0,
    "seq_beat_last": 0,
    "seq_beat_lanes": LANES_ALL,
    "seq_mark": 0,
    "lift_lo": 0,
    "lift_hi": 0,
    "coef_ready": 0,
}


class EngineOutput:
    """What the sequencer and the engines present in one cycle: up to two beats
    (lo, hi) sharing level, row and column, or an abort marker."""

    def __init__(self, level=0, row=0, col=0, band_lo=None, band_hi=None, last=0, lanes=LANES_ALL, mark=False):
        self.level = level
        self.row = row
        self.col = col
        self.band_lo = band_lo
        self.band_hi = band_hi
        self.last = last
        self.lanes = lanes
        self.mark = mark
        self.data_lo = None
        self.data_hi = None
        # Place in its row of a row pass (tile_outputs): pair n of row_pairs.
        self.pair = None
        self.row_pairs = None

    @property
    def beats(self):
        if self.mark:
            return 1
        return (self.band_lo is not None) + (self.band_hi is not None)


def tile_outputs(width, height, levels, lanes):
    """Engine outputs of a tile's row passes, in the specification's emission
    order (sections Port schedule and Emission order): level by level, level
    row by level row, one output per pair n of the row, tagged with subband
    row m = i >> 1 and column n. An even row below the last level gives HL
    alone, on hi (its LL is written back, no lo beat); an even row at the
    last level gives LL on lo and HL on hi; an odd row LH on lo and HH on hi.
    The column passes make no beat. The final HH carries the tile's last flag."""
    outputs = []
    for level in range(1, levels + 1):
        level_width = width >> (level - 1)
        level_height = height >> (level - 1)
        for level_row in range(level_height):
            for pair in range(level_width // 2):
                if level_row % 2 == 0:
                    band_lo = BAND_LL if level == levels else None
                    band_hi = BAND_HL
                else:
                    band_lo, band_hi = BAND_LH, BAND_HH
                output = EngineOutput(level, level_row >> 1, pair, band_lo, band_hi, 0, lanes)
                output.pair = pair
                output.row_pairs = level_width // 2
                outputs.append(output)
    outputs[-1].last = 1
    # The pairing agrees with the model's emission order.
    order = []
    for output in outputs:
        for band in (output.band_lo, output.band_hi):
            if band is not None:
                order.append((output.level, band, output.row, output.col))
    config = TileConfig(width, height, levels, rct=lanes == LANES_ALL, gray=lanes == LANES_GRAY)
    assert order == [tuple(int(value) for value in entry) for entry in emission_order(config)]
    assert len(order) == width * height
    return outputs


class PortTimingModel:
    """The three registers of the output unit as the specification times them
    (section Flow control and credits, and the timing table of section Unit
    interfaces, arbor_dwt_out): beats presented in cycle t are in the input
    register in t+1 and in the FIFO in t+2; the output register is loaded at
    every rising edge on which the FIFO holds a beat and the register is
    empty or transfers its beat, and at no other time; coef_valid is its
    valid flop. From the bench's stimulus alone it gives coef_valid and the
    payload of every cycle."""

    def __init__(self):
        self.input = []
        self.fifo = deque()
        self.output = None
        self.fifo_most = 0

    def check(self, cycle, valid, payload):
        expected_valid = int(self.output is not None)
        assert valid == expected_valid, (
            f"cycle {cycle}: coef_valid {valid}, the output register timing gives {expected_valid} "
            f"(input register {len(self.input)} beats, FIFO {len(self.fifo)})"
        )
        if valid:
            assert payload == self.output, f"cycle {cycle}: payload {payload}, the output register holds {self.output}"

    def edge(self, transfer, presented):
        """The rising edge that ends the cycle: transfer, register load, FIFO write."""
        if transfer:
            self.output = None
        if self.fifo and self.output is None:
            self.output = self.fifo.popleft()
        self.fifo.extend(self.input)
        self.input = list(presented)
        self.fifo_most = max(self.fifo_most, len(self.fifo))
        assert len(self.fifo) <= FIFO_MOST, f"bench: {len(self.fifo)} beats in the FIFO, more than the credits allow"


def marker_payload(widths):
    beat = abort_marker()
    data = pack_signed(beat.data, widths.coef_w)
    return (data, beat.lanes, beat.level, beat.band, beat.row, beat.col, beat.last, beat.abort)


class OutBench:
    """Cycle-based bench. At each falling edge it records the stream outputs and
    out_pop, returns credits, drives coef_ready from the consumer policy and,
    when the credits cover it, the next planned engine output."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.widths = unit_widths()
        self.cycle = 0
        self.credits = OUT_CREDITS
        self.plan = deque()  # EngineOutput, or None for a planned bubble
        self.expected = deque()
        self.received = 0
        self.transfer_cycles = []
        self.written = 0
        self.throttled = 0
        self.ready_policy = lambda bench: 1
        self.previous = None
        # Optional checks: the cycle-by-cycle timing of the output register,
        # and outputs unchanged when every input changes inside a cycle.
        self.timing = None
        self.check_no_input_path = False
        self.pops = []
        # (cycle, EngineOutput) of every output or marker presented.
        self.presented_outputs = []
        widths = self.widths
        assert len(dut.lift_lo) == 3 * widths.coef_w
        assert len(dut.coef_data) == 3 * widths.coef_w
        assert len(dut.seq_beat_level) == widths.level_w
        assert len(dut.coef_row) == widths.pos_w and len(dut.coef_col) == widths.pos_w

    async def start(self):
        await start_clock_and_reset(self.dut, IDLE_INPUTS)

    def random_lane_data(self):
        coef_w = self.widths.coef_w
        limit = 1 << (coef_w - 1)
        if self.rng.random() < 0.1:
            return [self.rng.choice((-limit, limit - 1, -1, 0)) for _ in range(3)]
        return [self.rng.randrange(-limit, limit) for _ in range(3)]

    def payload(self, data, lanes, level, band, row, col, last):
        masked = [value if lanes >> lane & 1 else 0 for lane, value in enumerate(data)]
        return (pack_signed(masked, self.widths.coef_w), lanes, level, band, row, col, last, 0)

    def sample(self):
        dut = self.dut
        valid = int(dut.coef_valid.value)
        payload = None
        if valid:
            payload = (
                int(dut.coef_data.value),
                int(dut.coef_lanes.value),
                int(dut.coef_level.value),
                int(dut.coef_band.value),
                int(dut.coef_row.value),
                int(dut.coef_col.value),
                int(dut.coef_last.value),
                int(dut.coef_abort.value),
            )
        return valid, payload

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        valid, payload = self.sample()
        pop = int(dut.out_pop.value)
        tile_done = int(dut.out_tile_done.value)
        abort_done = int(dut.out_abort_done.value)
        # Pulses answer the transfer of the previous cycle.
        previous_transfer = self.previous is not None and self.previous[1]
        previous_payload = self.previous[2] if previous_transfer else None
        assert pop == int(bool(previous_transfer)), (
            f"cycle {self.cycle}: out_pop {pop}, transfer in the cycle before: {bool(previous_transfer)}"
        )
        expected_tile_done = int(bool(previous_transfer) and previous_payload[6] == 1 and previous_payload[7] == 0)
        expected_abort_done = int(bool(previous_transfer) and previous_payload[7] == 1)
        assert tile_done == expected_tile_done, f"cycle {self.cycle}: out_tile_done {tile_done}"
        assert abort_done == expected_abort_done, f"cycle {self.cycle}: out_abort_done {abort_done}"
        # Valid/ready rule on the stream.
        if self.previous is not None and self.previous[0] and not self.previous[1]:
            assert valid == 1, f"cycle {self.cycle}: coef_valid dropped without a transfer"
            assert payload == self.previous[2], f"cycle {self.cycle}: payload changed without a transfer"
        self.credits += pop
        assert self.credits <= OUT_CREDITS, "more credits returned than beats written"
        if pop:
            self.pops.append(self.cycle)
        if self.timing is not None:
            self.timing.check(self.cycle, valid, payload)
        if self.check_no_input_path:
            await self.toggle_inputs(valid, payload, (pop, tile_done, abort_done))
        ready = int(self.ready_policy(self))
        dut.coef_ready.value = ready
        transfer = bool(valid and ready)
        if transfer:
            assert self.expected, f"cycle {self.cycle}: beat {payload} with none expected"
            expected = self.expected.popleft()
            assert payload == expected, (
                f"cycle {self.cycle}, beat {self.received}: expected (data, lanes, level, band, row, col, last, abort) "
                f"= {expected}, got {payload}"
            )
            self.received += 1
            self.transfer_cycles.append(self.cycle)
        self.previous = (valid, transfer, payload)
        presented = self.drive_producer()
        if self.timing is not None:
            self.timing.edge(transfer, presented)

    async def toggle_inputs(self, valid, payload, pulses):
        """Every input to random values inside the cycle: no output may follow
        (no combinational path from an input port to an output port)."""
        dut = self.dut
        for name in IDLE_INPUTS:
            handle = getattr(dut, name)
            handle.value = self.rng.getrandbits(len(handle))
        await Timer(1, unit="ps")
        after = self.sample()
        after_pulses = (int(dut.out_pop.value), int(dut.out_tile_done.value), int(dut.out_abort_done.value))
        assert after == (valid, payload) and after_pulses == pulses, (
            f"cycle {self.cycle}: outputs changed with the inputs inside the cycle: "
            f"{(valid, payload, pulses)} -> {after + (after_pulses,)}"
        )

    def drive_producer(self):
        """Drive this cycle's engine output, if the credits cover it; return the
        payloads it writes, lo before hi."""
        dut = self.dut
        output = None
        presented = []
        if self.plan:
            if self.plan[0] is None:
                self.plan.popleft()
            elif self.plan[0].beats <= self.credits:
                output = self.plan.popleft()
            else:
                self.throttled += 1
        if output is not None:
            self.presented_outputs.append((self.cycle, output))
        coef_w = self.widths.coef_w
        data_lo, data_hi = self.random_lane_data(), self.random_lane_data()
        if output is None or output.mark:
            dut.seq_beat_lo_valid.value = 0
            dut.seq_beat_hi_valid.value = 0
            for name in BEAT_TAGS:
                getattr(dut, name).value = self.rng.getrandbits(len(getattr(dut, name)))
            dut.seq_beat_last.value = self.rng.randrange(2)
            dut.seq_mark.value = int(output is not None)
            if output is not None:
                presented.append(marker_payload(self.widths))
                self.credits -= 1
                self.written += 1
        else:
            dut.seq_mark.value = 0
            dut.seq_beat_lo_valid.value = int(output.band_lo is not None)
            dut.seq_beat_hi_valid.value = int(output.band_hi is not None)
            dut.seq_beat_band_lo.value = output.band_lo if output.band_lo is not None else self.rng.randrange(4)
            dut.seq_beat_band_hi.value = output.band_hi if output.band_hi is not None else self.rng.randrange(4)
            dut.seq_beat_level.value = output.level
            dut.seq_beat_row.value = output.row
            dut.seq_beat_col.value = output.col
            dut.seq_beat_last.value = output.last
            dut.seq_beat_lanes.value = output.lanes
            # The lo beat is written before the hi beat.
            if output.band_lo is not None:
                presented.append(
                    self.payload(data_lo, output.lanes, output.level, output.band_lo, output.row, output.col, 0)
                )
            if output.band_hi is not None:
                presented.append(
                    self.payload(
                        data_hi, output.lanes, output.level, output.band_hi, output.row, output.col, output.last
                    )
                )
            self.credits -= output.beats
            self.written += output.beats
        dut.lift_lo.value = pack_signed(data_lo, coef_w)
        dut.lift_hi.value = pack_signed(data_hi, coef_w)
        self.expected.extend(presented)
        return presented

    async def drain(self, limit):
        """Step until every planned output was written and every beat left."""
        start = self.cycle
        while self.plan or self.expected:
            await self.step()
            assert self.cycle - start < limit, (
                f"stream did not drain in {limit} cycles: {len(self.plan)} planned, {len(self.expected)} in flight"
            )
        # Nothing more comes out.
        for _ in range(10):
            await self.step()
            assert self.previous[0] == 0, f"cycle {self.cycle}: coef_valid with nothing written"
        assert self.credits == OUT_CREDITS, f"{OUT_CREDITS - self.credits} credits never returned"


def plan_tile(bench, width, height, levels, lanes, pacing="row"):
    """Queue a tile's engine outputs. pacing "row": the row-pass rhythm of the
    specification (section Port schedule, one word read every second cycle):
    a pair every second cycle, except that the last word of a row completes
    two pairs on consecutive cycles, then two idle cycles until the next row's
    first pair, so a row of W_k / 2 pairs takes W_k cycles; rows and levels
    back to back (the column passes between levels left out, which only makes
    the stream denser). "dense": one output per cycle; "random": random
    bubbles."""
    outputs = tile_outputs(width, height, levels, lanes)
    for output in outputs:
        if pacing == "random":
            while bench.rng.random() < 0.3:
                bench.plan.append(None)
        bench.plan.append(output)
        if pacing == "row":
            if output.pair == output.row_pairs - 1:
                bench.plan.extend([None] * 2)
            elif output.pair < output.row_pairs - 2:
                bench.plan.append(None)
    return outputs


def plan_partial_tile_and_marker(bench, width, height, levels, lanes, cut):
    """An aborted tile: the beats already in flight, then the marker."""
    outputs = tile_outputs(width, height, levels, lanes)[:cut]
    for output in outputs:
        output.last = 0
        bench.plan.append(output)
    bench.plan.extend([None] * bench.rng.randint(0, 6))
    bench.plan.append(EngineOutput(mark=True))


def random_tile_shape(bench):
    rng = bench.rng
    width = rng.choice((8, 16, 32))
    height = rng.choice((8, 16))
    levels = rng.randint(1, min(bench.widths.levels_max, (min(width, height) >> 2).bit_length()))
    assert (min(width, height) >> levels) >= 2
    return width, height, levels


@unit_test(max_cycles=2_000)
async def out_reset_idle(dut):
    """After reset: no beat, no pulse, with junk on tags and data and ready high."""
    bench = OutBench(dut, random.Random(501))
    await bench.start()
    for _ in range(100):
        await bench.step()
        assert bench.previous[0] == 0, "coef_valid high with nothing written"


@unit_test(max_cycles=50_000)
async def out_order_and_masking(dut):
    """Tiles in RGB and GRAY with the consumer always ready: lo before hi, the
    tags of each beat, lanes outside the mask zero, out_tile_done per tile."""
    bench = OutBench(dut, random.Random(502))
    await bench.start()
    for lanes in (LANES_ALL, LANES_GRAY, LANES_ALL, LANES_GRAY):
        for pacing in ("row", "dense", "random"):
            width, height, levels = random_tile_shape(bench)
            plan_tile(bench, width, height, levels, lanes, pacing)
    total = bench.written + sum(output.beats for output in bench.plan if output is not None)
    await bench.drain(limit=4 * total + 500)
    assert bench.received == total


@unit_test(max_cycles=50_000)
async def out_lo_only_and_hi_only(dut):
    """Outputs with only the lo or only the hi beat valid, mixed with pairs."""
    bench = OutBench(dut, random.Random(503))
    await bench.start()
    rng = bench.rng
    widths = bench.widths
    for index in range(600):
        kind = rng.randrange(3)
        band_lo = rng.randrange(4) if kind in (0, 2) else None
        band_hi = rng.randrange(4) if kind in (1, 2) else None
        output = EngineOutput(
            rng.randint(1, widths.levels_max),
            rng.randrange(1 << widths.pos_w),
            rng.randrange(1 << widths.pos_w),
            band_lo,
            band_hi,
            int(band_hi is not None and rng.random() < 0.05),
            rng.choice((LANES_ALL, LANES_GRAY)),
        )
        bench.plan.append(output)
        if rng.random() < 0.3:
            bench.plan.append(None)
    bench.ready_policy = lambda bench: bench.rng.random() < 0.7
    await bench.drain(limit=10_000)


@unit_test(max_cycles=50_000)
async def out_abort_markers(dut):
    """Markers after partial tiles, alone and back to back: coef_abort = coef_last
    = 1, lane mask zero, every other field zero, out_abort_done on transfer,
    and every beat written before a marker leaves before it."""
    bench = OutBench(dut, random.Random(504))
    await bench.start()
    rng = bench.rng
    for round_index in range(12):
        width, height, levels = random_tile_shape(bench)
        lanes = rng.choice((LANES_ALL, LANES_GRAY))
        choice = round_index % 4
        if choice == 0:
            plan_partial_tile_and_marker(bench, width, height, levels, lanes, rng.randint(1, 40))
        elif choice == 1:
            bench.plan.append(EngineOutput(mark=True))
        elif choice == 2:
            bench.plan.extend([EngineOutput(mark=True), EngineOutput(mark=True), None, EngineOutput(mark=True)])
        else:
            plan_tile(bench, width, height, levels, lanes, "dense")
            bench.plan.append(EngineOutput(mark=True))
    bench.ready_policy = lambda bench: bench.rng.random() < 0.6
    await bench.drain(limit=20_000)


@unit_test(max_cycles=100_000)
async def out_random_backpressure(dut):
    """Random coef_ready at several duty cycles: nothing lost, duplicated or
    reordered, and the credits never let the FIFO overflow."""
    bench = OutBench(dut, random.Random(505))
    await bench.start()
    rng = bench.rng
    for duty in (0.9, 0.5, 0.15, 0.5):
        bench.ready_policy = lambda bench, duty=duty: bench.rng.random() < duty
        for _ in range(3):
            width, height, levels = random_tile_shape(bench)
            lanes = rng.choice((LANES_ALL, LANES_GRAY))
            plan_tile(bench, width, height, levels, lanes, rng.choice(("row", "dense")))
            if rng.random() < 0.5:
                plan_partial_tile_and_marker(bench, width, height, levels, LANES_ALL, rng.randint(1, 20))
        await bench.drain(limit=30_000)


@unit_test(max_cycles=100_000)
async def out_long_backpressure(dut):
    """coef_ready low for long stretches, whole rows and more: the producer
    writes until the OUT_CREDITS credits are used up and stalls, and
    everything leaves in order once ready returns."""
    bench = OutBench(dut, random.Random(506))
    await bench.start()
    state = {"low_until": 0}

    def policy(bench):
        if bench.cycle < state["low_until"]:
            return 0
        return 1

    bench.ready_policy = policy
    for stall in (40, 200, 700, 1500):
        width, height, levels = 32, 16, 2
        plan_tile(bench, width, height, levels, LANES_ALL, "dense")
        state["low_until"] = bench.cycle + stall
        written_before = bench.written
        received_before = bench.received
        while bench.cycle < state["low_until"] - 1:
            await bench.step()
        assert bench.received == received_before, "a beat transferred with coef_ready low"
        written = bench.written - written_before
        next_output = next(output for output in bench.plan if output is not None)
        assert written == OUT_CREDITS - bench.credits and bench.credits < next_output.beats, (
            f"{written} beats written during a {stall}-cycle stall, {bench.credits} credits left: "
            f"the credits must fill the {OUT_CREDITS} places of the FIFO and the output register"
        )
        assert bench.previous[0] == 1, "coef_valid low with a full FIFO"
        await bench.drain(limit=5_000)


@unit_test(max_cycles=50_000)
async def out_sustained_rate(dut):
    """With coef_ready high and the producer writing whenever credits allow, a
    beat leaves on every clock from the first to the last."""
    bench = OutBench(dut, random.Random(507))
    await bench.start()
    for _ in range(2):
        plan_tile(bench, 32, 16, 2, LANES_ALL, "dense")
        plan_tile(bench, 16, 16, 3, LANES_GRAY, "dense")
    total = sum(output.beats for output in bench.plan if output is not None)
    await bench.drain(limit=4 * total)
    first, last = bench.transfer_cycles[0], bench.transfer_cycles[-1]
    assert last - first + 1 == total, (
        f"{total} beats took {last - first + 1} cycles from first to last transfer: not one beat per clock"
    )
    # The producer writes faster than one beat per clock, so it was throttled.
    assert bench.throttled > 0


def row_pass_credit_counts(bench):
    """The sequencer's free credits C in every cycle (section Flow control and
    credits: C' = C + out_pop - take), for outputs the bench presented in the
    row-pass rhythm: out_pop as the unit drove it, and each pair's beats taken
    when the read that creates them is decided. That read is of word n + 1 for
    pair n; the port flops hold its address six cycles before the pair is
    presented (section Port schedule), and the beats are counted from the
    write slot before, seven cycles before the pair, which is never later
    than the specification's take. The last word completes two pairs, so the
    row's last pair, presented one cycle after the pair before it, is counted
    from eight cycles before. Returns {cycle: C}."""
    take = {}
    for cycle, output in bench.presented_outputs:
        assert not output.mark and output.pair is not None, "bench: not a row-pass output"
        lead = 8 if output.pair == output.row_pairs - 1 else 7
        take[cycle - lead] = take.get(cycle - lead, 0) + output.beats
    pops = set(bench.pops)
    counts = {}
    free = OUT_CREDITS
    for cycle in range(min(take), bench.cycle + 1):
        counts[cycle] = free
        free += int(cycle in pops) - take.get(cycle, 0)
    assert free == OUT_CREDITS, f"bench: {OUT_CREDITS - free} credits never returned"
    return counts


@unit_test(max_cycles=50_000)
async def out_row_pass_at_one_beat_per_clock(dut):
    """The row-pass rhythm of the last level, its highest beat rate: every pair
    gives two beats (LL and HL on an even row, LH and HH on an odd one), a
    pair every second cycle and, from the last word of each row, four beats
    within two cycles: W_k beats per W_k cycles. A consumer taking one beat
    per clock keeps up: the credits always cover the outputs, so the pass is
    never held up, and the sequencer's count of free credits, each read's
    beats reserved from the cycle it is decided, never falls below the
    BEATS_PER_READ_MAX = 4 that a read creating beats waits for."""
    bench = OutBench(dut, random.Random(508))
    bench.timing = PortTimingModel()
    await bench.start()
    tiles = ((32, 32, LANES_ALL), (64, 16, LANES_GRAY), (8, 8, LANES_ALL), (32, 32, LANES_ALL))
    for width, height, lanes in tiles:
        plan_tile(bench, width, height, 1, lanes, "row")
    offsets = [index for index, output in enumerate(bench.plan) if output is not None]
    total = sum(output.beats for output in bench.plan if output is not None)
    # The stimulus is the highest rate the row pass produces: as many beats as
    # cycles, and two outputs (four beats) on consecutive cycles once per row.
    assert total == len(bench.plan), f"bench: {total} beats planned over {len(bench.plan)} cycles"
    consecutive = sum(1 for earlier, later in zip(offsets, offsets[1:]) if later - earlier == 1)
    rows = sum(height for _, height, _ in tiles)
    assert consecutive == rows, f"bench: {consecutive} outputs right after the one before, {rows} rows"
    await bench.drain(limit=4 * total)
    assert bench.throttled == 0, f"the producer waited for credits in {bench.throttled} cycles"
    assert bench.received == total
    presented = [cycle for cycle, _ in bench.presented_outputs]
    assert [cycle - presented[0] for cycle in presented] == offsets, "outputs not presented in the row-pass rhythm"
    counts = row_pass_credit_counts(bench)
    lowest = min(counts.values())
    assert lowest >= BEATS_PER_READ_MAX, (
        f"free credits fell to {lowest} in cycle {min(counts, key=counts.get)}: a read creating beats "
        f"would wait for credits with the consumer at one beat per clock"
    )
    bench.dut._log.info(f"row pass at one beat per clock: at least {lowest} of {OUT_CREDITS} credits free")


# ---------------------------------------------------------------------------
# The output register: latency, credits, no bubble, timing cycle by cycle
# ---------------------------------------------------------------------------


def single_beat_output(bench, band=BAND_HH):
    """An engine output with the hi beat only: one beat, one credit."""
    widths = bench.widths
    rng = bench.rng
    return EngineOutput(
        rng.randint(1, widths.levels_max),
        rng.randrange(1 << widths.pos_w),
        rng.randrange(1 << widths.pos_w),
        None,
        band,
        0,
        rng.choice((LANES_ALL, LANES_GRAY)),
    )


@unit_test(max_cycles=20_000)
async def out_port_latency(dut):
    """A beat presented to the empty unit in cycle t is on the port in cycle
    t + 3 (input register, FIFO, output register), the hi beat of a pair in
    t + 4; out_pop and the done pulses follow each transfer by one cycle; a
    marker takes the same path. With coef_ready low at its arrival the beat
    waits on the port, valid, until ready rises. Every cycle against the
    timing model."""
    bench = OutBench(dut, random.Random(509))
    bench.timing = PortTimingModel()
    await bench.start()
    rng = bench.rng
    widths = bench.widths
    state = {"low_until": 0}
    bench.ready_policy = lambda bench: int(bench.cycle >= state["low_until"])
    shapes = ["pair", "lo only", "hi only", "marker", "final pair", "final hi"]
    for round_index in range(60):
        shape = shapes[round_index % len(shapes)]
        level = rng.randint(1, widths.levels_max)
        row, col = rng.randrange(1 << widths.pos_w), rng.randrange(1 << widths.pos_w)
        lanes = rng.choice((LANES_ALL, LANES_GRAY))
        if shape == "marker":
            output = EngineOutput(mark=True)
        elif shape == "lo only":
            output = EngineOutput(level, row, col, BAND_LL, None, 0, lanes)
        elif shape in ("hi only", "final hi"):
            output = EngineOutput(level, row, col, None, BAND_HH, int(shape == "final hi"), lanes)
        else:
            output = EngineOutput(level, row, col, BAND_HL, BAND_HH, int(shape == "final pair"), lanes)
        stall = 0 if round_index < len(shapes) else rng.choice((0, 0, 1, 2, 5, 17))
        bench.plan.append(output)
        transfers_before = len(bench.transfer_cycles)
        pops_before = len(bench.pops)
        await bench.step()
        presented = bench.cycle
        assert not bench.plan, "bench: the output was not presented (credits)"
        first = presented + PORT_LATENCY
        state["low_until"] = first + stall
        await bench.drain(limit=100)
        transfers = bench.transfer_cycles[transfers_before:]
        wanted = [first + stall + index for index in range(output.beats)]
        assert transfers == wanted, (
            f"{shape} presented in cycle {presented}, coef_ready high from cycle {first + stall}: "
            f"transfers in cycles {transfers}, expected {wanted}"
        )
        pops = bench.pops[pops_before:]
        assert pops == [cycle + 1 for cycle in transfers], f"{shape}: out_pop in cycles {pops}, transfers {transfers}"
        for _ in range(rng.randint(0, 3)):
            await bench.step()


@unit_test(max_cycles=20_000)
async def out_credit_pool(dut):
    """coef_ready low: the producer writes exactly OUT_CREDITS beats with the
    credits and the unit holds all of them (31 in the FIFO, one in the output
    register, whose beat owns a credit too), with no credit back; a credit
    returns only in the cycle after a transfer, so each single transfer lets
    exactly one more beat in; then every beat leaves in order, one per clock."""
    bench = OutBench(dut, random.Random(510))
    bench.timing = PortTimingModel()
    await bench.start()
    state = {"high_at": set(), "released": False}
    bench.ready_policy = lambda bench: int(state["released"] or bench.cycle in state["high_at"])
    for _ in range(OUT_CREDITS + 40):
        bench.plan.append(single_beat_output(bench))
    for _ in range(200):
        await bench.step()
    assert bench.written == OUT_CREDITS and bench.credits == 0, (
        f"{bench.written} beats written with coef_ready low, {bench.credits} credits left"
    )
    assert not bench.pops and bench.received == 0, "a credit came back without a transfer"
    assert bench.timing.fifo_most == FIFO_MOST and bench.timing.output is not None
    assert bench.previous[0] == 1, "coef_valid low with every credit held"
    for single in range(1, 9):
        state["high_at"].add(bench.cycle + 1)
        for _ in range(12):
            await bench.step()
        assert bench.received == single and bench.written == OUT_CREDITS + single, (
            f"after {single} single transfers: {bench.received} received, {bench.written} written "
            f"(each transfer returns one credit)"
        )
        assert bench.credits == 0 and bench.previous[0] == 1
    state["released"] = True
    first_cycle = bench.cycle + 1
    received_before = bench.received
    await bench.drain(limit=500)
    left = bench.transfer_cycles[received_before:]
    assert left == list(range(first_cycle, first_cycle + len(left))), (
        f"after the release the {len(left)} beats did not leave one per clock: {left[:8]} ..."
    )


@unit_test(max_cycles=50_000)
async def out_no_bubble_after_stall(dut):
    """Stalls of 1 to 40 cycles with beats queued and a producer writing
    whenever the credits allow: coef_valid and the payload held through each
    stall, and from the first cycle coef_ready is high again a beat transfers
    in every cycle (the register refills in the cycle it is emptied). Every
    cycle against the timing model."""
    bench = OutBench(dut, random.Random(511))
    bench.timing = PortTimingModel()
    await bench.start()
    rng = bench.rng
    schedule = []
    while len(schedule) < 6000:
        schedule += [0] * rng.choice((1, 1, 2, 3, 5, 8, 13, 40)) + [1] * rng.choice((1, 1, 2, 3, 7, 20))
    bench.ready_policy = lambda bench: schedule[bench.cycle] if bench.cycle < len(schedule) else 1
    for _ in range(4):
        plan_tile(bench, 32, 16, 2, rng.choice((LANES_ALL, LANES_GRAY)), "dense")
    ready_cycles = []
    while bench.plan:
        await bench.step()
        if bench.ready_policy(bench) and bench.transfer_cycles:
            ready_cycles.append(bench.cycle)
    last_planned = bench.cycle
    await bench.drain(limit=20_000)
    transferred = set(bench.transfer_cycles)
    missed = [cycle for cycle in ready_cycles if cycle not in transferred and cycle < last_planned]
    assert not missed, f"coef_ready high with beats queued and no transfer in cycles {missed[:10]}"
    assert len(ready_cycles) > 1000, f"bench: only {len(ready_cycles)} ready cycles with beats queued"


@unit_test(max_cycles=100_000)
async def out_timing_random(dut):
    """Random engine outputs (pairs, single beats, markers, bubbles) against a
    random consumer: coef_valid and the payload of every cycle as the timing
    model gives them, and no output that follows an input inside a cycle."""
    bench = OutBench(dut, random.Random(512))
    bench.timing = PortTimingModel()
    bench.check_no_input_path = True
    await bench.start()
    rng = bench.rng
    for duty in (1.0, 0.8, 0.5, 0.2, 0.95):
        bench.ready_policy = lambda bench, duty=duty: bench.rng.random() < duty
        for _ in range(300):
            draw = rng.random()
            if draw < 0.1:
                bench.plan.append(EngineOutput(mark=True))
            elif draw < 0.35:
                bench.plan.append(single_beat_output(bench, rng.randrange(4)))
            elif draw < 0.5:
                bench.plan.append(None)
            else:
                output = single_beat_output(bench)
                output.band_lo = rng.randrange(4)
                output.last = int(rng.random() < 0.05)
                bench.plan.append(output)
        await bench.drain(limit=20_000)


CASES = [
    "out_reset_idle",
    "out_order_and_masking",
    "out_lo_only_and_hi_only",
    "out_abort_markers",
    "out_random_backpressure",
    "out_long_backpressure",
    "out_sustained_rate",
    "out_row_pass_at_one_beat_per_clock",
    "out_port_latency",
    "out_credit_pool",
    "out_no_bubble_after_stall",
    "out_timing_random",
]
check_unique_suffixes(CASES)
SOURCES = rtl_sources("arbor_dwt/arbor_dwt_out.v", "common/chk/arbor_hs_chk.sv", "arbor_dwt/chk/arbor_dwt_out_chk.sv")


@pytest.mark.parametrize("parameters", [DEFAULT_PARAMETERS, WIDE_PARAMETERS], ids=["pix8", "pix12"])
@pytest.mark.parametrize("testcase", CASES)
def test_out(testcase, parameters):
    seed = 1 + CASES.index(testcase)
    run_unit_case("out", "arbor_dwt_out", SOURCES, parameters, "arbor_dwt.unit.test_out", testcase, seed)
