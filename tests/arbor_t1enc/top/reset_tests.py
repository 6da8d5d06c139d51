"""Top-level cocotb tests of reset in operation: rst_n while a block loads,
while one codes, while a record waits on a held output, and with
descriptors queued; after release every register is at its reset value,
nothing is left of the old blocks, and a new block codes exactly with
sequence number 0.
"""

import cocotb
import numpy as np

from arbor_t1enc.model import t1_model as tm
from arbor_t1enc.top.common import check_idle, check_reset_values, good_block, start_env, wait_until


@cocotb.test()
async def test_reset_in_operation(dut):
    """+phase=load|code|record|queue: where rst_n lands."""
    phase = cocotb.plusargs["phase"]
    env = await start_env(dut, 2_000_000)
    rng = np.random.default_rng(0x5E7 + len(phase))
    monitor = env.monitor
    blocks = [
        env.block(rng.integers(-3000, 3001, size=(32, 32)), tm.ORIENT_HL, tm.STYLE_BUILT, tm.FMT_TWOS, "before_0"),
        env.block(rng.integers(-30, 31, size=(64, 64)), tm.ORIENT_HH, 0, tm.FMT_SIGN_MAG, "before_1"),
        env.block(rng.integers(-3, 4, size=(5, 37)), tm.ORIENT_LL, tm.STYLE_SEGMARK, tm.FMT_SIGN_MAG, "before_2"),
    ]
    if phase == "record":
        env.sink_hold()
    if phase == "queue":
        for block in blocks:
            await env.regs.push(block.desc)
    else:
        _, task = await env.send(blocks)
    if phase == "load":
        await wait_until(env, lambda: len(monitor.samples) >= 300, 20_000, "300 samples")
    elif phase == "code":
        await wait_until(env, lambda: len(monitor.token_takes) >= 1, 20_000, "the first token")
        await env.cycles(3000)
        assert int(dut.ctx_active.value) == 1, "bench: no block coding"
    elif phase == "record":
        await wait_until(env, lambda: int(dut.cw_valid.value) == 1, 200_000, "a first word")
        await env.cycles(30_000)
        assert int(dut.cw_valid.value) == 1, "bench: no word waiting"
    await env.reset()
    if phase != "queue":
        task.cancel()
    env.sink.always_ready()
    env.cw_always_ready = True
    env.regs.master.clear()
    await check_reset_values(env, f"after reset in {phase}")
    await check_idle(env, f"after reset in {phase}")
    words_before = len(monitor.words)
    after = [good_block(env, rng, "after_0", 37, 5, bits=11), good_block(env, rng, "after_1", 16, 16, bits=6, style=tm.STYLE_RESET)]
    await env.run(after)
    assert len(monitor.words) - words_before == sum(len(b.words) for b in env.scoreboard.blocks[-2:]), "words beyond the new blocks"
    env.report_cycles()
    seqs = [block.result.seq for block in env.scoreboard.blocks[-2:]]
    assert seqs == [0, 1], f"bench: sequence numbers {seqs}"
    await env.check_counts(2, 0, f"after reset in {phase}")
