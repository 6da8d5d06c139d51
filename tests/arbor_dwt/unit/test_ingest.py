"""Unit tests of the ingest unit arbor_dwt_ingest: pixel handshake, level
shift and component transform, the load writes into tile memory (checked
word by word against the NumPy model), and the short, long and abort cases.
"""

import random
from collections import deque

import numpy as np
import pytest
from cocotb.triggers import FallingEdge

from arbor_dwt.model.dwt_model import Params, TileConfig, components, pack_pixel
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

EVENTS = ("ing_load_done", "ing_short_err", "ing_long_err", "ing_abort_taken", "ing_discard_done")
# Bound on the latency from the pixel (or abort) that decides a tile's end to
# its end event: not a figure of the specification, a hang guard that keeps
# the ingest well inside the "final beat to pix_ready" budget.
EVENT_LATENCY_BOUND = 16
IDLE_INPUTS = {
    "pix_valid": 0,
    "pix_data": 0,
    "pix_last": 0,
    "seq_ing_start": 0,
    "seq_ing_abort": 0,
    "seq_desc_log2w": 3,
    "seq_desc_log2h": 3,
    "seq_desc_signed": 0,
    "seq_desc_rct": 0,
    "seq_desc_gray": 0,
}
MODES = [  # (signed, rct, gray)
    (0, 1, 0),
    (1, 1, 0),
    (0, 0, 0),
    (1, 0, 0),
    (0, 0, 1),
    (1, 0, 1),
]


class Tile:
    """One tile: its descriptor, raw pixel codes and the load writes the
    specification's layout gives for them (section Tile memory)."""

    def __init__(self, widths, width, height, mode, pixels):
        self.widths = widths
        self.width = width
        self.height = height
        self.signed, self.rct, self.gray = mode
        self.pixels = pixels
        config = TileConfig(
            width, height, 1, signed=bool(self.signed), rct=bool(self.rct), gray=bool(self.gray), enable=True
        )
        params = Params(pix_w=widths.pix_w, max_tile=widths.max_tile, levels_max=widths.levels_max)
        lanes = components(pixels, config, params)
        coef_w = widths.coef_w
        limit = 1 << (coef_w - 1)
        for lane in lanes:
            assert np.all(lane >= -limit) and np.all(lane < limit)
        self.words = []
        for row in range(height):
            for word_column in range(width // 2):
                # One word per lane, even column low; lane i at [i*WORD_W +: WORD_W].
                data = pack_pixel(
                    [
                        pack_signed([lanes[lane][row][2 * word_column], lanes[lane][row][2 * word_column + 1]], coef_w)
                        for lane in range(3)
                    ],
                    widths.word_w,
                )
                address = (row << (widths.log2_tile - 1)) | word_column
                self.words.append((address, data))

    @property
    def count(self):
        return self.width * self.height

    def descriptor(self):
        return {
            "seq_desc_log2w": self.width.bit_length() - 1,
            "seq_desc_log2h": self.height.bit_length() - 1,
            "seq_desc_signed": self.signed,
            "seq_desc_rct": self.rct,
            "seq_desc_gray": self.gray,
        }

    def codes(self):
        """Pixel-port words in raster order, lane i at [i*PIX_W +: PIX_W]."""
        flat = self.pixels.reshape(-1, 3)
        return [pack_pixel(pixel, self.widths.pix_w) for pixel in flat]

    def stream(self, last_at=None, extra=0, rng=None):
        """(data, last) items: the tile's pixels with pix_last on the final one,
        or on pixel index last_at (short), or followed by `extra` pixels of
        junk, the last of them with pix_last (long)."""
        codes = self.codes()
        if last_at is not None:
            return [(code, int(index == last_at)) for index, code in enumerate(codes[: last_at + 1])]
        items = [(code, int(index == len(codes) - 1 and extra == 0)) for index, code in enumerate(codes)]
        for index in range(extra):
            items.append((rng.getrandbits(3 * self.widths.pix_w), int(index == extra - 1)))
        return items


def make_pixels(rng, widths, width, height, pattern="random"):
    top = (1 << widths.pix_w) - 1
    half = 1 << (widths.pix_w - 1)
    generator = np.random.default_rng(rng.getrandbits(32))
    if pattern == "random":
        return generator.integers(0, top + 1, size=(height, width, 3), dtype=np.int64)
    if pattern == "corners":
        choices = np.array([0, top, half, half - 1], dtype=np.int64)
        return choices[generator.integers(0, 4, size=(height, width, 3))]
    if pattern == "max":
        return np.full((height, width, 3), top, dtype=np.int64)
    if pattern == "zero":
        return np.zeros((height, width, 3), dtype=np.int64)
    if pattern == "chroma_extremes":
        # R = B = top, G = 0 and the reverse: the widest Cb and Cr.
        pixels = np.zeros((height, width, 3), dtype=np.int64)
        flip = generator.integers(0, 2, size=(height, width)).astype(bool)
        pixels[:, :, 0] = np.where(flip, top, 0)
        pixels[:, :, 1] = np.where(flip, 0, top)
        pixels[:, :, 2] = np.where(flip, top, 0)
        return pixels
    raise ValueError(pattern)


class IngestBench:
    """Cycle-based bench: at each falling edge it records the unit's outputs,
    then drives the pixel source (valid/ready rule: a presented pixel is held
    until it transfers) and the sequencer's pulses for that cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.widths = unit_widths()
        self.cycle = 0
        self.records = {}
        self.source = deque()
        self.presented = None
        self.gap_probability = 0.0
        self.hold_source = False
        self.start_descriptor = None
        self.abort_next = False
        self.abort_rule = None
        self.tile_transfers = 0
        self.idle_from = 1
        widths = self.widths
        assert len(dut.pix_data) == 3 * widths.pix_w
        assert len(dut.ing_mem_addr) == widths.mem_addr_w
        assert len(dut.ing_mem_wdata) == 3 * widths.word_w
        assert len(dut.seq_desc_log2w) == widths.log2w_w

    async def start(self):
        await start_clock_and_reset(self.dut, IDLE_INPUTS)

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        record = {name: int(getattr(dut, name).value) for name in EVENTS}
        record["ready"] = int(dut.pix_ready.value)
        record["ce"] = int(dut.ing_mem_ce.value)
        if record["ce"]:
            record["we"] = int(dut.ing_mem_we.value)
            record["addr"] = int(dut.ing_mem_addr.value)
            record["wdata"] = int(dut.ing_mem_wdata.value)
        # Pixel source.
        if self.presented is None and self.source and not self.hold_source:
            if self.rng.random() >= self.gap_probability:
                self.presented = self.source.popleft()
        if self.presented is None:
            dut.pix_valid.value = 0
            dut.pix_data.value = self.rng.getrandbits(3 * self.widths.pix_w)
            dut.pix_last.value = self.rng.randrange(2)
            record["transfer"] = None
        else:
            dut.pix_valid.value = 1
            dut.pix_data.value = self.presented[0]
            dut.pix_last.value = self.presented[1]
            record["transfer"] = self.presented if record["ready"] else None
            if record["ready"]:
                self.presented = None
        # Sequencer side.
        record["start"] = int(self.start_descriptor is not None)
        dut.seq_ing_start.value = record["start"]
        if self.start_descriptor is not None:
            for name, value in self.start_descriptor.items():
                getattr(dut, name).value = value
            self.start_descriptor = None
        abort = self.abort_next or (self.abort_rule is not None and self.abort_rule(self, record))
        self.abort_next = False
        record["abort"] = int(abort)
        dut.seq_ing_abort.value = int(abort)
        if record["transfer"] is not None:
            self.tile_transfers += 1
        self.records[self.cycle] = record

    async def steps(self, count):
        for _ in range(count):
            await self.step()

    def scramble_descriptor(self):
        """Between tiles the descriptor may hold anything."""
        dut = self.dut
        dut.seq_desc_log2w.value = self.rng.getrandbits(self.widths.log2w_w)
        dut.seq_desc_log2h.value = self.rng.getrandbits(self.widths.log2w_w)
        for name in ("seq_desc_signed", "seq_desc_rct", "seq_desc_gray"):
            getattr(dut, name).value = self.rng.randrange(2)

    def check_idle(self, first, last):
        for cycle in range(first, last + 1):
            record = self.records[cycle]
            assert record["ready"] == 0, f"pix_ready high in cycle {cycle} with no tile started"
            assert record["ce"] == 0, f"memory access in cycle {cycle} with no tile loading"
            assert record["transfer"] is None
            for name in EVENTS:
                assert record[name] == 0, f"{name} in cycle {cycle} with no tile"

    async def finish(self):
        await self.steps(20)
        self.check_idle(self.idle_from, self.cycle)


async def run_tile(bench, tile, kind, stream=None, abort_rule=None, gap=0.0, hold_until_abort=False):
    """Load one tile and check everything the unit does from its start to the
    end event(s), then a few idle cycles.

    kind: "load" (ends with ing_load_done), "short", "long", "abort" (abort
    taken, then discard through pix_last), "abort_at_once" (abort taken with
    ing_discard_done in the same cycle)."""
    rng = bench.rng
    stream = stream if stream is not None else tile.stream()
    for _ in range(rng.randint(1, 4)):
        bench.scramble_descriptor()
        await bench.step()
    # The first pixel may be waiting with valid high before the start.
    bench.source.extend(stream)
    bench.gap_probability = gap
    bench.hold_source = hold_until_abort
    for _ in range(rng.randint(0, 2)):
        bench.scramble_descriptor()
        await bench.step()
    bench.check_idle(bench.idle_from, bench.cycle)
    bench.tile_transfers = 0
    bench.abort_rule = abort_rule
    bench.start_descriptor = tile.descriptor()
    start = bench.cycle + 1
    expected_ends = {
        "load": {"ing_load_done"},
        "short": {"ing_short_err"},
        "long": {"ing_long_err", "ing_discard_done"},
        "abort": {"ing_abort_taken", "ing_discard_done"},
        "abort_at_once": {"ing_abort_taken", "ing_discard_done"},
    }[kind]
    seen = set()
    limit = start + int(2 * len(stream) / (1.0 - gap)) + 200
    while not expected_ends <= seen:
        await bench.step()
        if hold_until_abort and bench.cycle == start + 3:
            bench.abort_next = True
        if hold_until_abort and bench.cycle == start + 5:
            bench.hold_source = False
        record = bench.records[bench.cycle]
        for name in EVENTS:
            if record[name]:
                assert name in expected_ends, (
                    f"{name} in cycle {bench.cycle} for a {kind} tile "
                    f"({tile.width} x {tile.height}, started in {start})"
                )
                seen.add(name)
        assert bench.cycle < limit, f"{kind} tile {tile.width} x {tile.height}: no {expected_ends - seen} in time"
    bench.abort_rule = None
    # The rule may still pulse in the end cycle; then some idle cycles.
    await bench.steps(4)
    finish = bench.cycle
    check_tile(bench, tile, kind, stream, start, finish)
    bench.idle_from = finish + 1
    assert not bench.source and bench.presented is None, "pixels of the tile were not taken"
    return [bench.records[cycle] for cycle in range(start, finish + 1)]


def check_tile(bench, tile, kind, stream, start, finish):
    records = bench.records
    cycles = range(start, finish + 1)
    label = f"{kind} tile {tile.width} x {tile.height} (signed, rct, gray = {tile.signed}, {tile.rct}, {tile.gray})"
    events = {name: [cycle for cycle in cycles if records[cycle][name]] for name in EVENTS}
    transfers = [(cycle, records[cycle]["transfer"]) for cycle in cycles if records[cycle]["transfer"] is not None]
    writes = [(cycle, records[cycle]) for cycle in cycles if records[cycle]["ce"]]
    aborts = [cycle for cycle in cycles if records[cycle]["abort"]]
    assert [item for _, item in transfers] == stream, f"{label}: pixels taken differ from the pixels offered"
    last_transfer = transfers[-1][0]

    def ready_high(first, last):
        for cycle in range(first, last + 1):
            assert records[cycle]["ready"] == 1, f"{label}: pix_ready low in cycle {cycle} (started in {start})"

    def ready_low(first, last):
        for cycle in range(first, last + 1):
            assert records[cycle]["ready"] == 0, f"{label}: pix_ready high in cycle {cycle} (started in {start})"

    def single(name):
        assert len(events[name]) == 1, f"{label}: {name} in cycles {events[name]}, expected one pulse"
        return events[name][0]

    def none_of(*names):
        for name in names:
            assert events[name] == [], f"{label}: unexpected {name} in cycles {events[name]}"

    ready_low(start, start)
    ready_low(last_transfer + 1, finish)
    if kind == "load":
        done = single("ing_load_done")
        none_of("ing_short_err", "ing_long_err", "ing_abort_taken", "ing_discard_done")
        end = done
        assert last_transfer < done <= last_transfer + EVENT_LATENCY_BOUND, f"{label}: ing_load_done in {done}"
        ready_high(start + 1, last_transfer)
        # One pixel per clock: with no gap the load takes exactly W x H cycles.
        if bench.gap_probability == 0.0 and not aborts:
            assert last_transfer - transfers[0][0] + 1 == tile.count, f"{label}: not one pixel per clock"
        allowed_words = len(tile.words)
    elif kind == "short":
        end = single("ing_short_err")
        none_of("ing_load_done", "ing_long_err", "ing_abort_taken", "ing_discard_done")
        assert last_transfer < end <= last_transfer + EVENT_LATENCY_BOUND, f"{label}: ing_short_err in {end}"
        ready_high(start + 1, last_transfer)
        allowed_words = len(stream) // 2
    elif kind == "long":
        end = single("ing_long_err")
        discard_done = single("ing_discard_done")
        none_of("ing_load_done", "ing_short_err", "ing_abort_taken")
        full_cycle = transfers[tile.count - 1][0]
        assert full_cycle < end <= full_cycle + EVENT_LATENCY_BOUND, f"{label}: ing_long_err in {end}"
        assert max(end, last_transfer) <= discard_done <= last_transfer + EVENT_LATENCY_BOUND
        assert discard_done > last_transfer, f"{label}: ing_discard_done before pix_last was taken"
        ready_high(start + 1, full_cycle)
        ready_high(end + 1, last_transfer)
        allowed_words = len(tile.words)
    else:
        assert len(aborts) == 1, f"bench: abort pulses in {aborts}"
        abort_cycle = aborts[0]
        end = single("ing_abort_taken")
        discard_done = single("ing_discard_done")
        none_of("ing_load_done", "ing_short_err", "ing_long_err")
        assert abort_cycle < end <= abort_cycle + EVENT_LATENCY_BOUND, f"{label}: ing_abort_taken in {end}"
        if kind == "abort_at_once":
            assert discard_done == end, (
                f"{label}: ing_discard_done in {discard_done}, not with ing_abort_taken in {end}"
            )
            assert last_transfer <= abort_cycle
            ready_high(start + 1, last_transfer)
        else:
            assert last_transfer > abort_cycle
            assert max(end, last_transfer + 1) <= discard_done <= last_transfer + EVENT_LATENCY_BOUND, (
                f"{label}: ing_discard_done in {discard_done}, pix_last taken in {last_transfer}"
            )
            ready_high(start + 1, abort_cycle)
            ready_high(end + 1, last_transfer)
        accepted_before_abort = sum(1 for cycle, _ in transfers if cycle < abort_cycle)
        allowed_words = accepted_before_abort // 2

    bench.dut._log.info("%s: end event in cycle %d, last pixel taken in cycle %d", label, end, last_transfer)
    # Load writes: the tile's words in raster order (a prefix of them when the
    # tile was dropped), each after its odd pixel, none from the end event on.
    for index, (cycle, record) in enumerate(writes):
        assert record["we"] == 1, f"{label}: read access (ce without we) in cycle {cycle}"
        assert cycle < end, f"{label}: memory access in cycle {cycle}, at or after the end event in {end}"
        assert index < allowed_words, f"{label}: {index + 1} writes, at most {allowed_words} allowed"
        address, data = tile.words[index]
        assert record["addr"] == address, (
            f"{label}: write {index} (row {index // (tile.width // 2)}, word {index % (tile.width // 2)}) "
            f"to address 0x{record['addr']:x}, expected 0x{address:x}"
        )
        assert record["wdata"] == data, (
            f"{label}: write {index} to 0x{address:x}: data 0x{record['wdata']:x}, expected 0x{data:x}"
        )
        assert cycle > transfers[2 * index + 1][0], f"{label}: word {index} written before its odd pixel arrived"
    if kind == "load":
        assert len(writes) == len(tile.words), f"{label}: {len(writes)} writes, expected {len(tile.words)}"


def random_tile(bench, width=None, height=None, mode=None, pattern="random"):
    rng = bench.rng
    sides = [1 << bits for bits in range(3, bench.widths.log2_tile + 1)]
    width = width or rng.choice(sides)
    height = height or rng.choice(sides)
    mode = mode or rng.choice(MODES)
    return Tile(bench.widths, width, height, mode, make_pixels(rng, bench.widths, width, height, pattern))


@unit_test(max_cycles=2_000)
async def ingest_reset_idle(dut):
    """After reset: pix_ready low, no memory access and no event, with a pixel
    waiting on the port and junk on the descriptor."""
    bench = IngestBench(dut, random.Random(401))
    await bench.start()
    bench.source.append((bench.rng.getrandbits(3 * bench.widths.pix_w), 1))
    for _ in range(100):
        bench.scramble_descriptor()
        await bench.step()
    bench.check_idle(1, bench.cycle)
    assert bench.presented is not None


@unit_test(max_cycles=150_000)
async def ingest_every_size_full_rate(dut):
    """Every legal tile size in every mode, one pixel per clock with valid held
    high: exact load writes, continuous pix_ready, one ing_load_done each."""
    bench = IngestBench(dut, random.Random(402))
    await bench.start()
    sides = [1 << bits for bits in range(3, bench.widths.log2_tile + 1)]
    index = 0
    for width in sides:
        for height in sides:
            mode = MODES[index % len(MODES)]
            index += 1
            await run_tile(bench, random_tile(bench, width, height, mode), "load")
    await bench.finish()


@unit_test(max_cycles=100_000)
async def ingest_modes_with_gaps(dut):
    """Every mode with data patterns that reach the extremes of the level shift
    and the RCT, with random gaps in pix_valid."""
    bench = IngestBench(dut, random.Random(403))
    await bench.start()
    for mode in MODES:
        for pattern in ("corners", "max", "zero", "chroma_extremes", "random"):
            width, height = bench.rng.choice([(8, 8), (16, 8), (8, 32), (32, 16)])
            tile = random_tile(bench, width, height, mode, pattern)
            await run_tile(bench, tile, "load", gap=bench.rng.choice((0.1, 0.5, 0.8)))
    await bench.finish()


@unit_test(max_cycles=100_000)
async def ingest_short_tiles(dut):
    """pix_last before pixel W x H: ing_short_err once, pix_ready low after that
    pixel, no discard; the next tile loads normally."""
    bench = IngestBench(dut, random.Random(404))
    await bench.start()
    rng = bench.rng
    for case in range(12):
        tile = random_tile(bench, rng.choice((8, 16)), rng.choice((8, 16)))
        last_at = [0, 1, 2, 3, tile.count - 2, tile.count - 3][case] if case < 6 else rng.randrange(tile.count - 1)
        await run_tile(bench, tile, "short", stream=tile.stream(last_at=last_at), gap=rng.choice((0.0, 0.3)))
        await run_tile(bench, random_tile(bench, rng.choice((8, 16)), 8), "load", gap=rng.choice((0.0, 0.3)))
    await bench.finish()


@unit_test(max_cycles=100_000)
async def ingest_long_tiles(dut):
    """Pixel W x H without pix_last: ing_long_err once, the following pixels
    are taken and dropped through pix_last, then ing_discard_done once."""
    bench = IngestBench(dut, random.Random(405))
    await bench.start()
    rng = bench.rng
    for extra in (1, 2, 3, 5, 17, 64, 150):
        for gap in (0.0, 0.4):
            tile = random_tile(bench, rng.choice((8, 16)), rng.choice((8, 16)))
            await run_tile(bench, tile, "long", stream=tile.stream(extra=extra, rng=rng), gap=gap)
            await run_tile(bench, random_tile(bench, 8, rng.choice((8, 16))), "load", gap=gap)
    await bench.finish()


def abort_on_transfer(index):
    """Pulse seq_ing_abort in the cycle pixel `index` of the tile transfers."""

    def rule(bench, record):
        return record["transfer"] is not None and bench.tile_transfers == index

    return rule


def abort_on_gap_after(count):
    """Pulse seq_ing_abort in the first cycle without a transfer once `count`
    pixels were taken."""

    state = {"fired": False}

    def rule(bench, record):
        if state["fired"] or record["transfer"] is not None or bench.tile_transfers < count:
            return False
        state["fired"] = True
        return True

    return rule


def abort_after_transfers(count, delay):
    """Pulse seq_ing_abort `delay` cycles after pixel `count` - 1 transferred."""
    state = {}

    def rule(bench, record):
        if "cycle" not in state and record["transfer"] is not None and bench.tile_transfers == count - 1:
            state["cycle"] = bench.cycle + delay
        return state.get("cycle") == bench.cycle

    return rule


def abort_on_load_done(bench, record):
    return record["ing_load_done"] == 1


@unit_test(max_cycles=150_000)
async def ingest_abort_cases(dut):
    """seq_ing_abort before the first pixel (ignored), during the load with and
    without a pixel in that cycle, on a pixel with pix_last, on the final
    pixel, after the final pixel before ing_load_done, and in the cycle of
    ing_load_done (ignored): exactly one end event per tile, and the next tile
    loads normally."""
    bench = IngestBench(dut, random.Random(406))
    await bench.start()
    rng = bench.rng

    def next_normal():
        return run_tile(bench, random_tile(bench, rng.choice((8, 16)), 8), "load", gap=rng.choice((0.0, 0.3)))

    for repeat in range(2):
        gap = (0.0, 0.3)[repeat]
        # Before the first pixel: ignored, the tile loads.
        tile = random_tile(bench, 8, 16)
        window = await run_tile(bench, tile, "load", hold_until_abort=True)
        assert sum(record["abort"] for record in window) == 1, "bench: no abort before the first pixel"
        await next_normal()
        # During the load, on a pixel that is not the last one.
        for index in (1, 2, 7, 30):
            tile = random_tile(bench, 8, 8)
            await run_tile(bench, tile, "abort", abort_rule=abort_on_transfer(index), gap=gap)
            await next_normal()
        # During the load, in a cycle without a pixel.
        tile = random_tile(bench, 16, 8)
        await run_tile(bench, tile, "abort", abort_rule=abort_on_gap_after(9), gap=0.5)
        await next_normal()
        # On a pixel with pix_last before pixel W x H: the abort, not SHORT, ends it.
        tile = random_tile(bench, 8, 8)
        await run_tile(
            bench, tile, "abort_at_once", stream=tile.stream(last_at=20), abort_rule=abort_on_transfer(20), gap=gap
        )
        await next_normal()
        # On the final pixel: the tile is dropped, no ing_load_done.
        tile = random_tile(bench, 8, 16)
        await run_tile(bench, tile, "abort_at_once", abort_rule=abort_on_transfer(tile.count - 1), gap=gap)
        await next_normal()
        # After the final pixel, before ing_load_done.
        tile = random_tile(bench, 16, 16)
        await run_tile(bench, tile, "abort_at_once", abort_rule=abort_after_transfers(tile.count, 1), gap=gap)
        await next_normal()
        # In the cycle of ing_load_done: the tile has ended, the abort is not taken.
        tile = random_tile(bench, 8, 8)
        window = await run_tile(bench, tile, "load", abort_rule=abort_on_load_done, gap=gap)
        assert [record["ing_load_done"] for record in window if record["abort"]] == [1], (
            "bench: no single abort in the ing_load_done cycle"
        )
        await next_normal()
    await bench.finish()


CASES = [
    "ingest_reset_idle",
    "ingest_every_size_full_rate",
    "ingest_modes_with_gaps",
    "ingest_short_tiles",
    "ingest_long_tiles",
    "ingest_abort_cases",
]
check_unique_suffixes(CASES)
SOURCES = rtl_sources("arbor_dwt/arbor_dwt_ingest.v", "common/chk/arbor_hs_chk.sv", "arbor_dwt/chk/arbor_dwt_ingest_chk.sv")


# A larger tile memory and a middle pixel width, for the address layout and
# the lane packing at other widths.
LARGE_PARAMETERS = {"PIX_W": 10, "MAX_TILE": 128, "LEVELS_MAX": 4}
RUNS = [(case, DEFAULT_PARAMETERS, "pix8") for case in CASES]
RUNS += [(case, WIDE_PARAMETERS, "pix12") for case in CASES]
RUNS += [(case, LARGE_PARAMETERS, "tile128") for case in ("ingest_every_size_full_rate", "ingest_short_tiles")]


@pytest.mark.parametrize("testcase, parameters", [run[:2] for run in RUNS], ids=[f"{run[0]}-{run[2]}" for run in RUNS])
def test_ingest(testcase, parameters):
    seed = 1 + CASES.index(testcase)
    run_unit_case("ingest", "arbor_dwt_ingest", SOURCES, parameters, "arbor_dwt.unit.test_ingest", testcase, seed)
