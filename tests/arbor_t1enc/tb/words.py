"""Word sink of the arbor_t1enc top level: drives cw_ready always high,
random at a fixed seed, in a pattern of (level, cycles) stretches, or low
until told otherwise (words are taken by the port monitor).
"""

import random

import cocotb
from cocotb.triggers import RisingEdge


class WordSink:
    def __init__(self, dut):
        self.dut = dut
        self._task = None
        self.always_ready()

    def _stop_pattern(self):
        if self._task is not None and not self._task.done():
            self._task.cancel()
        self._task = None

    def always_ready(self):
        self._stop_pattern()
        self.dut.cw_ready.value = 1

    def hold_low(self):
        self._stop_pattern()
        self.dut.cw_ready.value = 0

    def random_ready(self, probability, seed):
        self._stop_pattern()
        self._task = cocotb.start_soon(self._random(probability, seed))

    def pattern(self, segments, repeat=True):
        """segments: (ready level, cycles) pairs, e.g. [(0, 5000), (1, 3), (0, 64)]."""
        self._stop_pattern()
        self._task = cocotb.start_soon(self._pattern(list(segments), repeat))

    async def _random(self, probability, seed):
        rng = random.Random(seed)
        while True:
            await RisingEdge(self.dut.clk)
            self.dut.cw_ready.value = int(rng.random() < probability)

    async def _pattern(self, segments, repeat):
        while True:
            for level, cycles in segments:
                await RisingEdge(self.dut.clk)
                self.dut.cw_ready.value = level
                for _ in range(cycles - 1):
                    await RisingEdge(self.dut.clk)
            if not repeat:
                break
        await RisingEdge(self.dut.clk)
        self.dut.cw_ready.value = 1
