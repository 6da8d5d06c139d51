"""Unit tests of the output unit arbor_idwt_out, with the bench playing the
sequencer and the engines (pairs of three lanes, pix_valid / pix_last tags,
markers, credits counted from iout_pop) and the pixel consumer (pix_ready):
inverse RCT, bypass and GRAY, the inverse level shift, the clamp and CLIP,
the pixel order through the FIFO, the marker, the done pulses, no loss
under backpressure, one pixel per clock, and the latency OUT_LAT.

Expected pixels come from the model (output_pair); the timing from the
specification's output path.
"""

import random
from collections import deque

from cocotb.triggers import FallingEdge

from arbor_idwt.model import idwt_model as model
from arbor_idwt.model.idwt_model import OUT_FIFO_DEPTH, OUT_LAT, PIXEL_MARKER, Pixel, TileConfig
from arbor_idwt.unit.bench import (
    pack_signed,
    pytest_entry,
    rtl_sources,
    start_clock_and_reset,
    unit_params,
    unit_test,
)

IDLE_INPUTS = {
    "iseq_pix_valid": 0,
    "iseq_pix_last": 0,
    "iseq_mark": 0,
    "iseq_desc_signed": 0,
    "iseq_desc_rct": 1,
    "iseq_desc_gray": 0,
    "ilift_even": 0,
    "ilift_odd": 0,
    "pix_ready": 0,
}
MODES = {
    "rct_unsigned": TileConfig(8, 8, 1, signed=False, rct=True, gray=False),
    "rct_signed": TileConfig(8, 8, 1, signed=True, rct=True, gray=False),
    "bypass_unsigned": TileConfig(8, 8, 1, signed=False, rct=False, gray=False),
    "bypass_signed": TileConfig(8, 8, 1, signed=True, rct=False, gray=False),
    "gray_unsigned": TileConfig(8, 8, 1, signed=False, rct=False, gray=True),
    "gray_signed": TileConfig(8, 8, 1, signed=True, rct=False, gray=True),
}
# A pair handed over in cycle u: its pixels are in the FIFO at u + OUT_LAT and
# move into the (empty) output register at the edge ending that cycle.
FIRST_PIXEL_LAT = OUT_LAT + 1
MARKER_LAT = FIRST_PIXEL_LAT
# Enough idle cycles for everything handed over to reach the port.
DRAIN_CYCLES = OUT_LAT + 8


class OutBench:
    """Cycle-based bench. At each falling edge it samples the outputs of this
    cycle, drives pix_ready for this cycle (a transfer is pix_valid and
    pix_ready in one cycle), then drives the sequencer's inputs: a pair or a
    marker only when the credits (OUT_FIFO_DEPTH at reset, minus 2 per pair
    and 1 per marker, plus 1 per iout_pop) cover it."""

    def __init__(self, dut, rng, ready_probability=1.0):
        self.dut = dut
        self.rng = rng
        self.params = unit_params()
        self.cycle = 0
        self.ready_probability = ready_probability
        self.ready_script = None
        self.credits = OUT_FIFO_DEPTH
        self.min_credits = OUT_FIFO_DEPTH
        self.expected = deque()
        self.handed = []  # (cycle, kind, clamped)
        self.transfers = []  # (cycle, Pixel)
        self.valid_cycles = []
        self.pops = []
        self.clips = []
        self.tile_done = []
        self.abort_done = []
        self.errors = []
        self.port_moves = 0
        self.moves_by_cycle = []
        self.pops_by_cycle = []
        self.previous = None
        self.cfg = MODES["rct_unsigned"]
        params = self.params
        assert len(dut.pix_data) == params.pix_bus_w, "pix_data is not 3 x PIX_W"
        assert len(dut.ilift_even) == params.coef_bus_w and len(dut.ilift_odd) == params.coef_bus_w

    async def start(self):
        await start_clock_and_reset(self.dut, IDLE_INPUTS)

    def set_mode(self, cfg):
        """The descriptor: only between tiles, with nothing in the pipeline."""
        self.cfg = cfg
        self.dut.iseq_desc_signed.value = int(cfg.signed)
        self.dut.iseq_desc_rct.value = int(cfg.rct)
        self.dut.iseq_desc_gray.value = int(cfg.gray)

    def sample(self, ready):
        dut = self.dut
        params = self.params
        cycle = self.cycle
        valid = int(dut.pix_valid.value)
        if int(dut.iout_pop.value):
            self.pops.append(cycle)
            self.credits += 1
        if int(dut.iout_clip.value):
            self.clips.append(cycle)
        if int(dut.iout_tile_done.value):
            self.tile_done.append(cycle)
        if int(dut.iout_abort_done.value):
            self.abort_done.append(cycle)
        current = None
        if valid:
            word = int(dut.pix_data.value)
            mask = (1 << params.pix_w) - 1
            data = tuple((word >> (lane * params.pix_w)) & mask for lane in range(3))
            current = Pixel(data, int(dut.pix_last.value), int(dut.pix_abort.value))
            self.valid_cycles.append(cycle)
            # A new pixel in the output register: the first valid cycle after
            # a transfer or after an empty cycle.
            if self.previous is None or self.previous[1]:
                self.port_moves += 1
            if current.abort and not (current.last and current.data == (0, 0, 0)):
                self.errors.append(f"cycle {cycle}: pix_abort without pix_last and zero data: {current}")
            if ready:
                self.transfers.append((cycle, current))
                if not self.expected:
                    self.errors.append(f"cycle {cycle}: pixel {current} with none expected")
                else:
                    want = self.expected.popleft()
                    if current != want:
                        self.errors.append(f"cycle {cycle}: pixel {current}, expected {want}")
        self.previous = (valid, bool(valid and ready)) if valid else None
        self.moves_by_cycle.append(self.port_moves)
        self.pops_by_cycle.append(len(self.pops))

    async def step(self, pair=None, last=False, mark=False):
        """Finish the current cycle. pair: (even lanes, odd lanes) handed over
        with iseq_pix_valid (and iseq_pix_last when last); mark: a marker."""
        dut = self.dut
        if self.ready_script is not None:
            ready = self.ready_script(self.cycle)
        else:
            ready = int(self.rng.random() < self.ready_probability)
        dut.pix_ready.value = ready
        self.sample(ready)
        coef_w = self.params.coef_w
        assert not (pair is not None and mark), "a marker never comes with a pair"
        if pair is not None:
            assert self.credits >= 2, "bench: a pair without credits"
            self.credits -= 2
            even, odd = pair
            dut.iseq_pix_valid.value = 1
            dut.iseq_pix_last.value = int(last)
            dut.ilift_even.value = pack_signed(even, coef_w)
            dut.ilift_odd.value = pack_signed(odd, coef_w)
            pixels, clamped = model.output_pair(even, odd, self.cfg, self.params)
            self.expected.append(Pixel(pixels[0], 0, 0))
            self.expected.append(Pixel(pixels[1], int(last), 0))
            self.handed.append((self.cycle, "last" if last else "pair", clamped))
        else:
            dut.iseq_pix_valid.value = 0
            dut.iseq_pix_last.value = self.rng.getrandbits(1)
            dut.ilift_even.value = self.rng.getrandbits(self.params.coef_bus_w)
            dut.ilift_odd.value = self.rng.getrandbits(self.params.coef_bus_w)
        dut.iseq_mark.value = int(mark)
        if mark:
            assert self.credits >= 1, "bench: a marker without credit"
            self.credits -= 1
            self.expected.append(PIXEL_MARKER)
            self.handed.append((self.cycle, "mark", False))
        self.min_credits = min(self.min_credits, self.credits)
        await FallingEdge(dut.clk)
        self.cycle += 1

    async def hand(self, pair, last=False, gap_probability=0.0):
        """Hand a pair over as soon as credits allow (after random gaps)."""
        while self.credits < 2 or self.rng.random() < gap_probability:
            await self.step()
        await self.step(pair=pair, last=last)

    async def mark(self):
        while self.credits < 1:
            await self.step()
        await self.step(mark=True)

    async def drain(self):
        """Idle until everything handed over has transferred."""
        guard = 0
        while self.expected or guard < DRAIN_CYCLES:
            guard = guard + 1 if not self.expected else 0
            await self.step()
            assert self.cycle < 10_000_000

    def check(self):
        assert not self.errors, "; ".join(self.errors[:5])
        assert not self.expected, f"{len(self.expected)} pixels never came out"
        assert self.credits == OUT_FIFO_DEPTH, f"credits {self.credits} after draining, not {OUT_FIFO_DEPTH}"
        assert len(self.pops) == sum(2 if kind != "mark" else 1 for _, kind, _ in self.handed)
        # One iout_pop per pixel entering the output register, about when it
        # does (in the cycle of the move or the next).
        for cycle in range(len(self.pops_by_cycle) - 1):
            moves_now = self.moves_by_cycle[cycle]
            moves_next = self.moves_by_cycle[cycle + 1]
            pops = self.pops_by_cycle[cycle]
            assert moves_now - 1 <= pops <= moves_next, f"cycle {cycle}: {pops} pops for {moves_now} pixels moved to the port"
        # The done pulses: the cycle after the transfer.
        finals = [cycle + 1 for cycle, pixel in self.transfers if pixel.last and not pixel.abort]
        markers = [cycle + 1 for cycle, pixel in self.transfers if pixel.abort]
        assert self.tile_done == finals, f"iout_tile_done at {self.tile_done}, final pixels transferred before {finals}"
        assert self.abort_done == markers, f"iout_abort_done at {self.abort_done}, markers transferred before {markers}"
        # CLIP: a pulse within OUT_LAT + 1 after every clamped pair, none otherwise.
        clamped = [cycle for cycle, kind, clip in self.handed if clip]
        pulses = set(self.clips)
        for cycle in clamped:
            assert any(p in pulses for p in range(cycle + 1, cycle + OUT_LAT + 2)), f"no iout_clip for the clamped pair of cycle {cycle}"
        sources = set(clamped)
        for pulse in self.clips:
            assert any(c in sources for c in range(pulse - OUT_LAT - 1, pulse)), f"iout_clip at {pulse} with no clamped pair"


def random_lanes(rng, params, scale):
    """Three lane values within +-scale (saturated to COEF_W)."""
    bound = min(scale, params.coef_max)
    return tuple(rng.randint(-bound, bound) for _ in range(3))


def near_edges(rng, params):
    """Lane values at the clamp edges of the output and of the RCT."""
    half = 1 << (params.pix_w - 1)
    choices = [-half - 1, -half, -half + 1, -1, 0, 1, half - 2, half - 1, half, half + 1, params.coef_min, params.coef_max, 2 * half, -2 * half]
    return tuple(rng.choice(choices) for _ in range(3))


def tile_pairs(rng, params, width, height, scale):
    """Raster pairs of one tile: (even lanes, odd lanes, last)."""
    count = width * height // 2
    return [(random_lanes(rng, params, scale), random_lanes(rng, params, scale), index == count - 1) for index in range(count)]


async def send_tile(bench, pairs, gap_probability=0.0, stop_after=None):
    """Hand a tile's pairs over (all, or the first stop_after, then a marker)."""
    for index, (even, odd, last) in enumerate(pairs):
        if stop_after is not None and index == stop_after:
            await bench.mark()
            return
        await bench.hand((even, odd), last=last, gap_probability=gap_probability)
    if stop_after is not None:
        await bench.mark()


@unit_test(max_cycles=20_000)
async def out_latency_and_rate(dut):
    """A lone pair: its even pixel on the port OUT_LAT + 1 cycles after it is
    handed over, the odd one next; pairs every two cycles (the ROW(1) rate)
    with pix_ready high come out one pixel per clock, no bubble, with the
    credits never running low; a lone marker likewise."""
    rng = random.Random(301)
    bench = OutBench(dut, rng)
    await bench.start()
    for mode in ("rct_unsigned", "bypass_signed", "gray_unsigned"):
        bench.set_mode(MODES[mode])
        for _ in range(4):
            handed = bench.cycle
            await bench.step(pair=(random_lanes(rng, bench.params, 200), random_lanes(rng, bench.params, 200)))
            for _ in range(12):
                await bench.step()
            got = [cycle for cycle, _ in bench.transfers if cycle > handed]
            assert got[-2:] == [handed + FIRST_PIXEL_LAT, handed + FIRST_PIXEL_LAT + 1], f"pair of cycle {handed}: pixels at {got[-2:]}"
    handed = bench.cycle
    await bench.step(mark=True)
    for _ in range(12):
        await bench.step()
    assert bench.transfers[-1] == (handed + MARKER_LAT, PIXEL_MARKER), f"marker of cycle {handed}: {bench.transfers[-1]}"
    # The row-pass rate: a pair every two cycles for a whole 64 x 8 tile.
    bench.set_mode(MODES["rct_signed"])
    pairs = tile_pairs(rng, bench.params, 64, 8, 300)
    start = bench.cycle
    for even, odd, last in pairs:
        await bench.step(pair=(even, odd), last=last)
        await bench.step()
    await bench.drain()
    cycles = [cycle for cycle, _ in bench.transfers if cycle > start]
    assert cycles == list(range(start + FIRST_PIXEL_LAT, start + FIRST_PIXEL_LAT + 64 * 8)), "the port missed a cycle at the row-pass rate"
    assert bench.min_credits >= OUT_FIFO_DEPTH - 8, f"credits fell to {bench.min_credits} at the row-pass rate"
    bench.check()


@unit_test(max_cycles=40_000)
async def out_every_mode(dut):
    """Every mode (RCT, bypass, GRAY; signed and unsigned) on random lanes
    inside and beyond the pixel range: inverse RCT, level shift, clamp,
    CLIP; in GRAY lanes 1 and 2 of the input are junk and the output's are
    zero and never clamp."""
    rng = random.Random(302)
    bench = OutBench(dut, rng, ready_probability=0.8)
    await bench.start()
    half = 1 << (bench.params.pix_w - 1)
    for mode in MODES:
        bench.set_mode(MODES[mode])
        for scale in (half // 2, half, 3 * half, bench.params.coef_max):
            await send_tile(bench, tile_pairs(rng, bench.params, 16, 8, scale), gap_probability=0.3)
        await bench.drain()
    bench.check()
    assert bench.clips, "no lane was clamped"


@unit_test(max_cycles=40_000)
async def out_clamp_edges(dut):
    """Lane values at the edges: +-2^(PIX_W-1) and one beyond, and the
    extremes of COEF_W, where the inverse RCT needs its RCT_W bits (no
    truncated result) and the clamp's zero test of the upper bits decides."""
    rng = random.Random(303)
    bench = OutBench(dut, rng)
    await bench.start()
    params = bench.params
    extremes = [params.coef_min, params.coef_max]
    for mode in MODES:
        bench.set_mode(MODES[mode])
        pairs = []
        for _ in range(64):
            pairs.append((near_edges(rng, params), near_edges(rng, params), False))
        for y in extremes:
            for cb in extremes:
                for cr in extremes:
                    pairs.append(((y, cb, cr), (cr, y, cb), False))
        pairs[-1] = (pairs[-1][0], pairs[-1][1], True)
        await send_tile(bench, pairs)
        await bench.drain()
    bench.check()


@unit_test(max_cycles=80_000)
async def out_tiles_and_markers(dut):
    """Tiles back to back with markers: a tile aborted after some pairs
    (its prefix, then the marker), a lone marker (a tile discarded in LOAD),
    markers right behind a final pair; random pix_ready."""
    rng = random.Random(304)
    bench = OutBench(dut, rng, ready_probability=0.6)
    await bench.start()
    half = 1 << (bench.params.pix_w - 1)
    plan = [
        ("rct_unsigned", 16, 8, None),
        ("rct_unsigned", 16, 8, 5),
        ("bypass_signed", 8, 8, 0),
        ("bypass_signed", 32, 8, None),
        ("gray_unsigned", 8, 16, 63),
        ("gray_signed", 8, 8, None),
        ("rct_signed", 64, 8, 200),
    ]
    for mode, width, height, stop in plan:
        bench.set_mode(MODES[mode])
        await send_tile(bench, tile_pairs(rng, bench.params, width, height, 2 * half), gap_probability=0.2, stop_after=stop)
        if rng.random() < 0.5:
            await bench.mark()
        await bench.drain()
    bench.check()
    assert len(bench.abort_done) >= 4


@unit_test(max_cycles=120_000)
async def out_backpressure(dut):
    """pix_ready low for a whole tile row and longer with pixels waiting: the
    FIFO fills (a marker takes the last entry), nothing is lost or
    reordered, pix_valid and the payload hold; then random and toggling
    ready patterns."""
    rng = random.Random(305)
    bench = OutBench(dut, rng)
    await bench.start()
    bench.set_mode(MODES["bypass_unsigned"])
    # Ready low for 300 cycles (more than a 64-pixel row), then high.
    bench.ready_script = lambda cycle: int(cycle % 400 >= 300)
    pairs = tile_pairs(rng, bench.params, 64, 16, 400)
    await send_tile(bench, pairs)
    await bench.drain()
    assert bench.min_credits <= 1, f"the FIFO never filled (credits down to {bench.min_credits})"
    # A full FIFO topped up by a marker.
    bench.ready_script = lambda cycle: 0
    for even, odd, _ in tile_pairs(rng, bench.params, 64, 1, 100)[:16]:
        await bench.hand((even, odd))
    for _ in range(10):
        await bench.step()
    await bench.mark()
    for _ in range(40):
        await bench.step()
    assert bench.credits == 0, f"credits {bench.credits} with the FIFO and the port full"
    bench.ready_script = lambda cycle: 1
    await bench.drain()
    for pattern in (lambda cycle: cycle % 2, lambda cycle: int(cycle % 7 < 2), None):
        bench.ready_script = pattern
        bench.ready_probability = 0.3
        bench.set_mode(MODES["rct_signed"])
        await send_tile(bench, tile_pairs(rng, bench.params, 32, 8, 300), gap_probability=0.1)
        await bench.drain()
    bench.check()


@unit_test(max_cycles=40_000)
async def out_back_to_back_pairs(dut):
    """Pairs in consecutive cycles (the FIFO takes two pixels per clock) and
    markers between them, as fast as the credits allow."""
    rng = random.Random(306)
    bench = OutBench(dut, rng, ready_probability=0.9)
    await bench.start()
    for mode in ("rct_unsigned", "gray_signed"):
        bench.set_mode(MODES[mode])
        pairs = tile_pairs(rng, bench.params, 32, 16, 500)
        for index, (even, odd, last) in enumerate(pairs):
            await bench.hand((even, odd), last=last)
            if index % 37 == 36:
                await bench.mark()
        await bench.drain()
    bench.check()


@unit_test(max_cycles=40_000)
async def out_reset_in_operation(dut):
    """Reset with pixels in the pipeline and the FIFO: the port goes idle,
    the credits start afresh and the next tile comes out whole."""
    rng = random.Random(307)
    bench = OutBench(dut, rng, ready_probability=0.3)
    await bench.start()
    bench.set_mode(MODES["rct_unsigned"])
    for even, odd, _ in tile_pairs(rng, bench.params, 32, 2, 200)[:20]:
        await bench.hand((even, odd))
    dut.rst_n.value = 0
    for _ in range(3):
        await bench.step()
    dut.rst_n.value = 1
    await bench.step()
    assert not int(dut.pix_valid.value), "pix_valid high after reset"
    fresh = OutBench(dut, rng, ready_probability=0.7)
    fresh.cycle = bench.cycle
    fresh.set_mode(MODES["bypass_signed"])
    await send_tile(fresh, tile_pairs(rng, fresh.params, 16, 8, 200))
    await fresh.drain()
    fresh.check()


CASES = [
    "out_latency_and_rate",
    "out_every_mode",
    "out_clamp_edges",
    "out_tiles_and_markers",
    "out_backpressure",
    "out_back_to_back_pairs",
    "out_reset_in_operation",
]
SOURCES = rtl_sources("arbor_idwt/arbor_idwt_out.v", "common/chk/arbor_hs_chk.sv", "arbor_idwt/chk/arbor_idwt_out_chk.sv")
test_out = pytest_entry("out", SOURCES, CASES)
