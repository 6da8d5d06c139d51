"""Top-level environment of arbor-dwt: clock, reset, cycle watchdog, and the
APB, pixel, coefficient, monitor and scoreboard components joined together,
with the reference model supplying every expected beat.
"""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from arbor_dwt.model.dwt_model import Params, TileConfig, expected_beats, is_legal, reconstruct
from arbor_dwt.tb.apb_regs import DwtRegs
from arbor_dwt.tb.coefs import CoefSink
from arbor_dwt.tb.monitor import PortMonitor
from arbor_dwt.tb.pixels import PixelSource, tile_segment
from arbor_dwt.tb.scoreboard import Scoreboard

CLOCK_PERIOD_PS = 2500  # 400 MHz

# Cycle budget of a 64 x 64 tile at three levels (the specification, section
# Cycle budget).
BUDGET_LAST_PIXEL_TO_FINAL_BEAT = 12000
BUDGET_BOUNDARY = 16


def plusarg_int(name, default):
    value = cocotb.plusargs.get(name, default)
    return int(value)


def with_changes(cfg, **changes):
    """A TileConfig like cfg with some fields replaced."""
    fields = dict(
        width=cfg.width,
        height=cfg.height,
        levels=cfg.levels,
        signed=cfg.signed,
        rct=cfg.rct,
        gray=cfg.gray,
        enable=cfg.enable,
    )
    fields.update(changes)
    return TileConfig(**fields)


def describe_cfg(cfg):
    mode = "gray" if cfg.gray else ("rct" if cfg.rct else "bypass")
    sign = "signed" if cfg.signed else "unsigned"
    enable = "" if cfg.enable else " disabled"
    return f"{cfg.width}x{cfg.height} L{cfg.levels} {mode} {sign}{enable}"


class DwtEnv:
    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.pix_w = plusarg_int("pix_w", 8)
        # The build's MAX_TILE and LEVELS_MAX, so that the model and the port
        # widths follow the parameter set the simulator was built with.
        self.max_tile = plusarg_int("max_tile", 64)
        self.levels_max = plusarg_int("levels_max", 3)
        self.params = Params(pix_w=self.pix_w, max_tile=self.max_tile, levels_max=self.levels_max)
        self.check_port_widths()
        # Under +verilator+rand+reset+2 these show the random initial state.
        self.log.info(
            f"plusargs {sorted(cocotb.plusargs)}; before reset coef_data={dut.coef_data.value} "
            f"apb_prdata={dut.apb_prdata.value}"
        )
        # Under random initial state clk and rst_n start random too: force both
        # low before the first evaluation, so no edge finds reset released.
        dut.rst_n.value = Immediate(0)
        dut.clk.value = Immediate(0)
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        self.monitor = PortMonitor(dut, self.params.coef_w, self.log)
        self.regs = DwtRegs(dut, dut.clk, self.monitor)
        self.source = PixelSource(dut)
        self.sink = CoefSink(dut, self.monitor)
        self.scoreboard = Scoreboard(self.log)
        self.monitor.add_beat_listener(self.scoreboard.on_beat)
        self.tile_labels = []

    def check_port_widths(self):
        dut, params = self.dut, self.params
        widths = {
            "pix_data": 3 * params.pix_w,
            "coef_data": 3 * params.coef_w,
            "coef_level": params.level_w,
            "coef_row": params.pos_w,
            "coef_col": params.pos_w,
            "apb_paddr": 8,
            "apb_prdata": 32,
        }
        for name, width in widths.items():
            actual = len(getattr(dut, name))
            assert actual == width, f"port {name} is {actual} bits, expected {width} for {params}"

    # Time -----------------------------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def start_watchdog(self, cycles):
        """Fail the test if it is still running after `cycles` clock periods."""

        async def watchdog():
            await Timer(cycles * CLOCK_PERIOD_PS, unit="ps")
            raise AssertionError(
                f"watchdog: test still running after {cycles} cycles; "
                f"{len(self.monitor.pixels)} pixels taken\n{self.scoreboard.summary()}"
            )

        cocotb.start_soon(watchdog())

    async def reset(self, cycles=4):
        """rst_n low for `cycles` clock periods, asserted and released between edges."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.source.stop()
        await self.cycles(cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    # Model ------------------------------------------------------------------------
    def expected(self, pixels, cfg):
        """The model's beats of one tile, after checking that the model's
        inverse rebuilds the input exactly from them."""
        assert is_legal(cfg, self.params), f"bench error: {describe_cfg(cfg)} is not a legal set"
        beats = expected_beats(pixels, cfg, self.params)
        assert len(beats) == cfg.width * cfg.height
        rebuilt = reconstruct(beats, cfg, self.params)
        lanes = 1 if cfg.gray else 3
        original = np.asarray(pixels, dtype=np.int64)[:, :, :lanes]
        assert np.array_equal(rebuilt[:, :, :lanes], original), (
            f"model inverse does not rebuild the input of {describe_cfg(cfg)}"
        )
        return beats

    def expect_tile(self, pixels, cfg, label):
        beats = self.expected(pixels, cfg)
        self.scoreboard.expect_tile(beats, label)
        self.tile_labels.append(label)
        return beats

    def tile(self, pixels, cfg, label, gap_prob=0.0, seed=1, hold_tail=0):
        """Expect one good tile and return the segment that sends it."""
        segment = tile_segment(pixels, self.pix_w, label, gap_prob, seed, hold_tail)
        segment.expected = self.expect_tile(pixels, cfg, label)
        return segment

    # Registers ----------------------------------------------------------------------
    async def begin(self, cfg):
        """Write the shadow set and START."""
        await self.regs.write_shadow(cfg)
        await self.regs.cmd_start()

    async def check_active(self, cfg, what):
        act_cfg = await self.regs.read_act_cfg()
        act_size = await self.regs.read_act_size()
        expected = (
            int(cfg.enable),
            int(cfg.signed),
            int(cfg.rct),
            int(cfg.gray),
            cfg.levels,
            cfg.width,
            cfg.height,
        )
        got = (
            act_cfg.enable,
            act_cfg.signed,
            act_cfg.rct,
            act_cfg.gray,
            act_cfg.levels,
            act_size.width,
            act_size.height,
        )
        assert got == expected, (
            f"{what}: active set (enable, signed, rct, gray, levels, width, height) = {got}, expected {expected}"
        )

    async def check_sticky(self, expected, what, clear=True):
        sticky = await self.regs.read_sticky()
        assert sticky == expected, f"{what}: STICKY = {sticky:#04x}, expected {expected:#04x}"
        if clear and sticky:
            await self.regs.clear_sticky(sticky)

    # End of test ----------------------------------------------------------------------
    async def finish(self, settle=64):
        """Wait for every expected tile, let the ports settle, then check all."""
        await self.scoreboard.wait_done()
        await self.cycles(settle)
        self.scoreboard.check()
        assert not self.monitor.errors, "port monitor: " + "; ".join(self.monitor.errors[:5])

    def report_cycles(self, since=0, labels=None):
        """Log the cycle figures of every tile beside the targets; return them."""
        timings = self.monitor.tile_timings(since)
        labels = labels or self.tile_labels
        for timing in timings:
            label = labels[timing.index] if timing.index < len(labels) else f"tile {timing.index}"
            load_cycles = timing.last_pixel - timing.first_pixel + 1
            one_per_clock = "yes" if load_cycles == timing.pixels else "no"
            latency = "-" if timing.final_beat is None else f"{timing.final_beat - timing.last_pixel:,}"
            boundary = "-" if timing.boundary is None else f"{timing.boundary}"
            rise = "" if timing.ready_rise is None else f", pix_ready rose at final beat {timing.ready_rise:+d}"
            self.log.info(
                f"cycles {label}: {timing.pixels} pixels in {load_cycles} cycles "
                f"(one per clock: {one_per_clock}, target 1 pixel/clock), "
                f"pix_ready high {timing.ready_cycles} cycles; "
                f"last pixel to final beat {latency} (target <= {BUDGET_LAST_PIXEL_TO_FINAL_BEAT:,} "
                f"for 64x64 L3); final beat to pix_ready {boundary} (target <= {BUDGET_BOUNDARY}){rise}"
            )
        return timings
