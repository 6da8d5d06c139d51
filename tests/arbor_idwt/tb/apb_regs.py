"""Register access of arbor_idwt over APB (cocotbext-apb), named after the
register map of the block's specification, section Register map.

The map shares arbor-dwt's offsets 0x00 to 0x2C and the CFG, SIZE, CMD and
STATUS layouts, so arbor-dwt's register helper is reused; this block adds
VERSION, its own ID and an eleven-bit STICKY layout.
"""

import logging

from cocotbext.apb import ApbBus, ApbMaster

from arbor_dwt.tb.apb_regs import (  # noqa: F401 (re-exported for the tests)
    CMD_ABORT,
    CMD_START,
    CMD_UPDATE,
    PHASE_BOUND,
    PHASE_COL,
    PHASE_DISCARD,
    PHASE_DRAIN,
    PHASE_IDLE,
    PHASE_LOAD,
    PHASE_MARK,
    PHASE_NAMES,
    PHASE_ROW,
    REG_ABORT_CNT,
    REG_ACT_CFG,
    REG_ACT_SIZE,
    REG_CFG,
    REG_CMD,
    REG_ID,
    REG_IRQ_EN,
    REG_PARAM,
    REG_SIZE,
    REG_STATUS,
    REG_STICKY,
    REG_TILE_CNT,
    DwtRegs,
    decode_cfg,
    decode_size,
    encode_cfg,
    encode_size,
)
from arbor_dwt.tb.apb_regs import MAPPED_OFFSETS as DWT_MAPPED_OFFSETS

REG_VERSION = 0x30
MAPPED_OFFSETS = (*DWT_MAPPED_OFFSETS, REG_VERSION)

ID_VALUE = 0x41494457  # "AIDW"
VERSION_VALUE = 0x100  # major 1, minor 0

# STICKY and IRQ_EN bits (the specification, STICKY table).
STICKY_TILE_DONE = 1 << 0
STICKY_ABORT_DONE = 1 << 1
STICKY_CFG_ERR = 1 << 2
STICKY_START_ERR = 1 << 3
STICKY_DUP_ERR = 1 << 4
STICKY_TAG_ERR = 1 << 5
STICKY_LANE_ERR = 1 << 6
STICKY_SHORT_ERR = 1 << 7
STICKY_LONG_ERR = 1 << 8
STICKY_MARK_ERR = 1 << 9
STICKY_CLIP = 1 << 10
STICKY_ALL = (1 << 11) - 1
# The six causes of a discarded tile; exactly one is set per discard.
STICKY_CAUSES = (
    STICKY_DUP_ERR | STICKY_TAG_ERR | STICKY_LANE_ERR | STICKY_SHORT_ERR | STICKY_LONG_ERR | STICKY_MARK_ERR
)
STICKY_NAMES = {
    STICKY_TILE_DONE: "TILE_DONE",
    STICKY_ABORT_DONE: "ABORT_DONE",
    STICKY_CFG_ERR: "CFG_ERR",
    STICKY_START_ERR: "START_ERR",
    STICKY_DUP_ERR: "DUP_ERR",
    STICKY_TAG_ERR: "TAG_ERR",
    STICKY_LANE_ERR: "LANE_ERR",
    STICKY_SHORT_ERR: "SHORT_ERR",
    STICKY_LONG_ERR: "LONG_ERR",
    STICKY_MARK_ERR: "MARK_ERR",
    STICKY_CLIP: "CLIP",
}


def sticky_names(value):
    """'TILE_DONE|CLIP' style text of a STICKY value."""
    names = [name for bit, name in STICKY_NAMES.items() if value & bit]
    return "|".join(names) if names else "0"


def cfg_word(cfg):
    """CFG register value of a configuration (fields enable, signed, rct, gray, levels)."""
    return encode_cfg(cfg.enable, cfg.signed, cfg.rct, cfg.gray, cfg.levels)


def size_word(cfg):
    return encode_size(cfg.width, cfg.height)


class IdwtRegs(DwtRegs):
    """arbor-dwt's named register accesses on this block's map, on one
    cocotbext-apb master whose port prefix is `prefix` (the round-trip
    harness has two APB slaves)."""

    def __init__(self, dut, clock, monitor, prefix="apb"):
        self.master = ApbMaster(ApbBus.from_prefix(dut, prefix), clock, seednum=1)
        self.master.log.setLevel(logging.WARNING)
        self.master.return_int = True
        self.monitor = monitor

    async def read_version(self):
        return await self.read(REG_VERSION)

    async def clear_sticky(self, mask=STICKY_ALL):
        await self.write(REG_STICKY, mask)
