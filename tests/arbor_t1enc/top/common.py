"""Steps shared by the top-level cocotb tests of arbor_t1enc: start-up, the
block groups of the case list, blocks with a wrong cb_last or an
out-of-range sample, waits on ports, and the register checks after reset.
"""

import numpy as np
from cocotb.triggers import RisingEdge

from arbor_t1enc.model import t1_model as tm
from arbor_t1enc.tb.apb_regs import (
    ID_VALUE,
    REG_BLOCK_CNT,
    REG_ERROR_CNT,
    REG_ID,
    REG_IRQ_EN,
    REG_PARAM,
    REG_STATUS,
    REG_STICKY,
    REG_VERSION,
    VERSION_VALUE,
)
from arbor_t1enc.tb.env import Block, T1Env
from cases import t1enc_cases as cases


def block_cycles(blocks, slowdown=1.0):
    """Generous cycle allowance of a list of blocks: every pass visiting every
    sample and stripe column, plus loads and records."""
    total = 0
    for block in blocks:
        desc = block.desc
        total += 3 * desc.samples + 400
        if block.values is not None:
            planes = int(np.bitwise_or.reduce(np.abs(block.values).reshape(-1))).bit_length()
            total += (3 * planes + 1) * (desc.samples + desc.width * ((desc.height + 3) // 4)) + 60 * planes
    return int(total * slowdown) + 5000


async def start_env(dut, watchdog_cycles, gap_prob=0.0, seed=1):
    env = T1Env(dut, gap_prob, seed)
    env.start_watchdog(watchdog_cycles)
    await env.reset()
    return env


# ---------------------------------------------------------------------------
# Block groups of the case list
# ---------------------------------------------------------------------------


def examples():
    """The worked examples of the specification."""
    out = []
    for orient in (tm.ORIENT_LL, tm.ORIENT_HH):
        out.append(("example_2x2_" + tm.ORIENT_NAMES[orient], np.array([[5, -3], [0, 1]]), orient, 0))
    for style in (0, tm.STYLE_SEGMARK, tm.STYLE_TERMALL):
        out.append((f"example_1x4_{cases.style_name(style)}", np.array([[0], [0], [-2], [0]]), tm.ORIENT_LL, style))
    return out


def group_cases(name):
    if name == "sizes":
        return cases.size_cases()
    if name == "orients":
        return cases.orient_cases()
    if name == "kinds":
        return [case for case in cases.kind_cases() if case.name != "full_scale_64x64"]
    if name == "full_scale":
        return [case for case in cases.kind_cases() if case.name == "full_scale_64x64"]
    if name == "styles":
        return cases.style_cases()
    if name == "trunc":
        return cases.truncation_cases()
    raise ValueError(f"unknown group {name}")


GROUPS = ["sizes", "orients", "kinds", "full_scale", "styles", "trunc"]


def group_blocks(env, name):
    """The blocks of a group, the input format alternating between sign-magnitude
    and two's complement from block to block."""
    blocks = []
    for index, case in enumerate(group_cases(name)):
        values = cases.make_values(case, env.mag_w)
        fmt = index % 2
        blocks.append(env.block(values, case.orient, case.style, fmt, f"{case.name} ({cases.style_name(case.style)}, fmt {fmt})"))
    if name == "trunc":
        for label, values, orient, style in examples():
            blocks.append(env.block(values, orient, style, tm.FMT_SIGN_MAG, label))
    return blocks


# ---------------------------------------------------------------------------
# Blocks with errors
# ---------------------------------------------------------------------------


def random_codes(rng, count, fmt, mag_w, bits=None):
    top = (1 << (bits or mag_w)) - 1
    return [tm.encode_sample(int(v), fmt, mag_w) for v in rng.integers(-top, top + 1, size=count)]


def short_block(rng, desc, count, mag_w, label):
    """cb_last on sample `count` < W x H."""
    data = random_codes(rng, count, desc.fmt, mag_w)
    return Block(label, desc, [tm.Beat(d, int(i == count - 1)) for i, d in enumerate(data)])


def long_block(rng, desc, extra, mag_w, label):
    """W x H samples without cb_last, then `extra` more, the last with cb_last."""
    count = desc.samples + extra
    data = random_codes(rng, count, desc.fmt, mag_w)
    return Block(label, desc, [tm.Beat(d, int(i == count - 1)) for i, d in enumerate(data)])


def range_block(rng, desc, positions, mag_w, label, count=None, last_at=None):
    """Two's complement samples with -2^MAG_W at `positions`; cb_last at last_at
    (default: the block's end) among `count` samples."""
    count = count or desc.samples
    data = random_codes(rng, count, tm.FMT_TWOS, mag_w)
    for position in positions:
        data[position] = 1 << mag_w
    last_at = count - 1 if last_at is None else last_at
    return Block(label, desc, [tm.Beat(d, int(i == last_at)) for i, d in enumerate(data[: last_at + 1])])


def good_block(env, rng, label, width=None, height=None, bits=9, orient=None, style=0, fmt=None):
    width = width or int(rng.integers(1, 20))
    height = height or int(rng.integers(1, 20))
    top = (1 << bits) - 1
    values = rng.integers(-top, top + 1, size=(height, width))
    orient = int(rng.integers(0, 4)) if orient is None else orient
    fmt = int(rng.integers(0, 2)) if fmt is None else fmt
    return env.block(values, orient, style, fmt, label)


# ---------------------------------------------------------------------------
# Waits and register checks
# ---------------------------------------------------------------------------


async def wait_until(env, condition, max_cycles, what):
    for _ in range(max_cycles):
        if condition():
            return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"{what}: not reached within {max_cycles} cycles")


def reset_values(mag_w):
    return {
        REG_ID: ID_VALUE,
        REG_PARAM: tm.param_word(mag_w),
        REG_VERSION: VERSION_VALUE,
        REG_STATUS: 0,
        REG_STICKY: 0,
        REG_IRQ_EN: 0,
        REG_BLOCK_CNT: 0,
        REG_ERROR_CNT: 0,
    }


async def check_reset_values(env, what):
    for addr, value in reset_values(env.mag_w).items():
        got = await env.regs.read(addr)
        assert got == value, f"{what}: register {addr:#04x} reads {got:#010x}, expected {value:#010x}"
    assert int(env.dut.irq.value) == 0, f"{what}: irq high"
    assert int(env.dut.cw_valid.value) == 0, f"{what}: cw_valid high"


async def check_idle(env, what, cycles=50):
    """No descriptor queued: cb_ready stays low, STATUS reads 0. (A sample that
    waits for a descriptor is test_no_descriptor_wait's: once presented it
    must stay until it transfers.)"""
    for _ in range(cycles):
        await RisingEdge(env.dut.clk)
        assert int(env.dut.cb_ready.value) == 0, f"{what}: cb_ready high with no descriptor queued"
    status = await env.regs.status()
    assert status.raw == 0, f"{what}: STATUS {status.raw:#010x} when idle"
