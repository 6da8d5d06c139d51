"""cocotb tests of the round trip: pixels into arbor_dwt, its coefficient port
straight into arbor_idwt, pixels out; every pixel out must equal the pixel
in (lanes 1 and 2 zero in GRAY), over several tiles with configuration
changes on both blocks, in every mode, with backpressure on both streams.

The expected stream is the input image itself, not a model's inverse.
"""

from types import SimpleNamespace

import cocotb
import numpy as np

from arbor_dwt.tb.pixels import PixelSource, tile_segment
from arbor_idwt.model import idwt_model
from arbor_idwt.model.idwt_model import TileConfig
from arbor_idwt.tb.apb_regs import STICKY_TILE_DONE, IdwtRegs
from arbor_idwt.tb.env import IdwtEnv, describe_cfg
from arbor_idwt.top.common import check_counts, image, wait_closed, wait_until
from cases import idwt_cases

SEED = idwt_cases.DIRECTED_SEEDS["roundtrip"]


class RoundTripEnv(IdwtEnv):
    """The arbor_idwt bench on the harness's idwt_* ports and pixel output,
    plus arbor_dwt's APB master and arbor-dwt's pixel source on dwt_*."""

    def __init__(self, dut):
        super().__init__(dut, apb_prefix="idwt_apb", irq_name="idwt_irq", drive_coefs=False)
        self.dwt_regs = IdwtRegs(dut, dut.clk, self.monitor, prefix="dwt_apb")
        ports = SimpleNamespace(
            clk=dut.clk,
            pix_valid=dut.dwt_pix_valid,
            pix_ready=dut.dwt_pix_ready,
            pix_data=dut.dwt_pix_data,
            pix_last=dut.dwt_pix_last,
        )
        self.pixel_source = PixelSource(ports)
        self.configs = []

    async def both(self, action):
        await action(self.dwt_regs)
        await action(self.regs)

    async def begin(self, cfg):
        await self.both(lambda regs: regs.write_shadow(cfg))
        await self.both(lambda regs: regs.cmd_start())

    async def update(self, cfg):
        await self.both(lambda regs: regs.write_shadow(cfg))
        await self.both(lambda regs: regs.cmd_update())

    def round_trip_tile(self, cfg, label, seed, kind="noise", gap_prob=0.0, pixels=None):
        """Expect the pixels of one image (of a kind, or given) back and return the segment that sends it."""
        self.check_legal(cfg)
        if pixels is None:
            pixels = image(self, kind, cfg, seed)
        expected = idwt_model.raster_stream(idwt_model.expected_pixels(pixels, cfg))
        self.scoreboard.expect_tile(expected, label, width=cfg.width)
        self.tile_labels.append(label)
        self.configs.append(cfg)
        return tile_segment(pixels, self.pix_w, label, gap_prob, seed)

    async def check_both_sticky(self, expected, what):
        dwt_sticky = await self.dwt_regs.read_sticky()
        assert dwt_sticky == expected, f"{what}: arbor_dwt STICKY {dwt_sticky:#04x}, expected {expected:#04x}"
        await self.dwt_regs.write(0x20, dwt_sticky)
        await self.check_sticky(expected, what)


async def start(dut, watchdog_cycles):
    env = RoundTripEnv(dut)
    env.start_watchdog(watchdog_cycles)
    await env.reset()
    return env


def tile_cycles(cfg, slowdown=1.0):
    """Both blocks' load, passes and output of one tile, generously."""
    return int((10 * cfg.width * cfg.height + 3000) * slowdown)


async def run_sequence(env, sets, gap_prob=0.0, what="round trip"):
    """Tiles of `sets` [(cfg, kind)] back to back; each change written to both
    blocks (UPDATE) once arbor_idwt has taken the first beat of the tile
    before it."""
    await env.begin(sets[0][0])
    segments = [
        env.round_trip_tile(cfg, f"{what} {index}: {describe_cfg(cfg)} {kind}", SEED + 31 * index, kind, gap_prob)
        for index, (cfg, kind) in enumerate(sets)
    ]
    for index, segment in enumerate(segments):
        segment.seed = SEED + 7 * index
    env.pixel_source.start(segments)
    beats_before = 0
    for index, (cfg, _) in enumerate(sets):
        await wait_until(
            env, lambda: len(env.monitor.beats) > beats_before, tile_cycles(cfg, 4), f"first beat of tile {index}"
        )
        if index + 1 < len(sets) and sets[index + 1][0] != cfg:
            await env.update(sets[index + 1][0])
        await wait_closed(env, segments[index].label, max_cycles=tile_cycles(cfg, 6))
        beats_before += cfg.width * cfg.height
    await env.finish()
    env.report_cycles()
    assert len(env.monitor.beats) == beats_before, (
        f"{len(env.monitor.beats)} beats crossed between the blocks, expected {beats_before}"
    )
    await env.check_both_sticky(STICKY_TILE_DONE, what)
    await check_counts(env, len(sets), 0, what)


MODE_SETS = [
    (TileConfig(width, height, levels, **fields), kind)
    for (width, height, levels, fields), kind in zip(
        idwt_cases.ROUNDTRIP_MODES,
        ("noise", "ramp_d", "checker_1", "noise", "max_value", "noise", "full_scale"),
        strict=True,
    )
]


@cocotb.test()
async def test_roundtrip_modes(dut):
    """Seven tiles: RCT, bypass and GRAY, signed and unsigned, sizes and
    levels changing at every boundary of both blocks, pix_ready high."""
    env = await start(dut, sum(tile_cycles(cfg) for cfg, _ in MODE_SETS) + 20000)
    await run_sequence(env, MODE_SETS, what="modes")


@cocotb.test()
async def test_roundtrip_backpressure(dut):
    """The same tiles with random gaps on arbor_dwt's pixel input and pix_ready
    random at the output, and pix_ready low for whole tile rows."""
    env = await start(dut, sum(tile_cycles(cfg, 6) for cfg, _ in MODE_SETS) + 40000)
    env.sink.random_ready(0.5, SEED + 1)

    async def row_stalls():
        # Every 3,000 pixels, pix_ready low for two rows of the widest tile.
        while True:
            count = len(env.monitor.pixels)
            await wait_until(env, lambda: len(env.monitor.pixels) >= count + 3000, 10**7, "pixels")
            env.sink.hold_low()
            await env.cycles(128)
            env.sink.random_ready(0.5, SEED + count)

    cocotb.start_soon(row_stalls())
    await run_sequence(env, MODE_SETS, gap_prob=0.3, what="backpressure")
    assert env.monitor.longest_pixel_wait() >= 128, "no pixel waited through a two-row stall"


@cocotb.test()
async def test_roundtrip_sweep(dut):
    """The size sweep (sampled, or every legal size under ARBOR_FULL_SWEEP=1)
    back to back through both blocks, modes rotating, pix_ready random."""
    sets = [(TileConfig(width, height, levels, **fields), "noise") for width, height, levels, fields in idwt_cases.roundtrip_sizes()]
    env = await start(dut, sum(tile_cycles(cfg, 3) for cfg, _ in sets) + 20000)
    env.sink.random_ready(0.8, SEED + 2)
    await run_sequence(env, sets, gap_prob=0.1, what="sweep")


@cocotb.test()
async def test_roundtrip_smallest_example(dut):
    """Both specifications' smallest example through both RTLs: an 8 x 8 GRAY
    tile, signed, one level, sample (0, 0) = 2 and every other 0. The beats
    between the blocks are arbor-dwt's emission order with LL(0,0) = 2,
    HL(0,0) = -1, HH(0,0) = 1 and every other coefficient 0 in lane 0, and
    lanes 1 and 2 zero (arbor-dwt's Beat format: a lane whose mask bit is 0
    is zero), and the pixels come back exactly. A rows-first forward or a
    columns-first inverse misses both."""
    cfg = idwt_cases.SMALLEST_EXAMPLE_CONFIG
    env = await start(dut, 4 * tile_cycles(cfg) + 5000)
    await env.begin(cfg)
    pixels = np.zeros((8, 8, 3), dtype=np.int64)
    pixels[0, 0, 0] = 2
    segment = env.round_trip_tile(cfg, "smallest example", SEED, pixels=pixels)
    env.pixel_source.start([segment])
    await wait_closed(env, segment.label, max_cycles=tile_cycles(cfg, 4))
    await env.finish()
    expected = idwt_cases.smallest_example_beats()
    crossed = [beat for _, beat in env.monitor.beats]
    assert len(crossed) == len(expected), f"{len(crossed)} beats crossed between the blocks, expected {len(expected)}"
    for index, (got, want) in enumerate(zip(crossed, expected, strict=True)):
        # Every lane: lane 0 the example's coefficient, lanes 1 and 2 (mask
        # bits 0 in GRAY) zero.
        assert want.data[1:] == (0, 0), "bench: the example's beats carry data in lanes 1 and 2"
        fields = ("lanes", "level", "band", "row", "col", "last", "abort")
        same = tuple(got.data) == tuple(want.data) and all(getattr(got, name) == getattr(want, name) for name in fields)
        assert same, f"beat {index}: {got}, expected data {want.data} with the tags of {want}"
    await env.check_both_sticky(STICKY_TILE_DONE, "smallest example")
    await check_counts(env, 1, 0, "smallest example")
