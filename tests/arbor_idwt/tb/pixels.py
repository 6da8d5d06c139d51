"""Pixel sink of the arbor_idwt top level: drives pix_ready always high, low,
random at a fixed seed, in a repeating pattern, or low for a given number of
cycles once a pixel is waiting (a whole tile row and more). The transfers
themselves are taken by the port monitor.

arbor-dwt's coefficient sink drives its ready the same ways; its patterns
are reused on pix_ready.
"""

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from arbor_dwt.tb.coefs import CoefSink


class PixelSink(CoefSink):
    def __init__(self, dut, ready=None):
        self.dut = dut
        self.clk = dut.clk
        self.ready = dut.pix_ready if ready is None else ready
        self.valid = dut.pix_valid
        self._task = None
        self.stalls = []  # (first cycle low, cycles) of every stall_when_waiting
        self.always_ready()

    def stall_when_waiting(self, monitor, after_pixels, cycles, then_random=None):
        """Once `after_pixels` pixels have transferred and the next is waiting
        (pix_valid high), hold pix_ready low for `cycles` cycles, then high
        (or random at (probability, seed) = then_random)."""
        self._stop_pattern()
        self._task = cocotb.start_soon(self._stall(monitor, after_pixels, cycles, then_random))

    async def _stall(self, monitor, after_pixels, cycles, then_random):
        self.ready.value = 1
        while True:
            await FallingEdge(self.clk)
            if len(monitor.pixels) >= after_pixels:
                break
        # Low from the next rising edge on; the pixel presented then waits.
        await RisingEdge(self.clk)
        self.ready.value = 0
        await FallingEdge(self.clk)
        while not int(self.valid.value):
            await FallingEdge(self.clk)
        self.stalls.append((monitor.cycle, cycles))
        for _ in range(cycles - 1):
            await RisingEdge(self.clk)
        await RisingEdge(self.clk)
        if then_random is None:
            self.ready.value = 1
        else:
            probability, seed = then_random
            self._task = cocotb.start_soon(self._random(probability, seed))
