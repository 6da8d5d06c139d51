"""Register access of arbor-dwt over APB (cocotbext-apb), named after the
register map of the specification, section Register map.
"""

import logging
from collections import namedtuple

from cocotbext.apb import ApbBus, ApbMaster

# Byte offsets (the specification, section Register map).
REG_ID = 0x00
REG_PARAM = 0x04
REG_CFG = 0x08
REG_SIZE = 0x0C
REG_CMD = 0x10
REG_STATUS = 0x14
REG_ACT_CFG = 0x18
REG_ACT_SIZE = 0x1C
REG_STICKY = 0x20
REG_IRQ_EN = 0x24
REG_TILE_CNT = 0x28
REG_ABORT_CNT = 0x2C
REG_VERSION = 0x30
MAPPED_OFFSETS = (
    REG_ID,
    REG_PARAM,
    REG_CFG,
    REG_SIZE,
    REG_CMD,
    REG_STATUS,
    REG_ACT_CFG,
    REG_ACT_SIZE,
    REG_STICKY,
    REG_IRQ_EN,
    REG_TILE_CNT,
    REG_ABORT_CNT,
    REG_VERSION,
)

ID_VALUE = 0x41445754  # "ADWT"
# Release 2.0 (the specification, Register map): the column-first order
# changed the coefficient stream incompatibly from release 1.0 (0x00000100),
# so MAJOR is 2. VERSION holds MAJOR in [15:8] and MINOR in [7:0].
VERSION_MAJOR = 2
VERSION_MINOR = 0
VERSION_VALUE = VERSION_MAJOR << 8 | VERSION_MINOR

CMD_START = 1 << 0
CMD_UPDATE = 1 << 1
CMD_ABORT = 1 << 2

STICKY_TILE_DONE = 1 << 0
STICKY_ABORT_DONE = 1 << 1
STICKY_CFG_ERR = 1 << 2
STICKY_START_ERR = 1 << 3
STICKY_SHORT_ERR = 1 << 4
STICKY_LONG_ERR = 1 << 5
STICKY_ALL = 0x3F

PHASE_IDLE = 0
PHASE_BOUND = 1
PHASE_LOAD = 2
PHASE_DISCARD = 3
PHASE_ROW = 4
PHASE_COL = 5
PHASE_DRAIN = 6
PHASE_MARK = 7
PHASE_NAMES = ("IDLE", "BOUND", "LOAD", "DISCARD", "ROW", "COL", "DRAIN", "MARK")

Status = namedtuple("Status", "busy pending phase level raw")
CfgFields = namedtuple("CfgFields", "enable signed rct gray levels raw")
SizeFields = namedtuple("SizeFields", "width height raw")
ParamFields = namedtuple("ParamFields", "pix_w coef_w levels_max log2_tile raw")


def encode_cfg(enable, signed, rct, gray, levels):
    return (
        (int(bool(enable)) << 0)
        | (int(bool(signed)) << 1)
        | (int(bool(rct)) << 2)
        | (int(bool(gray)) << 3)
        | ((levels & 0xF) << 8)
    )


def decode_cfg(value):
    return CfgFields(
        enable=value & 1,
        signed=(value >> 1) & 1,
        rct=(value >> 2) & 1,
        gray=(value >> 3) & 1,
        levels=(value >> 8) & 0xF,
        raw=value,
    )


def encode_size(width, height):
    return (width & 0xFFFF) | ((height & 0xFFFF) << 16)


def decode_size(value):
    return SizeFields(width=value & 0xFFFF, height=(value >> 16) & 0xFFFF, raw=value)


def cfg_word(cfg):
    """CFG register value of a model TileConfig."""
    return encode_cfg(cfg.enable, cfg.signed, cfg.rct, cfg.gray, cfg.levels)


def size_word(cfg):
    return encode_size(cfg.width, cfg.height)


class DwtRegs:
    """Named register accesses over one cocotbext-apb master on the "apb" port prefix.

    cocotbext-apb 1.1.0 checks PSLVERR itself in the access phase of every
    transfer against the error_expected argument and, on a difference, raises
    APBSlvErr from its bus task, which fails the running test.  Every access
    therefore takes error_expected; last_pslverr and last_rdata give what the
    port monitor saw on the bus for the most recent access.
    """

    def __init__(self, dut, clock, monitor):
        self.master = ApbMaster(ApbBus.from_prefix(dut, "apb"), clock, seednum=1)
        self.master.log.setLevel(logging.WARNING)
        self.master.return_int = True
        self.monitor = monitor

    # Raw accesses -----------------------------------------------------------
    async def read(self, offset, error_expected=False):
        value = await self.master.read(offset, error_expected=error_expected)
        return int(value)

    async def write(self, offset, value, strb=0xF, error_expected=False):
        await self.master.write(offset, value, strb=strb, error_expected=error_expected)

    def write_nowait(self, offset, value, strb=0xF):
        """Queue a write without waiting; used to place an access phase on a chosen edge."""
        self.master.write_nowait(offset, value, strb=strb)

    async def wait_idle(self):
        await self.master.wait()

    @property
    def last_access(self):
        return self.monitor.apb_accesses[-1] if self.monitor.apb_accesses else None

    @property
    def last_pslverr(self):
        return self.last_access.pslverr

    @property
    def last_rdata(self):
        return self.last_access.rdata

    # Named registers ----------------------------------------------------------
    async def read_id(self):
        return await self.read(REG_ID)

    async def read_version(self):
        return await self.read(REG_VERSION)

    async def read_param(self):
        value = await self.read(REG_PARAM)
        return ParamFields(
            pix_w=value & 0x1F,
            coef_w=(value >> 8) & 0x1F,
            levels_max=(value >> 16) & 0xF,
            log2_tile=(value >> 24) & 0xF,
            raw=value,
        )

    async def write_cfg(self, enable, signed, rct, gray, levels):
        await self.write(REG_CFG, encode_cfg(enable, signed, rct, gray, levels))

    async def read_cfg(self):
        return decode_cfg(await self.read(REG_CFG))

    async def write_size(self, width, height):
        await self.write(REG_SIZE, encode_size(width, height))

    async def read_size(self):
        return decode_size(await self.read(REG_SIZE))

    async def write_shadow(self, cfg):
        """Write the shadow set (CFG, then SIZE) of a model TileConfig."""
        await self.write(REG_CFG, cfg_word(cfg))
        await self.write(REG_SIZE, size_word(cfg))

    async def cmd(self, start=False, update=False, abort=False):
        value = (CMD_START if start else 0) | (CMD_UPDATE if update else 0) | (CMD_ABORT if abort else 0)
        await self.write(REG_CMD, value)

    async def cmd_start(self):
        await self.write(REG_CMD, CMD_START)

    async def cmd_update(self):
        await self.write(REG_CMD, CMD_UPDATE)

    async def cmd_abort(self):
        await self.write(REG_CMD, CMD_ABORT)

    async def read_status(self):
        value = await self.read(REG_STATUS)
        return Status(
            busy=value & 1,
            pending=(value >> 1) & 1,
            phase=(value >> 4) & 0x7,
            level=(value >> 8) & 0xF,
            raw=value,
        )

    async def read_act_cfg(self):
        return decode_cfg(await self.read(REG_ACT_CFG))

    async def read_act_size(self):
        return decode_size(await self.read(REG_ACT_SIZE))

    async def read_sticky(self):
        return await self.read(REG_STICKY)

    async def clear_sticky(self, mask=STICKY_ALL):
        await self.write(REG_STICKY, mask)

    async def read_irq_en(self):
        return await self.read(REG_IRQ_EN)

    async def write_irq_en(self, mask):
        await self.write(REG_IRQ_EN, mask)

    async def read_tile_cnt(self):
        return await self.read(REG_TILE_CNT)

    async def read_abort_cnt(self):
        return await self.read(REG_ABORT_CNT)

    async def wait_phase(self, accept, max_reads=10000):
        """Poll STATUS until accept(status) holds; return that status."""
        for _ in range(max_reads):
            status = await self.read_status()
            if accept(status):
                return status
        raise AssertionError(f"STATUS never reached the awaited state in {max_reads} reads (last {status})")
