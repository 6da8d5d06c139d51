"""Top-level cocotb tests of arbor_t1enc's blocks, every word checked against
the model and every block's own words decoded back to its samples: the
groups of the case list (sizes, orientations, sample kinds, full scale,
style sets, truncation cases and the worked examples), each group's blocks
back to back through the descriptor queue, with every block's cycles
printed beside the cycle model and checked against it.
"""

import cocotb
import numpy as np

from arbor_t1enc.tb.apb_regs import STICKY_BLOCK_DONE
from arbor_t1enc.top.common import block_cycles, check_idle, group_blocks, start_env


@cocotb.test()
async def test_group(dut):
    """One group of the case list (+group=<name>), bit-exact, cycles within the bound."""
    name = cocotb.plusargs["group"]
    env = await start_env(dut, 10_000_000)
    blocks = group_blocks(env, name)
    env.start_watchdog(block_cycles(blocks, 1.5))
    await env.run(blocks)
    env.report_cycles()
    await env.check_sticky(STICKY_BLOCK_DONE, name)
    await env.check_counts(len(blocks), 0, name)
    await check_idle(env, f"after {name}")


# (width, height, bits, sparse): odd and even widths, dense and mostly empty.
TARGET_SHAPES = [(1, 64, 9, False), (37, 5, 9, False), (63, 17, 10, True), (33, 8, 6, True), (3, 64, 8, True), (64, 64, 10, True), (32, 32, 9, False), (2, 64, 8, True)]


@cocotb.test()
async def test_cycle_target(dut):
    """The target of the cycle model without the odd-width allowance: at most one
    clock per stripe column with no decision and one per decision, plus the
    model's overheads (and the previous record where it overlaps), for odd and
    even widths alike."""
    env = await start_env(dut, 10_000_000)
    rng = np.random.default_rng(0xC7C1E)
    blocks = []
    for index, (width, height, bits, sparse) in enumerate(TARGET_SHAPES):
        top = (1 << bits) - 1
        values = rng.integers(-top, top + 1, size=(height, width))
        if sparse:
            values[rng.random(values.shape) > 0.05] = 0
        blocks.append(env.block(values, index % 4, 0, index % 2, f"target_{width}x{height}{'_sparse' if sparse else ''}"))
    env.start_watchdog(block_cycles(blocks, 1.5))
    await env.run(blocks)
    figures = env.report_cycles()
    missed = [f for f in figures if f.used > f.bound + f.record]
    for f in missed:
        env.log.info(f"target missed by {f.label}: {f.used} cycles, D + E {f.decisions + f.empty}, bound {f.bound + f.record} (+{f.used - f.bound - f.record})")
    assert not missed, "cycle target missed: " + "; ".join(f"{f.label} {f.used} > {f.bound + f.record}" for f in missed)
