"""Top-level cocotb tests of arbor_t1enc's registers: every register after
reset (ID, PARAM of the build, VERSION 1.0), and STATUS, the sticky bits,
irq and the counters while blocks load, code and leave.
"""

import cocotb
import numpy as np

from arbor_t1enc.model import t1_model as tm
from arbor_t1enc.tb.apb_regs import REG_IRQ_EN, REG_STICKY, STICKY_BLOCK_DONE
from arbor_t1enc.top.common import check_idle, check_reset_values, start_env, wait_until


@cocotb.test()
async def test_registers_after_reset(dut):
    """Every register at its reset value; no irq, no word, cb_ready low."""
    env = await start_env(dut, 50_000)
    await check_reset_values(env, "after reset")
    await check_idle(env, "after reset")


@cocotb.test()
async def test_status_and_irq(dut):
    """STATUS while a block loads (LOAD, BUSY, QCOUNT) and codes (CODE, and PLANE
    and PASS always a pass of the block's schedule), BUSY until its record has
    left, then 0; BLOCK_DONE raises irq when enabled, W1C drops it."""
    env = await start_env(dut, 1_000_000)
    rng = np.random.default_rng(0x57A7)
    values = rng.integers(-4000, 4001, size=(32, 32))
    first = env.block(values, tm.ORIENT_LH, tm.STYLE_SEGMARK, tm.FMT_SIGN_MAG, "status_a")
    second = env.block(rng.integers(-60, 61, size=(16, 16)), tm.ORIENT_HH, 0, tm.FMT_TWOS, "status_b")
    await env.regs.write(REG_IRQ_EN, STICKY_BLOCK_DONE)
    results = env.expect([first, second])
    await env.regs.push(first.desc)
    await env.regs.push(second.desc)
    # The load pops the first at once (a buffer is free) and holds it.
    status = await env.regs.status()
    assert (status.busy, status.load, status.code, status.qcount) == (1, 1, 0, 1), f"STATUS {status} with two descriptors pushed and no sample"
    env.source.add(first.beats)
    await wait_until(env, lambda: len(env.monitor.samples) >= 100, 10_000, "100 samples")
    status = await env.regs.status()
    assert (status.busy, status.load, status.code, status.qcount) == (1, 1, 0, 1), f"STATUS {status} while the first block loads"
    env.source.add(second.beats)
    schedule = {(p["plane"], p["ptype"]) for p in results[0].passes}
    seen = set()
    while not env.scoreboard.blocks[0].done_cycle:
        status = await env.regs.status()
        if status.code:
            assert (status.plane, status.ptype) in schedule, f"STATUS PLANE {status.plane} PASS {status.ptype} is no pass of the block"
            seen.add((status.plane, status.ptype))
        else:
            assert (status.plane, status.ptype) == (0, 0), f"STATUS PLANE, PASS {status.plane, status.ptype} while not CODE"
        assert status.busy == 1, f"STATUS {status}: not BUSY with a block in"
    env.log.info(f"STATUS showed {len(seen)} of the first block's {len(schedule)} (plane, pass) pairs")
    assert len(seen) >= len(schedule) // 2, f"STATUS showed only {sorted(seen)}"
    await env.finish()
    status = await env.regs.status()
    assert status.raw == 0, f"STATUS {status.raw:#x} after both blocks"
    assert int(dut.irq.value) == 1, "irq low with BLOCK_DONE set and enabled"
    await env.regs.write(REG_STICKY, STICKY_BLOCK_DONE)
    await env.cycles(2)
    assert int(dut.irq.value) == 0, "irq high after the W1C"
    await env.check_counts(2, 0, "status test")
    env.report_cycles()
    await check_idle(env, "after the blocks")
