"""Top-level environment of arbor_idwt: clock, reset, cycle watchdog, and the
APB, coefficient source, pixel sink, port monitor and scoreboard joined
together, with the block's reference model supplying every expected pixel.
"""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge

from arbor_dwt.tb.env import CLOCK_PERIOD_PS, DwtEnv, describe_cfg, plusarg_int, with_changes  # noqa: F401 (with_changes re-exported)
from arbor_idwt.model import idwt_model
from arbor_idwt.model.idwt_model import IdwtParams
from arbor_idwt.tb.apb_regs import IdwtRegs, sticky_names
from arbor_idwt.tb.coefs import CoefSource, beat_run
from arbor_idwt.tb.monitor import PortMonitor
from arbor_idwt.tb.pixels import PixelSink
from arbor_idwt.tb.scoreboard import Scoreboard

# Targets of a 64 x 64 tile at three levels with pix_ready high (the
# specification, section Cycle budget).
BUDGET_LAST_BEAT_TO_LAST_PIXEL = 12000
BUDGET_BOUNDARY = 16
BUDGET_CHANGE_COST = 16

# Cycles a test waits after an event before it reads STICKY.
STICKY_SETTLE = 4


class IdwtEnv(DwtEnv):
    """The bench of one arbor_idwt, on arbor-dwt's environment (time, watchdog,
    active-set check, end of test). apb_prefix and irq_name name its APB port
    group and interrupt; drive_coefs False leaves the coefficient port to
    another driver (the round-trip harness's arbor_dwt)."""

    def __init__(self, dut, apb_prefix="apb", irq_name="irq", drive_coefs=True):
        self.dut = dut
        self.log = dut._log
        self.pix_w = plusarg_int("pix_w", 8)
        # The build's MAX_TILE and LEVELS_MAX, so that the model and the port
        # widths follow the parameter set the simulator was built with.
        self.params = IdwtParams(
            pix_w=self.pix_w, max_tile=plusarg_int("max_tile", 64), levels_max=plusarg_int("levels_max", 3)
        )
        self.check_port_widths()
        # Under +verilator+rand+reset+2 these show the random initial state.
        self.log.info(f"plusargs {sorted(cocotb.plusargs)}; before reset pix_data={dut.pix_data.value}")
        # Under random initial state clk and rst_n start random too: force both
        # low before the first evaluation, so no edge finds reset released.
        dut.rst_n.value = Immediate(0)
        dut.clk.value = Immediate(0)
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        self.monitor = PortMonitor(dut, self.params.coef_w, self.pix_w, self.log, apb_prefix, irq_name)
        self.regs = IdwtRegs(dut, dut.clk, self.monitor, apb_prefix)
        self.source = CoefSource(dut, self.params.coef_w) if drive_coefs else None
        self.sink = PixelSink(dut)
        self.scoreboard = Scoreboard(self.log)
        self.monitor.add_pixel_listener(self.scoreboard.on_pixel)
        self.tile_labels = []

    def check_port_widths(self):
        dut, params = self.dut, self.params
        widths = {
            "pix_data": params.pix_bus_w,
            "coef_data": params.coef_bus_w,
            "coef_level": params.level_w,
            "coef_row": params.pos_w,
            "coef_col": params.pos_w,
        }
        for name, width in widths.items():
            actual = len(getattr(dut, name))
            assert actual == width, f"port {name} is {actual} bits, expected {width} for {params}"

    # Reset ------------------------------------------------------------------------
    async def reset(self, cycles=4, on_assert=None):
        """rst_n low for `cycles` clock periods, asserted and released between
        edges; on_assert() is called one cycle into the reset, once the port
        monitor has taken the last transfers before it."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        if self.source is not None:
            self.source.stop()
        await self.cycles(1)
        if on_assert is not None:
            on_assert()
        await self.cycles(cycles - 1)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    # Model ------------------------------------------------------------------------
    def check_legal(self, cfg):
        assert idwt_model.is_legal(cfg, self.params), f"bench error: {describe_cfg(cfg)} is not a legal set"

    def decode(self, beats, cfg):
        """The model's outcome of one tile's beats (all of them one tile)."""
        self.check_legal(cfg)
        outcome, rest = idwt_model.decode_tile(beats, cfg, self.params)
        assert not rest, f"bench error: {len(rest)} beats after the end of one tile"
        return outcome

    def forward_beats(self, pixels, cfg, order=idwt_model.ORDER_EMISSION, order_seed=idwt_model.ORDER_SEED):
        """arbor-dwt's beats of an image in the given order; the model must
        rebuild the image from them exactly."""
        self.check_legal(cfg)
        beats = idwt_model.tile_beats(pixels, cfg, self.params, order, order_seed)
        outcome = self.decode(beats, cfg)
        assert outcome.status == "done" and np.array_equal(
            outcome.codes, idwt_model.expected_pixels(pixels, cfg)
        ), f"bench error: the model does not rebuild the image of {describe_cfg(cfg)}"
        return beats

    def expect_beats(self, beats, cfg, label):
        """Expect the pixel stream of one good tile's beats; return the model's outcome."""
        outcome = self.decode(beats, cfg)
        assert outcome.status == "done", f"bench error: tile '{label}' is {outcome.status}, not a good tile"
        self.scoreboard.expect_tile(outcome.stream, label, width=cfg.width)
        self.tile_labels.append(label)
        return outcome

    def run_of(self, beats, cfg, label, gap_prob=0.0, seed=1, hold_tail=0):
        """Expect one good tile of these beats and return the run that sends it
        (its `expected` is the model's outcome)."""
        run = beat_run(beats, label, gap_prob, seed, hold_tail)
        run.expected = self.expect_beats(beats, cfg, label)
        return run

    def tile(self, pixels, cfg, label, order=idwt_model.ORDER_EMISSION, order_seed=idwt_model.ORDER_SEED, **run_args):
        """A good tile from an image through arbor-dwt's forward model."""
        return self.run_of(self.forward_beats(pixels, cfg, order, order_seed), cfg, label, **run_args)

    def expect_stream(self, beats, cfgs, label, aborted=()):
        """Expect every tile of a beat stream (errors included) as the model
        decodes it; return the outcomes. Tiles are labelled '<label> #i'."""
        outcomes, _ = idwt_model.decode_stream(beats, cfgs, self.params, aborted)
        for index, outcome in enumerate(outcomes):
            name = f"{label} #{index}"
            if outcome.status == "done":
                self.scoreboard.expect_tile(outcome.stream, name, width=outcome.cfg.width)
            elif outcome.status in ("discarded", "aborted"):
                self.scoreboard.expect_marker(name)
            else:
                continue
            self.tile_labels.append(name)
        return outcomes

    # Registers ----------------------------------------------------------------------
    async def check_sticky(self, expected, what, clear=True):
        # A read set up in the cycle of an event's pulse may still show the
        # bit before it; the events checked here are a few cycles old.
        await self.cycles(STICKY_SETTLE)
        sticky = await self.regs.read_sticky()
        assert sticky == expected, (
            f"{what}: STICKY = {sticky:#05x} ({sticky_names(sticky)}), expected {expected:#05x} ({sticky_names(expected)})"
        )
        if clear and sticky:
            await self.regs.clear_sticky(sticky)

    # End of test ----------------------------------------------------------------------
    def report_cycles(self, since=0, labels=None):
        """Log the cycle figures of every good tile beside the targets; return them."""
        timings = self.monitor.tile_timings(since)
        labels = labels or self.tile_labels
        for timing in timings:
            label = labels[timing.index] if timing.index < len(labels) else f"tile {timing.index}"
            load_span = timing.last_beat - timing.first_beat + 1
            boundary = "-" if timing.next_coef_ready is None else f"{timing.next_coef_ready - timing.last_pixel}"
            gap = "-" if timing.next_first_beat is None else f"{timing.next_first_beat - timing.last_beat}"
            if timing.coef_ready_rise is not None:
                boundary += f" (coef_ready rose at final pixel {timing.coef_ready_rise - timing.last_pixel:+d})"
            self.log.info(
                f"cycles {label}: {timing.beats} beats in {load_span} cycles, coef_ready high "
                f"{timing.load_ready_cycles} of them (target one beat per clock); last beat to last pixel "
                f"{timing.latency:,} (target <= {BUDGET_LAST_BEAT_TO_LAST_PIXEL:,} for 64x64 L3); final pixel "
                f"to coef_ready {boundary} (target <= {BUDGET_BOUNDARY}); last beat to next first beat {gap}"
            )
        return timings
