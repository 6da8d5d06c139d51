"""Register access of arbor_t1enc over APB, named after the register map of
its specification: a cocotbext-apb master for the top-level tests (with a
descriptor feeder that keeps the queue from overflowing), and a
cycle-exact pin driver for the register unit's timing tests.
"""

import logging
from collections import namedtuple

from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from arbor_t1enc.model import t1_model as tm

# Byte offsets (the specification, section Register map).
REG_ID = 0x00
REG_PARAM = 0x04
REG_VERSION = 0x08
REG_DESC = 0x0C
REG_STATUS = 0x10
REG_STICKY = 0x14
REG_IRQ_EN = 0x18
REG_BLOCK_CNT = 0x1C
REG_ERROR_CNT = 0x20
MAPPED_OFFSETS = (REG_ID, REG_PARAM, REG_VERSION, REG_DESC, REG_STATUS, REG_STICKY, REG_IRQ_EN, REG_BLOCK_CNT, REG_ERROR_CNT)
READ_ONLY = (REG_ID, REG_PARAM, REG_VERSION, REG_STATUS, REG_BLOCK_CNT, REG_ERROR_CNT)

ID_VALUE = 0x41543145  # "AT1E"
VERSION_VALUE = 0x00000100  # major 1, minor 0

STICKY_BLOCK_DONE = 1 << 0
STICKY_MARKER_DONE = 1 << 1
STICKY_SHORT_ERR = 1 << 2
STICKY_LONG_ERR = 1 << 3
STICKY_RANGE_ERR = 1 << 4
STICKY_DESC_ERR = 1 << 5
STICKY_QFULL_ERR = 1 << 6
STICKY_ALL = 0x7F
STICKY_NAMES = {
    STICKY_BLOCK_DONE: "BLOCK_DONE",
    STICKY_MARKER_DONE: "MARKER_DONE",
    STICKY_SHORT_ERR: "SHORT_ERR",
    STICKY_LONG_ERR: "LONG_ERR",
    STICKY_RANGE_ERR: "RANGE_ERR",
    STICKY_DESC_ERR: "DESC_ERR",
    STICKY_QFULL_ERR: "QFULL_ERR",
}
CAUSE_STICKY = {tm.CAUSE_SHORT: STICKY_SHORT_ERR, tm.CAUSE_LONG: STICKY_LONG_ERR, tm.CAUSE_RANGE: STICKY_RANGE_ERR}

Status = namedtuple("Status", "busy load code qfull qcount plane ptype raw")


def decode_status(value):
    return Status(
        busy=value & 1,
        load=(value >> 1) & 1,
        code=(value >> 2) & 1,
        qfull=(value >> 3) & 1,
        qcount=(value >> 4) & 0x7,
        plane=(value >> 8) & 0x1F,
        ptype=(value >> 16) & 0x3,
        raw=value,
    )


def sticky_of_causes(cause):
    bits = 0
    for cause_bit, sticky in CAUSE_STICKY.items():
        if cause & cause_bit:
            bits |= sticky
    return bits


def sticky_names(value):
    return "+".join(name for bit, name in STICKY_NAMES.items() if value & bit) or "none"


def unmapped_offsets():
    """Every byte address of the 8-bit APB space that the map does not list."""
    return [addr for addr in range(256) if addr not in MAPPED_OFFSETS]


class T1Regs:
    """Named register accesses over one cocotbext-apb master on the "apb" prefix.

    cocotbext-apb 1.1.0 checks PSLVERR in the access phase of every transfer
    against error_expected and raises from its bus task on a difference,
    which fails the running test.
    """

    def __init__(self, dut, clock):
        self.master = ApbMaster(ApbBus.from_prefix(dut, "apb"), clock, seednum=1)
        self.master.log.setLevel(logging.WARNING)
        self.master.return_int = True

    async def read(self, offset, error_expected=False):
        return int(await self.master.read(offset, error_expected=error_expected))

    async def write(self, offset, value, strb=0xF, error_expected=False):
        await self.master.write(offset, value, strb=strb, error_expected=error_expected)

    async def push(self, desc, error_expected=False):
        word = desc if isinstance(desc, int) else desc.word()
        await self.write(REG_DESC, word, error_expected=error_expected)

    async def status(self):
        return decode_status(await self.read(REG_STATUS))

    async def sticky(self):
        return await self.read(REG_STICKY)

    async def clear_sticky(self, mask=STICKY_ALL):
        await self.write(REG_STICKY, mask)

    async def counts(self):
        return await self.read(REG_BLOCK_CNT), await self.read(REG_ERROR_CNT)


class DescFeeder:
    """Pushes descriptors in order, each only when STATUS shows a free queue
    entry (only the block pops, so QCOUNT cannot rise between the read and the
    push): no push meets a full queue."""

    def __init__(self, regs, descs):
        self.regs = regs
        self.descs = list(descs)
        self.pushed = 0

    async def run(self, poll_gap=8, clock=None):
        for desc in self.descs:
            while True:
                status = await self.regs.status()
                if status.qcount < tm.QUEUE_DEPTH:
                    break
                if clock is not None:
                    for _ in range(poll_gap):
                        await RisingEdge(clock)
            await self.regs.push(desc)
            self.pushed += 1


Access = namedtuple("Access", "setup_cycle access_cycle rdata pslverr pready")


class ApbPins:
    """A cycle-exact APB4 requester: the setup phase starts right after the
    rising edge the caller is at, the access phase one cycle later; PREADY,
    PSLVERR and PRDATA are sampled at the falling edge of the access phase.
    Cycle numbers are the caller's counter of rising edges (self.edges)."""

    def __init__(self, dut):
        self.dut = dut
        self.edges = 0
        self.idle()

    def idle(self):
        dut = self.dut
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_paddr.value = 0
        dut.apb_pwdata.value = 0
        dut.apb_pstrb.value = 0

    async def edge(self):
        await RisingEdge(self.dut.clk)
        self.edges += 1

    async def access(self, addr, write=False, wdata=0, strb=0xF, chain=False):
        """One transfer; call just after a rising edge. Returns after the edge that
        ends the access phase, with the bus idle unless chain is set."""
        dut = self.dut
        setup = self.edges
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = addr
        dut.apb_pwdata.value = wdata if write else 0
        dut.apb_pstrb.value = strb if write else 0
        await self.edge()
        dut.apb_penable.value = 1
        await FallingEdge(dut.clk)
        pready = int(dut.apb_pready.value)
        pslverr = int(dut.apb_pslverr.value)
        rdata = int(dut.apb_prdata.value)
        await self.edge()
        if not chain:
            self.idle()
        return Access(setup, setup + 1, rdata, pslverr, pready)

    async def read(self, addr):
        return await self.access(addr)

    async def write(self, addr, value, strb=0xF):
        return await self.access(addr, True, value, strb)
