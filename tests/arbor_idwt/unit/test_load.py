"""Unit tests of the load unit arbor_idwt_load, with the bench playing the
sequencer (iseq_ld_start with the descriptor, iseq_ld_abort), the
coefficient source (valid/ready, random gaps) and the bitmap register file
(a Python model of arbor_rf_1r1w, read data in the cycle after a read,
junk otherwise), and recording the bank writes.

Expected values come from the model (load_tile: verdict, writes, addresses)
and the specification's load pipeline: a good beat accepted in cycle t is
written in cycle t + LOAD_LAT (s4) to bank par(c), word addr(r, c), with the
bitmap set of row r, mask 1 << c; its bitmap read is in s1 (t + 2); an error
pulses ild_err with its cause in the failing beat's s4; ild_done follows the
write of beat W x H; coef_ready is high from the cycle after iseq_ld_start
through the accept of the tile's end beat.
"""

import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from arbor_idwt.model import idwt_model as model
from arbor_idwt.model.idwt_model import (
    BAND_HH,
    BAND_HL,
    BAND_LH,
    BAND_LL,
    CAUSES,
    LANES_ALL,
    LOAD_LAT,
    TileConfig,
    abort_marker,
)
from arbor_idwt.unit.bench import (
    pack_signed,
    pytest_entry,
    rtl_sources,
    start_clock_and_reset,
    unit_params,
    unit_test,
    unpack_coef_data,
)

CAUSE_PORTS = {
    model.CAUSE_DUP: "ild_dup_err",
    model.CAUSE_TAG: "ild_tag_err",
    model.CAUSE_LANE: "ild_lane_err",
    model.CAUSE_SHORT: "ild_short_err",
    model.CAUSE_LONG: "ild_long_err",
    model.CAUSE_MARK: "ild_mark_err",
}
EVENT_PORTS = ["ild_done", "ild_err", "ild_abort_taken", "ild_discard_done"] + [CAUSE_PORTS[cause] for cause in CAUSES]
IDLE_INPUTS = {
    "coef_valid": 0,
    "coef_data": 0,
    "coef_lanes": 0,
    "coef_level": 0,
    "coef_band": 0,
    "coef_row": 0,
    "coef_col": 0,
    "coef_last": 0,
    "coef_abort": 0,
    "iseq_ld_start": 0,
    "iseq_ld_abort": 0,
    "iseq_desc_log2w": 0,
    "iseq_desc_log2h": 0,
    "iseq_desc_levels": 0,
    "iseq_desc_gray": 0,
    "rf_rdata": 0,
}
# ild_done: the cycle after the write of beat W x H.
DONE_LAT = LOAD_LAT + 1
# Bitmap read in s1.
RF_READ_LAT = 2
# Cycles after a tile's end event by which the bench looks at ild_clr_busy
# (the sequencer passes through at least MARK or the passes first), and the
# slack it allows beyond one row per cycle for the clear to end.
CLEAR_LOOK = 3
CLEAR_SLACK = 4


def log2(value):
    return value.bit_length() - 1


@dataclass
class TilePlan:
    """One tile the bench loads: its active set, the beats the source offers
    after iseq_ld_start (through the tile's end), how often the source
    leaves a gap, and an optional ABORT: (beat index, cycles after that
    beat's accept) or ("start", cycles after iseq_ld_start)."""

    cfg: TileConfig
    beats: list
    gap: float = 0.0
    abort: object = None
    early_next: bool = False
    start_cycle: int = None
    accept_cycles: list = field(default_factory=list)
    abort_cycle: int = None


class RegisterFileModel:
    """arbor_rf_1r1w as the specification describes it: a read returns the old
    word in the next cycle; a masked write takes effect at the edge; after a
    cycle without a read the data are junk."""

    def __init__(self, rng, depth, width):
        self.rng = rng
        self.width = width
        self.rows = [rng.getrandbits(width) for _ in range(depth)]
        self.next_data = None

    def data_for_this_cycle(self):
        data = self.next_data
        self.next_data = None
        return self.rng.getrandbits(self.width) if data is None else data

    def edge(self, ren, raddr, wen, waddr, wdata, wmask):
        if ren:
            self.next_data = self.rows[raddr]
        if wen:
            self.rows[waddr] = (self.rows[waddr] & ~wmask) | (wdata & wmask)


class LoadBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.params = unit_params()
        params = self.params
        self.rf = RegisterFileModel(rng, params.max_tile, params.rf_data_w)
        self.all_ones = (1 << params.rf_data_w) - 1
        self.cycle = 0
        self.offered = None  # (plan, index) of the beat on the port
        self.clear_reset()
        assert len(dut.coef_data) == params.coef_bus_w
        assert len(dut.ild_mem_addr) == 2 * params.bank_addr_w
        assert len(dut.ild_mem_wdata) == 2 * params.coef_bus_w
        assert len(dut.rf_rdata) == params.rf_data_w and len(dut.ild_rf_raddr) == params.rf_addr_w

    def clear_reset(self):
        """Forget everything recorded (after a reset)."""
        self.writes = []
        self.rf_sets = []
        self.rf_clears = []
        self.rf_reads = set()
        self.ready = []
        self.clr_busy = []
        self.events = {name: [] for name in EVENT_PORTS}
        self.ce_without_we = []

    async def start(self):
        """Reset. The unit may act on the first rising edge after release,
        one cycle before start_clock_and_reset returns: a watcher records
        that first cycle (cycle 0) as it begins, and step() goes on from
        cycle 1."""
        self.clear_reset()
        self.cycle = 0
        watcher = cocotb.start_soon(self.first_cycle())
        await start_clock_and_reset(self.dut, IDLE_INPUTS)
        assert watcher.done(), "reset release not seen"
        self.cycle = 1

    async def first_cycle(self):
        await RisingEdge(self.dut.rst_n)
        self.dut.rf_rdata.value = self.rf.data_for_this_cycle()
        self.sample()

    # -- one cycle ---------------------------------------------------------

    def sample(self):
        dut = self.dut
        params = self.params
        cycle = self.cycle
        self.ready.append(int(dut.coef_ready.value))
        self.clr_busy.append(int(dut.ild_clr_busy.value))
        for name in EVENT_PORTS:
            if int(getattr(dut, name).value):
                self.events[name].append(cycle)
        ce = int(dut.ild_mem_ce.value)
        we = int(dut.ild_mem_we.value)
        addr = int(dut.ild_mem_addr.value)
        wdata = int(dut.ild_mem_wdata.value)
        if ce != we:
            self.ce_without_we.append((cycle, ce, we))
        for bank in range(2):
            if (ce >> bank) & 1:
                word = (addr >> (bank * params.bank_addr_w)) & ((1 << params.bank_addr_w) - 1)
                lanes = unpack_coef_data(wdata >> (bank * params.coef_bus_w), params.coef_w)
                self.writes.append((cycle, bank, word, lanes))
        ren = int(dut.ild_rf_ren.value)
        raddr = int(dut.ild_rf_raddr.value)
        wen = int(dut.ild_rf_wen.value)
        waddr = int(dut.ild_rf_waddr.value)
        rf_wdata = int(dut.ild_rf_wdata.value)
        wmask = int(dut.ild_rf_wmask.value)
        if ren:
            self.rf_reads.add((cycle, raddr))
        if wen:
            if rf_wdata == 0 and wmask == self.all_ones:
                self.rf_clears.append((cycle, waddr))
            else:
                self.rf_sets.append((cycle, waddr, rf_wdata, wmask))
        # The register file answers in the next cycle.
        self.rf.edge(ren, raddr, wen, waddr, rf_wdata, wmask)

    def drive_beat(self, beat):
        dut = self.dut
        dut.coef_valid.value = 1
        dut.coef_data.value = pack_signed(beat.data, self.params.coef_w)
        dut.coef_lanes.value = beat.lanes
        dut.coef_level.value = beat.level
        dut.coef_band.value = beat.band
        dut.coef_row.value = beat.row
        dut.coef_col.value = beat.col
        dut.coef_last.value = beat.last
        dut.coef_abort.value = beat.abort

    def drive_idle_beat(self):
        dut = self.dut
        dut.coef_valid.value = 0
        dut.coef_data.value = self.rng.getrandbits(self.params.coef_bus_w)
        dut.coef_lanes.value = self.rng.getrandbits(3)
        dut.coef_level.value = self.rng.getrandbits(self.params.level_w)
        dut.coef_band.value = self.rng.getrandbits(2)
        dut.coef_row.value = self.rng.getrandbits(self.params.pos_w)
        dut.coef_col.value = self.rng.getrandbits(self.params.pos_w)
        dut.coef_last.value = self.rng.getrandbits(1)
        dut.coef_abort.value = self.rng.getrandbits(1)

    async def step(self, start=None, abort=False, source=None):
        """Finish the current cycle. start: a plan to pulse iseq_ld_start for
        (descriptor driven with it and held); abort: pulse iseq_ld_abort;
        source: the plan whose beats the source offers (or None)."""
        dut = self.dut
        # The answer to the previous cycle's read, before this cycle's read.
        dut.rf_rdata.value = self.rf.data_for_this_cycle()
        self.sample()
        dut.iseq_ld_start.value = int(start is not None)
        if start is not None:
            cfg = start.cfg
            dut.iseq_desc_log2w.value = log2(cfg.width)
            dut.iseq_desc_log2h.value = log2(cfg.height)
            dut.iseq_desc_levels.value = cfg.levels
            dut.iseq_desc_gray.value = int(cfg.gray)
            start.start_cycle = self.cycle
        dut.iseq_ld_abort.value = int(abort)
        # The source: a beat stays on the port until it transfers.
        if self.offered is None and source is not None:
            plan = source
            index = len(plan.accept_cycles)
            if index < len(plan.beats) and self.rng.random() >= plan.gap:
                self.offered = (plan, index)
        if self.offered is not None:
            plan, index = self.offered
            self.drive_beat(plan.beats[index])
            if self.ready[-1]:
                plan.accept_cycles.append(self.cycle)
                self.offered = None
        else:
            self.drive_idle_beat()
        await FallingEdge(dut.clk)
        self.cycle += 1

    # -- tiles -------------------------------------------------------------

    def expected(self, plan):
        """End event, writes and discard of one plan, from the model and the
        pipeline timing."""
        load, rest = model.load_tile(plan.beats, plan.cfg, self.params)
        assert rest == [] and load.ended, "a plan holds exactly one tile through its end beat"
        cycles = plan.accept_cycles
        assert len(cycles) == len(load.beats)
        end_accept = cycles[-1]
        if load.cause is not None:
            event, event_cycle = "ild_err", cycles[load.error_index] + LOAD_LAT
        else:
            event, event_cycle = "ild_done", cycles[-1] + DONE_LAT
        writes = list(load.writes)
        cause = load.cause
        if plan.abort_cycle is not None and len([c for c in cycles if c < plan.abort_cycle]) > 0 and plan.abort_cycle < event_cycle:
            event, event_cycle = "ild_abort_taken", plan.abort_cycle + 1
            writes = [write for write in writes if cycles[write.index] + LOAD_LAT <= plan.abort_cycle]
            cause = None
        discard = None
        if event != "ild_done":
            discard = max(event_cycle, end_accept + 1)
        return dict(event=event, cycle=event_cycle, cause=cause, writes=writes, discard=discard, load=load)

    async def run(self, plans, idle_between=(0, 3)):
        """Load every plan in turn, as the sequencer would: iseq_ld_start once
        the previous tile's end event (and discard) are over and the bitmap
        clear is done."""
        for number, plan in enumerate(plans):
            # Wait for the clear (after reset or the previous tile).
            while len(self.clr_busy) < 2 or self.clr_busy[-1] or self.clr_busy[-2]:
                await self.step(source=self.early_source(plans, number))
            for _ in range(self.rng.randint(*idle_between)):
                await self.step(source=self.early_source(plans, number))
            await self.step(start=plan, source=self.early_source(plans, number))
            await self.feed(plan)
            outcome = self.expected(plan)
            finish = max(outcome["cycle"], outcome["discard"] or 0) + CLEAR_LOOK
            while self.cycle <= finish:
                await self.step()
            self.check_clear_started(outcome)
        # The last tile's clear.
        deadline = self.cycle + plans[-1].cfg.height + CLEAR_SLACK
        while self.clr_busy[-1] and self.cycle <= deadline:
            await self.step()
        for _ in range(4):
            await self.step()

    def early_source(self, plans, number):
        """Offer the next tile's first beat while coef_ready is low, if asked."""
        if number < len(plans) and plans[number].early_next and not plans[number].accept_cycles:
            return plans[number]
        return None

    async def feed(self, plan):
        """Offer the plan's beats until its end beat is accepted, pulsing
        ABORT as planned."""
        while len(plan.accept_cycles) < len(plan.beats):
            abort = False
            if plan.abort is not None and plan.abort_cycle is None:
                anchor, delay = plan.abort
                if anchor == "start":
                    if self.cycle == plan.start_cycle + delay:
                        abort = True
                elif len(plan.accept_cycles) > anchor and self.cycle == plan.accept_cycles[anchor] + delay:
                    abort = True
            if abort:
                plan.abort_cycle = self.cycle
            hold_source = plan.abort is not None and plan.abort[0] == "start" and plan.abort_cycle is None
            await self.step(abort=abort, source=None if hold_source else plan)
            if len(plan.accept_cycles) == len(plan.beats) and plan.abort is not None and plan.abort_cycle is None:
                # An abort scheduled after the end beat (ignored by the load).
                anchor, delay = plan.abort
                target = plan.accept_cycles[anchor] + delay
                while self.cycle < target:
                    await self.step()
                plan.abort_cycle = self.cycle
                await self.step(abort=True)

    def check_clear_started(self, outcome):
        """The clear that follows a tile's end event holds ild_clr_busy high
        (it lasts H >= 8 cycles, so it is running two cycles after the event;
        check() looks at the rows it clears and when it ends)."""
        event_cycle = outcome["cycle"]
        seen = {name: [c for c in cycles if c >= event_cycle - 200] for name, cycles in self.events.items()}
        assert self.clr_busy[event_cycle + 2], (
            f"ild_clr_busy low two cycles after the expected end event {outcome['event']} at {event_cycle}; "
            f"recent events: {seen}; ild_clr_busy from the event: {self.clr_busy[event_cycle : event_cycle + 12]}"
        )

    async def wait_clear_and_check(self, height, deadline):
        while self.clr_busy[-1] if self.clr_busy else True:
            assert self.cycle <= deadline, "the bitmap clear did not end in time"
            await self.step()
        for row in range(height):
            assert self.rf.rows[row] == 0, f"bitmap row {row} not cleared: {self.rf.rows[row]:#x}"

    # -- checks ------------------------------------------------------------

    def check(self, plans):
        params = self.params
        assert not self.ce_without_we, f"the load read a bank (ce without we): {self.ce_without_we[:4]}"
        expected_writes = []
        expected_sets = []
        expected_events = {name: [] for name in EVENT_PORTS}
        expected_ready = [0] * len(self.ready)
        for plan in plans:
            outcome = self.expected(plan)
            cycles = plan.accept_cycles
            for write in outcome["writes"]:
                cycle = cycles[write.index] + LOAD_LAT
                expected_writes.append((cycle, write.bank, write.word, write.data))
                expected_sets.append((cycle, write.r, self.all_ones, 1 << write.c))
                assert (cycles[write.index] + RF_READ_LAT, write.r) in self.rf_reads, (
                    f"no bitmap read of row {write.r} in s1 of the beat accepted at {cycles[write.index]}"
                )
            expected_events[outcome["event"]].append(outcome["cycle"])
            if outcome["cause"] is not None:
                expected_events[CAUSE_PORTS[outcome["cause"]]].append(outcome["cycle"])
            if outcome["discard"] is not None:
                expected_events["ild_discard_done"].append(outcome["discard"])
            for cycle in range(plan.start_cycle + 1, cycles[-1] + 1):
                expected_ready[cycle] = 1
            # The clear: rows 0 .. H-1 zero once ild_clr_busy falls again.
            event = outcome["cycle"]
            fall = next((c for c in range(event + 2, len(self.clr_busy)) if not self.clr_busy[c]), None)
            assert fall is not None and fall <= event + plan.cfg.height + CLEAR_SLACK, (
                f"bitmap clear of {plan.cfg.height} rows after the end event at {event} ends at {fall}"
            )
            cleared = {row for cycle, row in self.rf_clears if event <= cycle < fall}
            assert set(range(plan.cfg.height)) <= cleared, f"clear after cycle {event} missed rows {sorted(set(range(plan.cfg.height)) - cleared)}"
        assert sorted(self.writes) == sorted(expected_writes), self.diff("bank writes (cycle, bank, word, lanes)", self.writes, expected_writes)
        assert sorted(self.rf_sets) == sorted(expected_sets), self.diff("bitmap sets (cycle, row, data, mask)", self.rf_sets, expected_sets)
        for name in EVENT_PORTS:
            assert self.events[name] == sorted(expected_events[name]), f"{name} pulses at {self.events[name]}, expected {sorted(expected_events[name])}"
        mismatch = [cycle for cycle, (got, want) in enumerate(zip(self.ready, expected_ready)) if got != want]
        assert not mismatch, f"coef_ready differs from the specification in cycles {mismatch[:8]} (got {[self.ready[c] for c in mismatch[:8]]})"

    @staticmethod
    def diff(what, got, want):
        got_set, want_set = set(got), set(want)
        return f"{what}: unexpected {sorted(got_set - want_set)[:4]}, missing {sorted(want_set - got_set)[:4]}, counts {len(got)} vs {len(want)}"


def tile(cfg, rng, order=model.ORDER_RANDOM, params=None):
    """A good tile's beats: random coefficients inside COEF_W, in an order."""
    params = params or unit_params()
    lanes = model.random_coefficient_tiles(cfg, params, rng.randrange(1 << 30))
    if cfg.gray:
        # Lanes 1 and 2 of GRAY beats carry junk: the load must write zeros.
        junk = model.random_coefficient_tiles(TileConfig(cfg.width, cfg.height, cfg.levels), params, rng.randrange(1 << 30))
        lanes = [lanes[0], junk[1], junk[2]]
        beats = model.beats_from_tiles(lanes, TileConfig(cfg.width, cfg.height, cfg.levels, rct=False), order, rng.randrange(1 << 30))
        return [beat._replace(lanes=model.LANES_GRAY) for beat in beats]
    return model.beats_from_tiles(lanes, cfg, order, rng.randrange(1 << 30))


def cfg_of(width, height, levels, gray=False):
    return TileConfig(width, height, levels, rct=not gray, gray=gray)


def assert_one_beat_per_clock(bench):
    """With the source never leaving a gap, a tile's beats transfer on
    consecutive cycles."""
    for plan in bench.plans:
        if plan.gap == 0.0 and plan.abort is None:
            cycles = plan.accept_cycles
            assert cycles == list(range(cycles[0], cycles[0] + len(cycles))), "the load did not take one beat per clock"


async def run_and_check(dut, seed, plans_factory):
    rng = random.Random(seed)
    bench = LoadBench(dut, rng)
    await bench.start()
    # Reset release: the clear covers every row of the junk-filled bitmap.
    await bench.step()
    assert bench.clr_busy[-1] == 1, "ild_clr_busy low right after reset release"
    assert bench.ready[-1] == 0, "coef_ready high before any iseq_ld_start"
    await bench.wait_clear_and_check(bench.params.max_tile, bench.params.max_tile + CLEAR_SLACK + 2)
    plans = plans_factory(rng, bench.params)
    bench.plans = plans
    await bench.run(plans)
    bench.check(plans)
    return bench


@unit_test(max_cycles=60_000)
async def load_good_tiles(dut):
    """Good tiles of several sizes, levels and modes in the three beat orders,
    one beat per clock: every beat written to its bank and word, ild_done,
    the bitmap cleared between tiles so the same positions come again."""

    def plans(rng, params):
        result = []
        shapes = [(8, 8, 1), (8, 8, 2), (16, 8, 2), (8, 32, 2), (32, 16, 3), (64, 8, 2), (16, 16, 3)]
        for index, (width, height, levels) in enumerate(shapes):
            for order in model.ORDERS:
                cfg = cfg_of(width, height, levels, gray=index % 3 == 2)
                if order == model.ORDER_EMISSION:
                    beats = model.reorder_beats(tile(cfg, rng, model.ORDER_RESOLUTION, params), cfg, order)
                else:
                    beats = tile(cfg, rng, order, params)
                result.append(TilePlan(cfg, beats, early_next=rng.random() < 0.5))
        return result

    bench = await run_and_check(dut, 201, plans)
    assert_one_beat_per_clock(bench)


@unit_test(max_cycles=80_000)
async def load_full_tiles(dut):
    """64 x 64 (MAX_TILE) at one, two and three levels: 4,096 writes each on
    4,096 distinct (bank, word) pairs, every word of both banks; one beat per
    clock (coef_ready never drops inside a tile)."""

    def plans(rng, params):
        return [TilePlan(cfg_of(params.max_tile, params.max_tile, levels), tile(cfg_of(params.max_tile, params.max_tile, levels), rng, model.ORDER_RANDOM, params)) for levels in (1, 2, 3)]

    bench = await run_and_check(dut, 202, plans)
    assert_one_beat_per_clock(bench)
    words = [(bank, word) for _, bank, word, _ in bench.writes]
    assert len(words) == 3 * bench.params.max_tile**2
    assert set(words) == {(bank, word) for bank in (0, 1) for word in range(bench.params.bank_depth)}


@unit_test(max_cycles=60_000)
async def load_with_gaps(dut):
    """The source leaves random gaps (coef_valid low) and offers the next
    tile's first beat while coef_ready is low."""

    def plans(rng, params):
        result = []
        for width, height, levels in [(8, 8, 2), (32, 8, 1), (16, 32, 3), (8, 16, 2)]:
            for gap in (0.2, 0.6):
                cfg = cfg_of(width, height, levels, gray=rng.random() < 0.3)
                result.append(TilePlan(cfg, tile(cfg, rng, model.ORDER_RANDOM, params), gap=gap, early_next=True))
        return result

    await run_and_check(dut, 203, plans)


def with_duplicate(beats, index, distance):
    """Beat `index` replaced by a copy (new data) of the beat `distance` before it."""
    original = beats[index - distance]
    return beats[:index] + [original._replace(data=tuple(-value for value in original.data), last=beats[index].last)] + beats[index + 1 :]


@unit_test(max_cycles=60_000)
async def load_duplicates(dut):
    """A position written twice: DUP_ERR at forwarding distances 1, 2, 3, 4
    (back to back, the bitmap write of the first not yet visible) and far,
    then the rest of the tile dropped through coef_last; the next good tile
    with the same positions is not a duplicate."""

    def plans(rng, params):
        result = []
        cfg = cfg_of(16, 8, 2)
        for distance in (1, 2, 3, 4, 5, 6, 9, 40):
            beats = with_duplicate(tile(cfg, rng, model.ORDER_RANDOM, params), 50, distance)
            result.append(TilePlan(cfg, beats))
            result.append(TilePlan(cfg, tile(cfg, rng, model.ORDER_RANDOM, params)))
        # A duplicate with gaps, a duplicate as beat W x H with coef_last, and
        # a duplicate of the very first beat as the second.
        result.append(TilePlan(cfg, with_duplicate(tile(cfg, rng, model.ORDER_RANDOM, params), 70, 2), gap=0.5))
        result.append(TilePlan(cfg, with_duplicate(tile(cfg, rng, model.ORDER_RANDOM, params), 127, 3)))
        result.append(TilePlan(cfg, with_duplicate(tile(cfg, rng, model.ORDER_RANDOM, params), 1, 1)))
        gray = cfg_of(8, 8, 1, gray=True)
        result.append(TilePlan(gray, with_duplicate(tile(gray, rng, model.ORDER_RESOLUTION, params), 63, 1)))
        result.append(TilePlan(gray, tile(gray, rng, model.ORDER_RESOLUTION, params)))
        return result

    bench = await run_and_check(dut, 204, plans)
    assert len(bench.events["ild_dup_err"]) == 12


TAG_CHANGES = [
    dict(level=0),
    dict(level=3),  # above L = 2
    dict(level=1, band=BAND_LL),
    dict(level=2, band=BAND_HH, row=4),  # H >> 2 = 4 rows at level 2 of 32 x 16
    dict(level=2, band=BAND_HL, col=8),
    dict(level=1, band=BAND_LH, row=8),
    dict(level=1, band=BAND_HH, col=16),
    dict(level=2, band=BAND_LL, row=31, col=31),
]


@unit_test(max_cycles=60_000)
async def load_tag_and_lane_errors(dut):
    """Tags outside the active set (level, band, row, column: the zero tests
    against the tile's sides) and lane masks of the wrong mode: the cause,
    the discard through coef_last (junk beats there are not checked) and the
    next tile."""

    def plans(rng, params):
        result = []
        cfg = cfg_of(32, 16, 2)
        for number, changes in enumerate(TAG_CHANGES):
            beats = tile(cfg, rng, model.ORDER_RANDOM, params)
            index = rng.randrange(1, len(beats) - 1)
            bad = beats[index]._replace(**changes)
            junk = [beat._replace(level=0, lanes=0) for beat in beats[index + 1 : index + 4]]
            tail = junk + beats[index + 4 :]
            result.append(TilePlan(cfg, beats[:index] + [bad] + tail, gap=0.3 * (number % 2)))
        for gray, lanes in ((False, 0b001), (False, 0b110), (False, 0b000), (True, 0b111), (True, 0b011), (True, 0b000)):
            cfg = cfg_of(16, 16, 3, gray=gray)
            beats = tile(cfg, rng, model.ORDER_RANDOM, params)
            index = rng.randrange(0, len(beats) - 1)
            result.append(TilePlan(cfg, beats[:index] + [beats[index]._replace(lanes=lanes)] + beats[index + 1 :]))
        result.append(TilePlan(cfg_of(8, 8, 1), tile(cfg_of(8, 8, 1), rng, model.ORDER_RANDOM, params)))
        return result

    bench = await run_and_check(dut, 205, plans)
    assert len(bench.events["ild_tag_err"]) == len(TAG_CHANGES)
    assert len(bench.events["ild_lane_err"]) == 6


@unit_test(max_cycles=60_000)
async def load_count_and_marker_errors(dut):
    """coef_last before beat W x H (the next beat starts a new tile), beat
    W x H without coef_last (dropped through the next coef_last or marker),
    and incoming abort markers as the first beat, mid-tile and at the end."""

    def plans(rng, params):
        cfg = cfg_of(8, 16, 2)
        result = []
        for index in (0, 1, 5, 126):
            beats = tile(cfg, rng, model.ORDER_RANDOM, params)
            result.append(TilePlan(cfg, beats[:index] + [beats[index]._replace(last=1)]))
            result.append(TilePlan(cfg, tile(cfg, rng, model.ORDER_RANDOM, params)))
        beats = tile(cfg, rng, model.ORDER_RANDOM, params)
        long_tile = beats[:-1] + [beats[-1]._replace(last=0)]
        extra = tile(cfg, rng, model.ORDER_RANDOM, params)[:9]
        result.append(TilePlan(cfg, long_tile + extra[:-1] + [extra[-1]._replace(last=1)]))
        result.append(TilePlan(cfg, long_tile + [abort_marker()]))
        result.append(TilePlan(cfg, long_tile + [beats[0]._replace(last=1)], gap=0.4))
        for index in (0, 1, 64, 127):
            beats = tile(cfg, rng, model.ORDER_RANDOM, params)
            result.append(TilePlan(cfg, beats[:index] + [abort_marker()]))
        # A marker whose other fields are not zero is still a marker.
        result.append(TilePlan(cfg, beats[:3] + [abort_marker()._replace(lanes=LANES_ALL, level=1, band=BAND_HL, last=0)]))
        result.append(TilePlan(cfg, tile(cfg, rng, model.ORDER_RESOLUTION, params)))
        return result

    bench = await run_and_check(dut, 206, plans)
    assert len(bench.events["ild_short_err"]) == 4
    assert len(bench.events["ild_long_err"]) == 3
    assert len(bench.events["ild_mark_err"]) == 5


@unit_test(max_cycles=60_000)
async def load_end_in_the_pipeline(dut):
    """An error whose tile end is already accepted when ild_err pulses (the
    failing beat itself, or an end beat 1 to 4 beats behind it): ild_discard_done
    with ild_err; an end beat further behind: ild_discard_done the cycle after
    its accept."""

    def plans(rng, params):
        cfg = cfg_of(8, 8, 1)
        result = []
        for behind in range(0, 8):
            beats = tile(cfg, rng, model.ORDER_RANDOM, params)
            index = 63 - behind
            result.append(TilePlan(cfg, with_duplicate(beats, index, 1)))
            beats = tile(cfg, rng, model.ORDER_RANDOM, params)
            bad = beats[index]._replace(level=0)
            result.append(TilePlan(cfg, beats[:index] + [bad] + beats[index + 1 :], gap=0.3 if behind % 2 else 0.0))
        return result

    await run_and_check(dut, 207, plans)


@unit_test(max_cycles=60_000)
async def load_abort(dut):
    """ABORT (iseq_ld_abort): before the first beat (ignored); mid-tile (the
    tile dropped, ild_abort_taken, writes only of beats already in s4,
    discard through the end); around the last beat (taken up to the cycle
    before ild_done, ignored from it); around an error (taken while the
    failing beat is in s3, ignored from ild_err's cycle); during a discard
    (ignored)."""

    def plans(rng, params):
        cfg = cfg_of(16, 8, 2)
        result = []
        result.append(TilePlan(cfg, tile(cfg, rng, model.ORDER_RANDOM, params), abort=("start", 2)))
        for anchor, delay in ((0, 1), (0, 3), (10, 1), (10, 4), (10, 5), (10, 6), (100, 2)):
            result.append(TilePlan(cfg, tile(cfg, rng, model.ORDER_RANDOM, params), abort=(anchor, delay), gap=0.2 if delay % 2 else 0.0))
        for delay in range(1, 9):
            result.append(TilePlan(cfg, tile(cfg, rng, model.ORDER_RANDOM, params), abort=(127, delay)))
        for delay in range(1, 8):
            beats = with_duplicate(tile(cfg, rng, model.ORDER_RANDOM, params), 60, 2)
            result.append(TilePlan(cfg, beats, abort=(60, delay)))
        beats = with_duplicate(tile(cfg, rng, model.ORDER_RANDOM, params), 20, 2)
        result.append(TilePlan(cfg, beats, abort=(40, 1)))
        result.append(TilePlan(cfg, tile(cfg, rng, model.ORDER_RANDOM, params)))
        return result

    bench = await run_and_check(dut, 208, plans)
    assert bench.events["ild_abort_taken"], "no abort was taken"


@unit_test(max_cycles=60_000)
async def load_reset_in_operation(dut):
    """Reset in the middle of a tile: coef_ready and every pulse low, the
    bitmap (not reset, holding the interrupted tile's bits) cleared again,
    and the next tiles load as after power-up."""
    rng = random.Random(209)
    bench = LoadBench(dut, rng)
    await bench.start()
    await bench.wait_clear_and_check(bench.params.max_tile, bench.params.max_tile + CLEAR_SLACK + 4)
    params = bench.params
    cfg = cfg_of(64, 64, 3)
    first = [TilePlan(cfg_of(8, 8, 1), tile(cfg_of(8, 8, 1), rng, model.ORDER_RANDOM, params))]
    await bench.run(first)
    bench.check(first)
    interrupted = TilePlan(cfg, tile(cfg, rng, model.ORDER_RANDOM, params))
    await bench.step(start=interrupted)
    while len(interrupted.accept_cycles) < 1500:
        await bench.step(source=interrupted)
    dut.rst_n.value = 0
    bench.offered = None
    for cycle in range(3):
        await bench.step()
        # The first sample is taken as rst_n falls, before it acts.
        assert cycle == 0 or not bench.ready[-1], "coef_ready high in reset"
    dut.rst_n.value = 1
    bench.clear_reset()
    bench.cycle = 0
    await bench.step()
    assert bench.clr_busy[-1] == 1, "ild_clr_busy low after reset release"
    await bench.wait_clear_and_check(params.max_tile, params.max_tile + CLEAR_SLACK + 4)
    assert not any(bench.ready), "coef_ready high after reset without iseq_ld_start"
    assert not any(bench.events[name] for name in EVENT_PORTS), "a load event pulsed across reset"
    again = [TilePlan(cfg, tile(cfg, rng, model.ORDER_RANDOM, params)) for _ in range(2)]
    again[0].beats = interrupted.beats
    await bench.run(again)
    bench.check(again)


CASES = [
    "load_good_tiles",
    "load_full_tiles",
    "load_with_gaps",
    "load_duplicates",
    "load_tag_and_lane_errors",
    "load_count_and_marker_errors",
    "load_end_in_the_pipeline",
    "load_abort",
    "load_reset_in_operation",
]
SOURCES = rtl_sources("arbor_idwt/arbor_idwt_load.v", "common/chk/arbor_hs_chk.sv", "arbor_idwt/chk/arbor_idwt_load_chk.sv")
test_load = pytest_entry("load", SOURCES, CASES)
