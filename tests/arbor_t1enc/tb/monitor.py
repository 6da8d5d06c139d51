"""Port monitor of the arbor_t1enc top level: samples the ports once per cycle
(at the falling edge), records sample and word transfers and APB accesses
with their cycle numbers, checks the valid/ready hold rule on the output
stream and the outputs held low in reset, and watches the internal block
handshakes the cycle model is measured on (the modeller taking a block
token, the MQ coder taking OP_BLOCK_END; the specification, section Cycle
model).
"""

from collections import namedtuple

import cocotb
from cocotb.triggers import FallingEdge

from arbor_t1enc.tb import codes

SampleTransfer = namedtuple("SampleTransfer", "cycle data last")
WordTransfer = namedtuple("WordTransfer", "cycle word")
ApbAccess = namedtuple("ApbAccess", "cycle addr write wdata rdata pslverr")

# Nets of the top level the cycle monitor reads: unit outputs named by the
# specification's unit interfaces.
PROBES = ("ld_blk_valid", "ctx_blk_ready", "ctx_mq_valid", "mq_ctx_ready", "ctx_mq_op", "ctx_active", "ld_active")


class PortMonitor:
    """Everything is sampled at the falling edge: the block's outputs come from
    flops and the bench drives inputs just after the rising edge, so the values
    seen are those the next rising edge samples. A transfer seen in cycle c
    happens on the rising edge that ends cycle c."""

    def __init__(self, dut, log):
        self.dut = dut
        self.log = log
        self.cycle = 0
        self.samples = []
        self.words = []
        self.apb_accesses = []
        self.irq_changes = []
        self.errors = []
        self.word_listeners = []
        self.token_takes = []  # cycles the modeller took a block token
        self.block_end_takes = []  # cycles the MQ coder took OP_BLOCK_END
        self.coding_cycles = []  # (first, last) cycle of each ctx_active interval
        self.sample_taken = False  # the bench's beat transferred in the latest cycle
        self.sample_waits = []  # cycles with cb_valid high and cb_ready low
        self.in_reset = 0
        self._stalled = None
        self._irq = None
        self._active_since = None
        missing = [name for name in PROBES if not hasattr(dut, name)]
        if missing:
            raise AssertionError(f"top-level nets of the unit interfaces not found: {missing}")
        self._probe = {name: getattr(dut, name) for name in PROBES}
        self._task = cocotb.start_soon(self._run())

    def error(self, message):
        if len(self.errors) < 50:
            self.log.error(message)
        self.errors.append(message)

    def add_word_listener(self, callback):
        self.word_listeners.append(callback)

    async def _run(self):
        dut = self.dut
        falling = FallingEdge(dut.clk)
        probe = self._probe
        while True:
            await falling
            self.cycle += 1
            cycle = self.cycle
            if not int(dut.rst_n.value):
                self._in_reset(cycle)
                continue
            self.in_reset = 0

            cb_valid = int(dut.cb_valid.value)
            taken = bool(cb_valid and int(dut.cb_ready.value))
            self.sample_taken = taken
            if cb_valid and not taken:
                self.sample_waits.append(cycle)
            if taken:
                self.samples.append(SampleTransfer(cycle, int(dut.cb_data.value), int(dut.cb_last.value)))

            valid = int(dut.cw_valid.value)
            if valid or self._stalled is not None:
                payload = (int(dut.cw_data.value), int(dut.cw_rec.value), int(dut.cw_bytes.value), int(dut.cw_last.value))
                if self._stalled is not None:
                    if not valid:
                        self.error(f"cycle {cycle}: cw_valid dropped before the word transferred")
                    elif payload != self._stalled:
                        self.error(f"cycle {cycle}: cw payload changed while stalled: {self._stalled} -> {payload}")
                if valid and int(dut.cw_ready.value):
                    self._stalled = None
                    word = codes.word_of(*payload)
                    self.words.append(WordTransfer(cycle, word))
                    for callback in self.word_listeners:
                        callback(word, cycle)
                else:
                    self._stalled = payload if valid else None

            if int(probe["ld_blk_valid"].value) and int(probe["ctx_blk_ready"].value):
                self.token_takes.append(cycle)
            if int(probe["ctx_mq_valid"].value) and int(probe["mq_ctx_ready"].value):
                if int(probe["ctx_mq_op"].value) == codes.OP_BLOCK_END:
                    self.block_end_takes.append(cycle)
            active = int(probe["ctx_active"].value)
            if active and self._active_since is None:
                self._active_since = cycle
            elif not active and self._active_since is not None:
                self.coding_cycles.append((self._active_since, cycle - 1))
                self._active_since = None

            if int(dut.apb_psel.value) and int(dut.apb_penable.value):
                write = int(dut.apb_pwrite.value)
                self.apb_accesses.append(
                    ApbAccess(
                        cycle,
                        int(dut.apb_paddr.value),
                        write,
                        int(dut.apb_pwdata.value) if write else None,
                        None if write else int(dut.apb_prdata.value),
                        int(dut.apb_pslverr.value),
                    )
                )
                if not int(dut.apb_pready.value):
                    self.error(f"cycle {cycle}: apb_pready low in an access phase")

            irq = int(dut.irq.value)
            if irq != self._irq:
                self.irq_changes.append((cycle, irq))
                self._irq = irq

    def _in_reset(self, cycle):
        # Control flops reset asynchronously: from the second cycle of reset on
        # every handshake output and irq must be low.
        self.in_reset += 1
        self.sample_taken = False
        self._stalled = None
        if self._active_since is not None:
            self.coding_cycles.append((self._active_since, cycle - 1))
            self._active_since = None
        if self.in_reset >= 2:
            for name in ("cb_ready", "cw_valid", "irq"):
                if int(getattr(self.dut, name).value):
                    self.error(f"cycle {cycle}: {name} high during reset")

    # Derived figures ------------------------------------------------------------
    def sample_blocks(self, since=0):
        """Sample transfer cycles after cycle `since`, split at cb_last."""
        groups, current = [], []
        for transfer in self.samples:
            if transfer.cycle <= since:
                continue
            current.append(transfer.cycle)
            if transfer.last:
                groups.append(current)
                current = []
        if current:
            groups.append(current)
        return groups

    def record_ends(self, since=0):
        """Cycles of the words with cw_last after cycle `since`."""
        return [transfer.cycle for transfer in self.words if transfer.cycle > since and transfer.word.last]

    def coding_at(self, cycle):
        """True if the modeller held a block in that cycle."""
        for first, last in self.coding_cycles:
            if first <= cycle <= last:
                return True
        return self._active_since is not None and cycle >= self._active_since
