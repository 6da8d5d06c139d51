"""Top-level environment of arbor_t1enc: clock, reset, watchdog, and the APB,
sample, word, monitor, scoreboard and cycle components joined together, with
the model supplying every expected word (t1_model.expected_stream: the load's
rules over the descriptors and beats, then each block through the modeller,
MQ coder and output unit).
"""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from arbor_t1enc.model import t1_decode as td
from arbor_t1enc.model import t1_model as tm
from arbor_t1enc.tb import cycles as cyc
from arbor_t1enc.tb.apb_regs import DescFeeder, T1Regs
from arbor_t1enc.tb.monitor import PortMonitor
from arbor_t1enc.tb.samples import SampleSource
from arbor_t1enc.tb.scoreboard import Scoreboard
from arbor_t1enc.tb.words import WordSink

CLOCK_PERIOD_PS = 2500  # 400 MHz


def plusarg_int(name, default):
    return int(cocotb.plusargs.get(name, default))


class Block:
    """One block the test sends: descriptor, beats and (for a good block) samples."""

    def __init__(self, label, desc, beats, values=None):
        self.label = label
        self.desc = desc
        self.beats = beats
        self.values = values


class T1Env:
    def __init__(self, dut, gap_prob=0.0, seed=1):
        self.dut = dut
        self.log = dut._log
        self.mag_w = plusarg_int("mag_w", tm.MAG_W_DEFAULT)
        width = len(dut.cb_data)
        assert width == self.mag_w + 1, f"cb_data is {width} bits, expected MAG_W + 1 = {self.mag_w + 1}"
        self.log.info(f"plusargs {sorted(cocotb.plusargs)}; before reset cw_data={dut.cw_data.value} apb_prdata={dut.apb_prdata.value}")
        # Under random initial state clk and rst_n start random too: both low
        # before the first evaluation, so no edge finds reset released.
        dut.rst_n.value = Immediate(0)
        dut.clk.value = Immediate(0)
        for name in ("apb_psel", "apb_penable", "apb_pwrite", "cb_valid", "cb_last"):
            getattr(dut, name).value = Immediate(0)
        Clock(dut.clk, CLOCK_PERIOD_PS, unit="ps").start()
        self.monitor = PortMonitor(dut, self.log)
        self.regs = T1Regs(dut, dut.clk)
        self.source = SampleSource(dut, self.monitor, gap_prob, seed)
        self.sink = WordSink(dut)
        self.scoreboard = Scoreboard(self.log)
        self.monitor.add_word_listener(self.scoreboard.on_word)
        self.expected = []  # (label, BlockResult) since the last reset
        self.take_base = 0
        self.end_base = 0
        self.word_base = 0
        self.seq_base = 0  # descriptors the load popped since reset, before this expectation
        self.cw_always_ready = True

    # Time -----------------------------------------------------------------------
    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def start_watchdog(self, cycles):
        async def watchdog():
            await Timer(cycles * CLOCK_PERIOD_PS, unit="ps")
            raise AssertionError(
                f"watchdog: test still running after {cycles} cycles; {len(self.monitor.samples)} samples taken; "
                f"{self.scoreboard.summary()}"
            )

        cocotb.start_soon(watchdog())

    async def reset(self, cycles=4):
        """rst_n low for `cycles` clock periods, asserted and released between edges;
        the blocks in flight are dropped from the scoreboard."""
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.source.stop()
        self.scoreboard.cut_by_reset()
        self.expected = []
        await self.cycles(cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.take_base = len(self.monitor.token_takes)
        self.end_base = len(self.monitor.block_end_takes)
        self.word_base = len(self.monitor.words)
        self.seq_base = 0
        await RisingEdge(self.dut.clk)

    # Blocks -----------------------------------------------------------------------
    def block(self, values, orient=tm.ORIENT_LL, style=0, fmt=tm.FMT_SIGN_MAG, label=None):
        values = np.asarray(values, dtype=np.int64)
        height, width = values.shape
        desc = tm.Descriptor(width, height, orient, style, fmt)
        label = label or f"{width}x{height}"
        return Block(label, desc, tm.block_beats(values, fmt, self.mag_w), values)

    def expect(self, blocks):
        """The model's words of these blocks as the load ends them; every good
        block's model words are decoded first (the model checks itself)."""
        descs = [block.desc for block in blocks]
        beats = [beat for block in blocks for beat in block.beats]
        tokens, consumed = tm.load_stream(descs, beats, self.mag_w)
        assert consumed == len(beats), f"bench: the model leaves {len(beats) - consumed} beats"
        assert len(tokens) == len(blocks), f"bench: the model ends {len(tokens)} of {len(blocks)} blocks"
        results = []
        for block, token in zip(blocks, tokens):
            # Sequence numbers count every descriptor popped since reset.
            result = tm.code_token(token._replace(seq=(token.seq + self.seq_base) & 0xFF))
            if not result.marker:
                assert block.values is not None, f"bench: {block.label} is a good block without samples"
                td.check_result(result, block.values)
            expected = self.scoreboard.expect(block.label, result, block.values if not result.marker else None)
            self.expected.append((block.label, result, expected))
            results.append(result)
        self.seq_base += len(tokens)
        return results

    async def send(self, blocks, feed=True):
        """Expect, then queue the descriptors (through the feeder) and the samples."""
        results = self.expect(blocks)
        feeder = DescFeeder(self.regs, [block.desc for block in blocks])
        task = cocotb.start_soon(feeder.run(clock=self.dut.clk)) if feed else None
        for block in blocks:
            self.source.add(block.beats)
        return results, task

    async def run(self, blocks, settle=64):
        """Send blocks and wait for all their words."""
        results, task = await self.send(blocks)
        await task
        await self.finish(settle)
        return results

    # Backpressure --------------------------------------------------------------------
    def sink_random(self, probability, seed):
        self.cw_always_ready = False
        self.sink.random_ready(probability, seed)

    def sink_pattern(self, segments, repeat=True):
        self.cw_always_ready = False
        self.sink.pattern(segments, repeat)

    def sink_hold(self):
        self.cw_always_ready = False
        self.sink.hold_low()

    # End of test ---------------------------------------------------------------------
    async def finish(self, settle=64):
        await self.scoreboard.wait_done()
        await self.source.wait_done()
        await self.cycles(settle)
        self.scoreboard.check()
        assert not self.monitor.errors, "port monitor: " + "; ".join(self.monitor.errors[:5])

    async def check_sticky(self, expected, what, clear=True):
        sticky = await self.regs.sticky()
        assert sticky == expected, f"{what}: STICKY {sticky:#04x}, expected {expected:#04x}"
        if clear and sticky:
            await self.regs.clear_sticky(sticky)

    async def check_counts(self, blocks, markers, what):
        counts = await self.regs.counts()
        assert counts == (blocks, markers), f"{what}: BLOCK_CNT, ERROR_CNT {counts}, expected {(blocks, markers)}"

    def report_cycles(self, check=True):
        """Print every block's cycles beside the bound; with check (and cw_ready
        always high) a block above its bound fails the test."""
        takes = self.monitor.token_takes[self.take_base :]
        ends = self.monitor.block_end_takes[self.end_base :]
        figures = []
        previous_end = None
        for index, (label, result, expected) in enumerate(self.expected):
            if index >= len(takes) or index >= len(ends):
                raise AssertionError(f"cycle monitor: {label} has no token take or OP_BLOCK_END take")
            figure = cyc.block_cycles(label, result, takes[index], ends[index], previous_end, self.mag_w)
            self.log.info(cyc.describe(figure, check and self.cw_always_ready))
            figures.append(figure)
            previous_end = expected.done_cycle
        if check and self.cw_always_ready:
            missed = [f for f in figures if f.used > f.allowed]
            assert not missed, "cycle bound missed: " + "; ".join(f"{f.label} {f.used} > {f.allowed}" for f in missed)
        return figures
