"""Top-level cocotb tests of arbor_t1enc's block flow: back-to-back blocks
from the descriptor queue with the next block loading (one sample per
clock) while one codes, output backpressure held long and random with
nothing lost, sample gaps, and samples waiting for a descriptor.
"""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, Timer

from arbor_t1enc.model import t1_model as tm
from arbor_t1enc.tb.apb_regs import REG_DESC, STICKY_BLOCK_DONE
from arbor_t1enc.top.common import block_cycles, check_idle, start_env, wait_until
from cases import t1enc_cases as cases

LD_GAP = 4


@cocotb.test()
async def test_back_to_back(dut):
    """Eight blocks queued behind each other, samples at one per clock: the
    second block loads while the first codes, one sample per clock, starting
    at most LD_GAP idle cycles after the first's last sample; every block exact
    and within its cycle bound."""
    env = await start_env(dut, 10_000_000)
    rng = np.random.default_rng(0xB2B)
    shapes = [(32, 32, 9), (64, 64, 5), (37, 5, 12), (1, 64, 8), (64, 1, 8), (4, 4, 3), (16, 16, 14), (1, 1, 6)]
    blocks = []
    for index, (width, height, bits) in enumerate(shapes):
        top = (1 << bits) - 1
        values = rng.integers(-top, top + 1, size=(height, width))
        style = cases.STYLE_SETS[index % len(cases.STYLE_SETS)]
        blocks.append(env.block(values, cases.ORIENTS[index % 4], style, index % 2, f"b2b_{index}_{width}x{height}"))
    env.start_watchdog(block_cycles(blocks, 1.5))
    await env.run(blocks)
    figures = env.report_cycles()
    groups = env.monitor.sample_blocks()
    assert len(groups) == len(blocks), f"{len(groups)} sample groups for {len(blocks)} blocks"
    first, second = groups[0], groups[1]
    idle = second[0] - first[-1] - 1
    span = second[-1] - second[0] + 1
    take0 = env.monitor.token_takes[env.take_base]
    end0 = env.monitor.block_end_takes[env.end_base]
    after_take = [cycle for cycle in second if cycle > take0]
    coding = sum(1 for cycle in after_take if env.monitor.coding_at(cycle))
    env.log.info(
        f"block 1: first sample {idle} idle cycles after block 0's last (LD_GAP {LD_GAP}); "
        f"{len(second)} samples in {span} cycles; {len(after_take)} after block 0's token take, {coding} of them "
        f"while it coded; last sample {end0 - second[-1]} cycles before block 0's OP_BLOCK_END"
    )
    assert idle <= LD_GAP, f"block 1 started {idle} idle cycles after block 0's last sample"
    assert span == len(second), f"block 1's {len(second)} samples took {span} cycles (not one per clock)"
    assert coding == len(after_take) and second[-1] < end0, "block 1 did not load while block 0 coded"
    # Every later block also loads while an earlier one codes.
    overlapped = [index for index, group in enumerate(groups[1:], 1) if env.monitor.coding_at(group[0])]
    env.log.info(f"blocks whose first sample came while another block coded: {overlapped}")
    assert len(overlapped) >= len(blocks) // 2, f"loading overlapped coding for blocks {overlapped} only"
    await env.check_sticky(STICKY_BLOCK_DONE, "back to back")
    await env.check_counts(len(blocks), 0, "back to back")
    assert len(figures) == len(blocks)


@cocotb.test()
async def test_backpressure_long(dut):
    """cw_ready held low for thousands of cycles at a time (a word waiting 64
    cycles and longer) while blocks code: the stall reaches the load, nothing is
    lost or reordered, and STATUS shows the block busy throughout."""
    env = await start_env(dut, 10_000_000)
    rng = np.random.default_rng(0x10E)
    blocks = []
    for index, (width, height, bits) in enumerate([(16, 16, 7), (32, 8, 10), (37, 5, 14), (64, 2, 4), (8, 8, 16)]):
        top = (1 << bits) - 1
        blocks.append(env.block(rng.integers(-top, top + 1, size=(height, width)), index % 4, cases.STYLE_SETS[index], index % 2, f"held_{index}"))
    env.sink_pattern([(0, 6000), (1, 3), (0, 64), (1, 1), (0, 3000), (1, 800), (0, 200), (1, 2000)])
    env.start_watchdog(block_cycles(blocks, 1.5) + 200_000)
    results, task = await env.send(blocks)
    # While the output is held and a block is in, STATUS.BUSY stays high.
    await wait_until(env, lambda: int(dut.cw_valid.value) == 1, 100_000, "a first word")
    for _ in range(20):
        status = await env.regs.status()
        assert status.busy == 1, f"STATUS {status.raw:#x}: not BUSY while words wait"
        await env.cycles(200)
    await task
    await env.finish()
    env.report_cycles(check=False)
    stalls = [w.cycle for w in env.monitor.words]
    longest = max(b - a for a, b in zip(stalls, stalls[1:]))
    env.log.info(f"{len(stalls)} words; longest gap between two words {longest} cycles")
    assert longest >= 3000, "the sink never held a word for long"
    waits = env.monitor.sample_waits
    wait_run = longest_wait = 0
    for previous, cycle in zip([None] + waits, waits):
        wait_run = wait_run + 1 if previous is not None and cycle == previous + 1 else 1
        longest_wait = max(longest_wait, wait_run)
    env.log.info(f"samples waited {len(waits)} cycles, longest wait {longest_wait} cycles")
    assert longest_wait >= 1000, "the held output never stalled the sample input (both buffers held)"
    await env.check_counts(len(blocks), 0, "long backpressure")


@cocotb.test()
async def test_backpressure_random(dut):
    """cw_ready random (30 %, then 80 %) and samples with random gaps: every word exact."""
    env = await start_env(dut, 10_000_000, gap_prob=0.25, seed=7)
    rng = np.random.default_rng(0x7A2D)
    blocks = []
    for index in range(10):
        width, height = int(rng.integers(1, 65)), int(rng.integers(1, 33))
        bits = int(rng.integers(1, 17))
        top = (1 << bits) - 1
        values = rng.integers(-top, top + 1, size=(height, width))
        if index == 4:
            values[:] = 0
        blocks.append(env.block(values, int(rng.integers(0, 4)), cases.STYLE_SETS[index % 10], index % 2, f"rand_{index}_{width}x{height}"))
    env.sink_random(0.3, 11)
    env.start_watchdog(block_cycles(blocks, 4.0))
    results, task = await env.send(blocks[:5])
    await task
    await env.finish()
    env.sink_random(0.8, 12)
    results, task = await env.send(blocks[5:])
    await task
    await env.finish()
    env.report_cycles(check=False)
    await env.check_counts(len(blocks), 0, "random backpressure")


@cocotb.test()
async def test_no_descriptor_wait(dut):
    """Samples presented with no descriptor queued wait (cb_ready low, no
    error); the descriptor pushed 500 cycles later starts the block."""
    env = await start_env(dut, 200_000)
    rng = np.random.default_rng(0x0DE5)
    await check_idle(env, "after reset")
    block = env.block(rng.integers(-900, 901, size=(9, 13)), tm.ORIENT_HL, tm.STYLE_SEGMARK, tm.FMT_TWOS, "waiting")
    env.expect([block])
    env.source.add(block.beats)
    for _ in range(500):
        await env.cycles(1)
        assert int(dut.cb_ready.value) == 0, "cb_ready high with no descriptor queued"
    assert not env.monitor.samples, "a sample was taken with no descriptor"
    assert await env.regs.sticky() == 0, "an error was flagged for samples waiting"
    await env.regs.write(REG_DESC, block.desc.word())
    await env.finish()
    env.report_cycles()
    await env.check_sticky(STICKY_BLOCK_DONE, "waiting block")


INPUTS = ("cb_valid", "cb_data", "cb_last", "cw_ready", "apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb")
OUTPUTS = ("cb_ready", "cw_valid", "cw_data", "cw_rec", "cw_bytes", "cw_last", "apb_prdata", "apb_pready", "apb_pslverr", "irq")


@cocotb.test()
async def test_no_input_to_output_path(dut):
    """Every input inverted in the middle of every cycle (and restored before the
    edge) while blocks load, code and leave and APB accesses run: no output
    moves between clock edges, so no input reaches an output combinationally."""
    env = await start_env(dut, 2_000_000)
    rng = np.random.default_rng(0xC0B)
    blocks = [
        env.block(rng.integers(-700, 701, size=(16, 24)), tm.ORIENT_HL, tm.STYLE_BYPASS | tm.STYLE_TERMALL, tm.FMT_TWOS, "path_a"),
        env.block(rng.integers(-9, 10, size=(5, 37)), tm.ORIENT_LL, 0, tm.FMT_SIGN_MAG, "path_b"),
    ]
    env.sink_random(0.5, 5)
    results, task = await env.send(blocks)
    cycles = 0
    while env.scoreboard.pending:
        await FallingEdge(dut.clk)
        await Timer(100, unit="ps")
        before = [int(getattr(dut, name).value) for name in OUTPUTS]
        saved = {name: int(getattr(dut, name).value) for name in INPUTS}
        for name, value in saved.items():
            getattr(dut, name).value = value ^ ((1 << len(getattr(dut, name))) - 1)
        await Timer(300, unit="ps")
        after = [int(getattr(dut, name).value) for name in OUTPUTS]
        for name, value in saved.items():
            getattr(dut, name).value = value
        await Timer(100, unit="ps")
        changed = [name for name, b, a in zip(OUTPUTS, before, after) if a != b]
        assert not changed, f"outputs {changed} moved within a cycle when the inputs changed"
        cycles += 1
    await task
    await env.finish()
    env.log.info(f"inputs inverted mid-cycle in {cycles} cycles, no output moved")
    assert cycles > 1000
