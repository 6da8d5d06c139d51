"""Sample source of the arbor_t1enc top level: drives cb_valid, cb_data and
cb_last beat by beat under the valid/ready rule, one sample per clock or with
random idle cycles before a beat, from a queue the test fills before or
while it runs (the port monitor reports each transfer).
"""

import random
from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge

from arbor_t1enc.model import t1_model as tm


class SampleSource:
    def __init__(self, dut, monitor, gap_prob=0.0, seed=1):
        self.dut = dut
        self.monitor = monitor
        self.gap_prob = gap_prob
        self.rng = random.Random(seed)
        self.queue = deque()
        self.sent = 0
        self._presenting = False
        self._idle_event = Event()
        self._idle_event.set()
        self._task = None
        self.idle()

    def idle(self):
        self.dut.cb_valid.value = 0
        self.dut.cb_last.value = 0
        self.dut.cb_data.value = 0

    def add(self, beats):
        """Queue beats (t1_model.Beat) behind those already queued."""
        self.queue.extend(beats)
        self._idle_event.clear()
        if self._task is None or self._task.done():
            self._task = cocotb.start_soon(self._run())

    def stop(self):
        """Drop every queued beat and go idle (for a reset; the rule allows a
        withdrawn beat only with rst_n low)."""
        if self._task is not None and not self._task.done():
            self._task.cancel()
        self._task = None
        self.queue.clear()
        self._presenting = False
        self.idle()
        self._idle_event.set()

    @property
    def pending(self):
        return len(self.queue) + int(self._presenting)

    async def wait_done(self):
        await self._idle_event.wait()

    async def _run(self):
        # Beats are presented just after a rising edge; the monitor's sample of
        # the falling edge before the next edge says whether one transferred.
        dut = self.dut
        rng = self.rng
        while True:
            await RisingEdge(dut.clk)
            if self._presenting and self.monitor.sample_taken:
                self._presenting = False
                self.sent += 1
            if self._presenting:
                continue
            if not self.queue:
                self.idle()
                self._idle_event.set()
                return
            if self.gap_prob and rng.random() < self.gap_prob:
                dut.cb_valid.value = 0
                continue
            beat = self.queue.popleft()
            dut.cb_data.value = beat.data
            dut.cb_last.value = beat.last
            dut.cb_valid.value = 1
            self._presenting = True


def beats_of(values, fmt=tm.FMT_SIGN_MAG, mag_w=tm.MAG_W_DEFAULT):
    return tm.block_beats(values, fmt, mag_w)
