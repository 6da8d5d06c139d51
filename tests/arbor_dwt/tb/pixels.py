"""Pixel source of the arbor-dwt top level: drives pix_valid, pix_data and
pix_last in raster order under the valid/ready rule, one pixel per clock or
with random valid gaps, and builds tiles with a wrong pix_last for error tests.
"""

import random
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import Event, FallingEdge, RisingEdge
from arbor_dwt.model.dwt_model import pack_pixel


def pack_pixels(pixels, pix_w):
    """Raster-order pix_data words of an (H, W, 3) array of raw P-bit codes
    (a code that does not fit PIX_W bits is an error, not wrapped)."""
    return [pack_pixel(codes, pix_w) for codes in np.asarray(pixels, dtype=np.int64).reshape(-1, 3)]


@dataclass
class Segment:
    """Pixels sent back to back; last_flags[i] is pix_last of words[i]."""

    words: list
    last_flags: list
    label: str = ""
    gap_prob: float = 0.0
    seed: int = 1
    hold_tail: int = 0  # trailing pixels held back until release_tail()
    tail_released: Event = field(default_factory=Event)
    tail_waiting: Event = field(default_factory=Event)
    tail_delay: int = 0
    expected: list = None  # the model's beats when the segment is a good tile

    def release_tail(self, delay_edges):
        """Drive the held pixels, back to back, after delay_edges (at least 1) rising edges."""
        self.tail_delay = delay_edges
        self.tail_released.set()


def tile_segment(pixels, pix_w, label="", gap_prob=0.0, seed=1, hold_tail=0):
    words = pack_pixels(pixels, pix_w)
    flags = [0] * len(words)
    flags[-1] = 1
    return Segment(words, flags, label, gap_prob, seed, hold_tail)


def short_segment(pixels, pix_w, count, label="", gap_prob=0.0, seed=1):
    """The first `count` pixels of a tile, pix_last on the last of them (early pix_last)."""
    words = pack_pixels(pixels, pix_w)[:count]
    flags = [0] * count
    flags[-1] = 1
    return Segment(words, flags, label, gap_prob, seed)


def long_segment(pixels, pix_w, extra_words, label="", gap_prob=0.0, seed=1):
    """A whole tile without pix_last, then extra_words, pix_last on the final one (late pix_last)."""
    words = pack_pixels(pixels, pix_w) + list(extra_words)
    flags = [0] * len(words)
    flags[-1] = 1
    return Segment(words, flags, label, gap_prob, seed)


class PixelSource:
    """Drives segments one after another; holds each pixel until pix_ready."""

    def __init__(self, dut):
        self.dut = dut
        self.clk = dut.clk
        self.valid = dut.pix_valid
        self.data = dut.pix_data
        self.last = dut.pix_last
        self.sent = 0
        self.busy = False
        self._task = None
        self.idle()

    def idle(self):
        self.valid.value = 0
        self.last.value = 0
        self.data.value = 0

    def start(self, segments):
        """Send the segments in the background; await wait_done() for the end."""
        # Withdrawing a presented pixel would break the valid/ready rule.
        assert self.done, "bench: pixel source restarted while still sending"
        self.stop()
        self._done = Event()
        self._task = cocotb.start_soon(self._send_all(list(segments)))

    def stop(self):
        if self._task is not None and not self._task.done():
            self._task.cancel()
        self._task = None
        self.busy = False
        self.idle()

    async def wait_done(self):
        await self._done.wait()

    @property
    def done(self):
        return self._task is None or self._task.done()

    async def _send_all(self, segments):
        # Every pixel is presented just after a rising edge, so that the
        # falling-edge sample of pix_ready decides the very edge it meets.
        self.busy = True
        await RisingEdge(self.clk)
        for segment in segments:
            await self._send(segment)
        self.idle()
        self.busy = False
        self._done.set()

    async def _put(self, word, last):
        """Present one pixel and hold it until it transfers."""
        self.valid.value = 1
        self.data.value = word
        self.last.value = last
        while True:
            await FallingEdge(self.clk)
            taken = int(self.dut.pix_ready.value)
            await RisingEdge(self.clk)
            if taken:
                self.sent += 1
                return

    async def _send(self, segment):
        rng = random.Random(segment.seed)
        count = len(segment.words)
        free = count - segment.hold_tail
        for index in range(count):
            if index == free:
                self.idle()
                segment.tail_waiting.set()
                await segment.tail_released.wait()
                for _ in range(max(1, segment.tail_delay)):
                    await RisingEdge(self.clk)
            elif segment.gap_prob and index < free:
                while rng.random() < segment.gap_prob:
                    self.idle()
                    await RisingEdge(self.clk)
            await self._put(segment.words[index], segment.last_flags[index])
