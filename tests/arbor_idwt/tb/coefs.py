"""Coefficient beat source of the arbor_idwt top level: drives coef_valid and
the beat fields in runs of beats under the valid/ready rule, one beat per
clock or with random valid gaps at a fixed seed, and can hold a run's final
beats back to place them on a chosen cycle.

arbor-dwt's pixel source does the same for pixel words; its run handling
(segments, gaps, held tails) is reused and only the port driving differs.
"""

from cocotb.triggers import FallingEdge, RisingEdge

from arbor_dwt.tb.pixels import PixelSource, Segment
from arbor_idwt.model.idwt_model import pack_coef_data


def beat_run(beats, label="", gap_prob=0.0, seed=1, hold_tail=0):
    """A run of beats sent back to back (gaps at gap_prob); the last
    hold_tail beats wait for release_tail()."""
    beats = list(beats)
    return Segment(beats, [int(beat.last) for beat in beats], label, gap_prob, seed, hold_tail)


class CoefSource(PixelSource):
    """Drives runs of beats one after another; holds each beat until coef_ready."""

    def __init__(self, dut, coef_w):
        self.coef_w = coef_w
        self.fields = (
            dut.coef_data,
            dut.coef_lanes,
            dut.coef_level,
            dut.coef_band,
            dut.coef_row,
            dut.coef_col,
            dut.coef_last,
            dut.coef_abort,
        )
        self.ready = dut.coef_ready
        super().__init__(dut)
        self.valid = dut.coef_valid

    def idle(self):
        self.dut.coef_valid.value = 0
        for handle in self.fields:
            handle.value = 0

    async def _put(self, beat, last):
        """Present one beat and hold it until it transfers (last is the beat's own flag)."""
        payload = (
            pack_coef_data(beat.data, self.coef_w),
            int(beat.lanes),
            int(beat.level),
            int(beat.band),
            int(beat.row),
            int(beat.col),
            int(last),
            int(beat.abort),
        )
        self.dut.coef_valid.value = 1
        for handle, value in zip(self.fields, payload, strict=True):
            handle.value = value
        while True:
            await FallingEdge(self.clk)
            taken = int(self.ready.value)
            await RisingEdge(self.clk)
            if taken:
                self.sent += 1
                return
