"""Port monitor of the arbor_idwt top level: samples every port once per
cycle, records pixel, coefficient and APB transfers with their cycle
numbers, checks the valid/ready rule on the pixel stream (the block's duty)
and the marker format, and derives the cycle figures of the specification,
section Cycle budget.
"""

from collections import namedtuple

import cocotb
from cocotb.triggers import FallingEdge

from arbor_dwt.model.dwt_model import Beat, unpack_coef_data
from arbor_dwt.tb.monitor import ApbAccess

PixelTransfer = namedtuple("PixelTransfer", "cycle data last abort")
TileTiming = namedtuple(
    "TileTiming",
    "index beats first_beat last_beat load_ready_cycles pixels first_pixel last_pixel "
    "latency next_coef_ready coef_ready_rise next_first_beat",
)


def unpack_pixel(word, pix_w):
    """pix_data word to the three raw lane codes (lane i at [i*PIX_W +: PIX_W])."""
    mask = (1 << pix_w) - 1
    return tuple((int(word) >> (lane * pix_w)) & mask for lane in range(3))


class PortMonitor:
    """Samples the ports in the middle of every cycle (at the falling edge).

    Every output of the block comes from a flop and the bench drives inputs
    just after the rising edge, so the values seen at the falling edge are
    the ones the next rising edge samples. A transfer seen in cycle c happens
    on the rising edge that ends cycle c; cycles count clock periods from the
    start of the test. `apb_prefix` names the APB port group (the round-trip
    harness has two).
    """

    def __init__(self, dut, coef_w, pix_w, log, apb_prefix="apb", irq_name="irq"):
        self.dut = dut
        self.log = log
        self.coef_w = coef_w
        self.pix_w = pix_w
        self.cycle = 0
        self.pixel_listeners = []
        self.beat_listeners = []
        self.pixels = []  # PixelTransfer
        self.beats = []  # (cycle, Beat)
        self.apb_accesses = []
        self.irq_changes = []
        self.coef_ready_intervals = []  # [first cycle high, last cycle high]
        self.pixel_waits = []  # (first cycle, cycles) of pix_valid high with pix_ready low
        self.errors = []
        self.reset_cycles = 0
        self._coef_ready_prev = 0
        self._irq_prev = None
        self._stalled_pixel = None
        self.waiting_since = None  # first cycle of the current wait of a presented pixel
        apb_names = ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "prdata", "pready", "pslverr")
        self._apb = {name: getattr(dut, f"{apb_prefix}_{name}") for name in apb_names}
        self.irq = getattr(dut, irq_name)
        self.clk = dut.clk
        self.rst_n = dut.rst_n
        self.pix = (dut.pix_valid, dut.pix_ready, dut.pix_data, dut.pix_last, dut.pix_abort)
        self.coef_valid = dut.coef_valid
        self.coef_ready = dut.coef_ready
        self.coef_payload = (
            dut.coef_data,
            dut.coef_lanes,
            dut.coef_level,
            dut.coef_band,
            dut.coef_row,
            dut.coef_col,
            dut.coef_last,
            dut.coef_abort,
        )
        self._task = cocotb.start_soon(self._run())

    def error(self, message):
        if len(self.errors) < 20:
            self.log.error(message)
        self.errors.append(message)

    def add_pixel_listener(self, callback):
        self.pixel_listeners.append(callback)

    def add_beat_listener(self, callback):
        self.beat_listeners.append(callback)

    def decode_beat(self, payload):
        data, lanes, level, band, row, col, last, abort = payload
        return Beat(unpack_coef_data(data, self.coef_w), lanes, level, band, row, col, last, abort)

    async def _run(self):
        falling = FallingEdge(self.clk)
        while True:
            await falling
            self.cycle += 1
            cycle = self.cycle
            if not int(self.rst_n.value):
                self._sample_in_reset(cycle)
                continue
            self.reset_cycles = 0
            self._sample_pixels(cycle)
            self._sample_coef(cycle)
            if int(self._apb["psel"].value) and int(self._apb["penable"].value):
                self._sample_apb(cycle)
            irq = int(self.irq.value)
            if irq != self._irq_prev:
                self.irq_changes.append((cycle, irq))
                self._irq_prev = irq

    def _sample_in_reset(self, cycle):
        # Control flops reset asynchronously: after the first cycle of reset
        # every handshake output must be low (the first may still show a random
        # initial state that no edge of rst_n has cleared yet).
        self.reset_cycles += 1
        self._coef_ready_prev = 0
        self._stalled_pixel = None
        self.waiting_since = None
        if self.reset_cycles >= 2:
            for handle in (self.pix[0], self.coef_ready, self.irq):
                if int(handle.value):
                    self.error(f"cycle {cycle}: {handle._name} high during reset")
        irq = int(self.irq.value)
        if irq != self._irq_prev:
            self.irq_changes.append((cycle, irq))
            self._irq_prev = irq

    def _sample_pixels(self, cycle):
        valid_handle, ready_handle, data_handle, last_handle, abort_handle = self.pix
        valid = int(valid_handle.value)
        ready = int(ready_handle.value)
        if self._stalled_pixel is not None:
            if not valid:
                self.error(f"cycle {cycle}: pix_valid dropped before the pixel transferred")
            else:
                payload = (int(data_handle.value), int(last_handle.value), int(abort_handle.value))
                if payload != self._stalled_pixel:
                    self.error(f"cycle {cycle}: pixel payload changed while stalled: {self._stalled_pixel} -> {payload}")
        if not valid:
            self._stalled_pixel = None
            self._end_wait(cycle)
            return
        payload = (int(data_handle.value), int(last_handle.value), int(abort_handle.value))
        if not ready:
            self._stalled_pixel = payload
            if self.waiting_since is None:
                self.waiting_since = cycle
            return
        self._stalled_pixel = None
        self._end_wait(cycle)
        word, last, abort = payload
        transfer = PixelTransfer(cycle, unpack_pixel(word, self.pix_w), last, abort)
        if abort and (not last or word):
            self.error(f"cycle {cycle}: pix_abort with pix_last {last} and pix_data {word:#x} (marker format)")
        self.pixels.append(transfer)
        for callback in self.pixel_listeners:
            callback(transfer)

    def _end_wait(self, cycle):
        if self.waiting_since is not None:
            self.pixel_waits.append((self.waiting_since, cycle - self.waiting_since))
            self.waiting_since = None

    def _sample_coef(self, cycle):
        ready = int(self.coef_ready.value)
        if ready and not self._coef_ready_prev:
            self.coef_ready_intervals.append([cycle, cycle])
        elif ready:
            self.coef_ready_intervals[-1][1] = cycle
        self._coef_ready_prev = ready
        if ready and int(self.coef_valid.value):
            beat = self.decode_beat(tuple(int(handle.value) for handle in self.coef_payload))
            self.beats.append((cycle, beat))
            for callback in self.beat_listeners:
                callback(beat, cycle)

    def _sample_apb(self, cycle):
        apb = self._apb
        write = int(apb["pwrite"].value)
        if not int(apb["pready"].value):
            self.error(f"cycle {cycle}: apb_pready low in an access phase (no wait states expected)")
        self.apb_accesses.append(
            ApbAccess(
                cycle=cycle,
                addr=int(apb["paddr"].value),
                write=write,
                wdata=int(apb["pwdata"].value) if write else None,
                strb=int(apb["pstrb"].value) if write else None,
                rdata=None if write else int(apb["prdata"].value),
                pslverr=int(apb["pslverr"].value),
            )
        )

    # Derived figures ----------------------------------------------------------
    def longest_pixel_wait(self, first=0, last=None):
        """Longest run of cycles with a pixel waiting (pix_valid high, pix_ready low) starting in first .. last."""
        waits = [length for start, length in self.pixel_waits if start >= first and (last is None or start <= last)]
        return max(waits, default=0)

    def coef_ready_cycles_between(self, first, last):
        total = 0
        for rise, fall in self.coef_ready_intervals:
            low, high = max(rise, first), min(fall, last)
            if high >= low:
                total += high - low + 1
        return total

    def next_coef_ready(self, cycle):
        """First cycle at or after `cycle` with coef_ready high (None if none)."""
        for rise, fall in self.coef_ready_intervals:
            if fall >= cycle:
                return max(rise, cycle)
        return None

    def coef_ready_rise_after(self, cycle):
        """First cycle of the first coef_ready interval that starts after `cycle` (None if none)."""
        for rise, _ in self.coef_ready_intervals:
            if rise > cycle:
                return rise
        return None

    def tiles(self, since=0):
        """Good tiles after cycle `since`: (beats [(cycle, Beat)], pixel cycles),
        beat group k (split after each coef_last) paired with pixel group k
        (split after each pix_last without abort). Only for streams without
        markers."""
        beat_groups, current = [], []
        for cycle, beat in self.beats:
            if cycle <= since:
                continue
            current.append((cycle, beat))
            if beat.last:
                beat_groups.append(current)
                current = []
        pixel_groups, pixels = [], []
        for transfer in self.pixels:
            if transfer.cycle <= since:
                continue
            pixels.append(transfer.cycle)
            if transfer.last:
                pixel_groups.append(pixels)
                pixels = []
        return list(zip(beat_groups, pixel_groups))

    def tile_timings(self, since=0):
        """Cycle figures of every good tile after `since` (the Cycle budget's
        measures): load span and coef_ready, last beat to last pixel, the next
        coef_ready after the final pixel and the next tile's first beat."""
        timings = []
        groups = self.tiles(since)
        for index, (beats, pixel_cycles) in enumerate(groups):
            first_beat, last_beat = beats[0][0], beats[-1][0]
            next_first = groups[index + 1][0][0][0] if index + 1 < len(groups) else None
            timings.append(
                TileTiming(
                    index=index,
                    beats=len(beats),
                    first_beat=first_beat,
                    last_beat=last_beat,
                    load_ready_cycles=self.coef_ready_cycles_between(first_beat, last_beat),
                    pixels=len(pixel_cycles),
                    first_pixel=pixel_cycles[0],
                    last_pixel=pixel_cycles[-1],
                    latency=pixel_cycles[-1] - last_beat,
                    next_coef_ready=self.next_coef_ready(pixel_cycles[-1]),
                    coef_ready_rise=self.coef_ready_rise_after(last_beat),
                    next_first_beat=next_first,
                )
            )
        return timings
