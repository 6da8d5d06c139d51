"""Coefficient sink of the arbor-dwt top level: drives coef_ready always high,
random at a fixed seed, or low for long stretches, and keeps every beat that
transferred with its cycle number (beats are taken by the port monitor).
"""

import random

import cocotb
from cocotb.triggers import RisingEdge


class CoefSink:
    def __init__(self, dut, monitor):
        self.dut = dut
        self.clk = dut.clk
        self.ready = dut.coef_ready
        self.beats = []  # (cycle, Beat)
        self._task = None
        monitor.add_beat_listener(self._collect)
        self.always_ready()

    def _collect(self, beat, cycle):
        self.beats.append((cycle, beat))

    def _stop_pattern(self):
        if self._task is not None and not self._task.done():
            self._task.cancel()
        self._task = None

    def always_ready(self):
        self._stop_pattern()
        self.ready.value = 1

    def hold_low(self):
        """coef_ready low until another mode is chosen."""
        self._stop_pattern()
        self.ready.value = 0

    def random_ready(self, ready_prob, seed):
        self._stop_pattern()
        self._task = cocotb.start_soon(self._random(ready_prob, seed))

    def pattern(self, segments, repeat=True):
        """segments: (ready level, cycles) pairs, e.g. [(0, 64), (1, 8), (0, 500)]."""
        self._stop_pattern()
        self._task = cocotb.start_soon(self._pattern(list(segments), repeat))

    async def _random(self, ready_prob, seed):
        rng = random.Random(seed)
        while True:
            await RisingEdge(self.clk)
            self.ready.value = int(rng.random() < ready_prob)

    async def _pattern(self, segments, repeat):
        while True:
            for level, cycles in segments:
                await RisingEdge(self.clk)
                self.ready.value = level
                for _ in range(cycles - 1):
                    await RisingEdge(self.clk)
            if not repeat:
                break
        await RisingEdge(self.clk)
        self.ready.value = 1
