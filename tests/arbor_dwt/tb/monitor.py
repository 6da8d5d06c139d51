"""Port monitor of the arbor-dwt top level: samples every port once per cycle,
records pixel, coefficient and APB transfers with their cycle numbers, checks
the valid/ready hold rule on the coefficient stream and derives the cycle
figures of the specification, section Cycle budget.
"""

from collections import namedtuple

import cocotb
from cocotb.triggers import FallingEdge

from arbor_dwt.model.dwt_model import Beat, unpack_coef_data

ApbAccess = namedtuple("ApbAccess", "cycle addr write wdata strb rdata pslverr")
PixelTransfer = namedtuple("PixelTransfer", "cycle last")
TileTiming = namedtuple(
    "TileTiming",
    "index pixels first_pixel last_pixel ready_cycles final_beat boundary ready_rise",
)


class PortMonitor:
    """Samples the ports in the middle of every cycle (at the falling edge).

    All outputs of the block come from flops and the bench drives inputs just
    after the rising edge, so the values seen at the falling edge are the ones
    the next rising edge samples.  A transfer seen in cycle c happens on the
    rising edge that ends cycle c; cycle numbers are counted in clock periods
    from the start of the test.
    """

    def __init__(self, dut, coef_w, log):
        self.dut = dut
        self.log = log
        self.coef_w = coef_w
        self.cycle = 0
        self.beat_listeners = []
        self.pixels = []
        self.beats = []  # (cycle, Beat)
        self.apb_accesses = []
        self.irq_changes = []
        self.ready_intervals = []  # [first cycle high, last cycle high]
        self.errors = []
        self.reset_cycles = 0
        self._ready_prev = 0
        self._irq_prev = None
        self._stalled_payload = None
        self._handles()
        self._task = cocotb.start_soon(self._run())

    def _handles(self):
        dut = self.dut
        self.clk = dut.clk
        self.rst_n = dut.rst_n
        self.pix_valid = dut.pix_valid
        self.pix_ready = dut.pix_ready
        self.pix_last = dut.pix_last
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
        self.apb_psel = dut.apb_psel
        self.apb_penable = dut.apb_penable
        self.apb_pready = dut.apb_pready
        self.irq = dut.irq

    def error(self, message):
        self.log.error(message)
        self.errors.append(message)

    def add_beat_listener(self, callback):
        self.beat_listeners.append(callback)

    def decode_beat(self, payload):
        data, lanes, level, band, row, col, last, abort = payload
        return Beat(
            data=unpack_coef_data(data, self.coef_w),
            lanes=lanes,
            level=level,
            band=band,
            row=row,
            col=col,
            last=last,
            abort=abort,
        )

    def _read_payload(self):
        return tuple(int(handle.value) for handle in self.coef_payload)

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

            ready = int(self.pix_ready.value)
            if ready and not self._ready_prev:
                self.ready_intervals.append([cycle, cycle])
            elif ready:
                self.ready_intervals[-1][1] = cycle
            self._ready_prev = ready
            if ready and int(self.pix_valid.value):
                self.pixels.append(PixelTransfer(cycle, int(self.pix_last.value)))

            self._sample_coef(cycle)

            if int(self.apb_psel.value) and int(self.apb_penable.value):
                self._sample_apb(cycle)

            irq = int(self.irq.value)
            if irq != self._irq_prev:
                self.irq_changes.append((cycle, irq))
                self._irq_prev = irq

    def _sample_in_reset(self, cycle):
        # Control flops reset asynchronously: after the first cycle of reset
        # every handshake output must be low (the first cycle may still show a
        # random initial state that no edge of rst_n has cleared yet).
        self.reset_cycles += 1
        self._ready_prev = 0
        self._stalled_payload = None
        if self.reset_cycles >= 2:
            for name in ("pix_ready", "coef_valid", "irq"):
                if int(getattr(self, name).value):
                    self.error(f"cycle {cycle}: {name} high during reset")
        irq = int(self.irq.value)
        if irq != self._irq_prev:
            self.irq_changes.append((cycle, irq))
            self._irq_prev = irq

    def _sample_coef(self, cycle):
        valid = int(self.coef_valid.value)
        if self._stalled_payload is not None:
            if not valid:
                self.error(f"cycle {cycle}: coef_valid dropped before the beat transferred")
            else:
                payload = self._read_payload()
                if payload != self._stalled_payload:
                    self.error(
                        f"cycle {cycle}: coef payload changed while stalled: "
                        f"{self.decode_beat(self._stalled_payload)} -> {self.decode_beat(payload)}"
                    )
        if not valid:
            self._stalled_payload = None
            return
        payload = self._read_payload()
        if int(self.coef_ready.value):
            self._stalled_payload = None
            beat = self.decode_beat(payload)
            self.beats.append((cycle, beat))
            for callback in self.beat_listeners:
                callback(beat, cycle)
        else:
            self._stalled_payload = payload

    def _sample_apb(self, cycle):
        dut = self.dut
        write = int(dut.apb_pwrite.value)
        if not int(self.apb_pready.value):
            self.error(f"cycle {cycle}: apb_pready low in an access phase (no wait states expected)")
        self.apb_accesses.append(
            ApbAccess(
                cycle=cycle,
                addr=int(dut.apb_paddr.value),
                write=write,
                wdata=int(dut.apb_pwdata.value) if write else None,
                strb=int(dut.apb_pstrb.value) if write else None,
                rdata=None if write else int(dut.apb_prdata.value),
                pslverr=int(dut.apb_pslverr.value),
            )
        )

    # Derived figures ------------------------------------------------------------
    def pixel_tiles(self, since=0):
        """Pixel transfers after cycle `since`, split at pix_last: lists of cycles."""
        tiles, current = [], []
        for transfer in self.pixels:
            if transfer.cycle <= since:
                continue
            current.append(transfer.cycle)
            if transfer.last:
                tiles.append(current)
                current = []
        if current:
            tiles.append(current)
        return tiles

    def beat_tiles(self, since=0):
        """Beats after cycle `since`, split after each beat with coef_last: lists of (cycle, Beat)."""
        tiles, current = [], []
        for cycle, beat in self.beats:
            if cycle <= since:
                continue
            current.append((cycle, beat))
            if beat.last:
                tiles.append(current)
                current = []
        if current:
            tiles.append(current)
        return tiles

    def ready_cycles_between(self, first, last):
        total = 0
        for rise, fall in self.ready_intervals:
            low, high = max(rise, first), min(fall, last)
            if high >= low:
                total += high - low + 1
        return total

    def next_ready_cycle(self, after):
        for rise, fall in self.ready_intervals:
            if fall > after:
                return max(rise, after + 1)
        return None

    def next_ready_rise(self, after):
        for rise, _ in self.ready_intervals:
            if rise > after:
                return rise
        return None

    def tile_timings(self, since=0):
        """Per tile (pixel group k paired with beat group k): the cycle figures."""
        timings = []
        pixel_groups = self.pixel_tiles(since)
        beat_groups = self.beat_tiles(since)
        for index, cycles in enumerate(pixel_groups):
            final_beat = None
            boundary = None
            ready_rise = None
            if index < len(beat_groups) and beat_groups[index][-1][1].last:
                final_beat = beat_groups[index][-1][0]
                next_ready = self.next_ready_cycle(final_beat)
                boundary = None if next_ready is None else next_ready - final_beat
                # pix_ready may rise for the next tile before the final beat
                # leaves the output FIFO: then this is negative.
                rise = self.next_ready_rise(cycles[-1])
                ready_rise = None if rise is None else rise - final_beat
            timings.append(
                TileTiming(
                    index=index,
                    pixels=len(cycles),
                    first_pixel=cycles[0],
                    last_pixel=cycles[-1],
                    ready_cycles=self.ready_cycles_between(cycles[0], cycles[-1]),
                    final_beat=final_beat,
                    boundary=boundary,
                    ready_rise=ready_rise,
                )
            )
        return timings
