"""Top-level cocotb tests of arbor_t1enc's error cases: every sample-stream
error (early cb_last, late cb_last, -2^MAG_W in two's complement, and the
combinations) with its marker record, sticky bits, counters and irq, and the
resume with the next block; illegal descriptors and a push to a full queue
(PSLVERR, sticky bit, nothing pushed); unmapped and unaligned addresses.
"""

import cocotb
import numpy as np

from arbor_t1enc.model import t1_model as tm
from arbor_t1enc.tb.apb_regs import (
    REG_DESC,
    REG_IRQ_EN,
    REG_STICKY,
    STICKY_ALL,
    STICKY_BLOCK_DONE,
    STICKY_DESC_ERR,
    STICKY_MARKER_DONE,
    STICKY_QFULL_ERR,
    sticky_names,
    sticky_of_causes,
    unmapped_offsets,
)
from arbor_t1enc.top.common import check_idle, good_block, long_block, range_block, short_block, start_env


@cocotb.test()
async def test_sample_errors(dut):
    """Each error case, then a good block: the marker record (type, cause, the
    descriptor's fields), the sticky bits of its causes, MARKER_DONE with irq
    enabled, ERROR_CNT; the next block codes exactly."""
    env = await start_env(dut, 2_000_000)
    rng = np.random.default_rng(0xE44)
    mag_w = env.mag_w
    await env.regs.write(REG_IRQ_EN, STICKY_MARKER_DONE)
    scenarios = [
        ("short_first", short_block(rng, tm.Descriptor(8, 8, 1, 0, 0), 1, mag_w, "short at sample 1")),
        ("short_mid", short_block(rng, tm.Descriptor(37, 5, 2, tm.STYLE_BYPASS, 1), 100, mag_w, "short at sample 100")),
        ("short_last", short_block(rng, tm.Descriptor(64, 64, 3, 0, 0), 4095, mag_w, "short at sample W x H - 1")),
        ("long_one", long_block(rng, tm.Descriptor(4, 4, 0, tm.STYLE_RESET, 1), 1, mag_w, "long by one")),
        ("long_many", long_block(rng, tm.Descriptor(1, 64, 1, 0, 0), 300, mag_w, "long by 300")),
        ("long_1x1", long_block(rng, tm.Descriptor(1, 1, 2, 0, 1), 5, mag_w, "1x1 long by 5")),
        ("range", range_block(rng, tm.Descriptor(16, 4, 3, tm.STYLE_SEGMARK, 1), [17], mag_w, "range")),
        ("range_two", range_block(rng, tm.Descriptor(5, 5, 0, 0, 1), [0, 24], mag_w, "range twice")),
        ("range_short", range_block(rng, tm.Descriptor(8, 8, 1, 0, 1), [3], mag_w, "range then short", count=20, last_at=19)),
        ("range_long", range_block(rng, tm.Descriptor(3, 3, 2, tm.STYLE_TERMALL, 1), [8], mag_w, "range then long", count=15, last_at=14)),
    ]
    blocks_done = 0
    markers = 0
    for index, (name, bad) in enumerate(scenarios):
        good = good_block(env, rng, f"after {name}", style=tm.STYLE_BUILT if index % 3 == 0 else 0)
        results = env.expect([bad, good])
        marker, result = results
        assert marker.marker, f"bench: {name} is not an error case for the model"
        env.source.add(bad.beats + good.beats)
        await env.regs.write(REG_DESC, bad.desc.word())
        await env.regs.write(REG_DESC, good.desc.word())
        await env.finish()
        markers += 1
        blocks_done += 1
        words = env.scoreboard.blocks[-2].received
        assert words == tm.marker_words(marker.seq, bad.desc, marker.cause), f"{name}: marker words {words}"
        want = sticky_of_causes(marker.cause) | STICKY_MARKER_DONE | STICKY_BLOCK_DONE
        sticky = await env.regs.sticky()
        assert sticky == want, f"{name}: STICKY {sticky_names(sticky)}, expected {sticky_names(want)}"
        assert int(dut.irq.value) == 1, f"{name}: irq low with MARKER_DONE set and enabled"
        await env.regs.write(REG_STICKY, STICKY_ALL)
        await env.cycles(2)
        assert int(dut.irq.value) == 0, f"{name}: irq high after the clear"
        await env.check_counts(blocks_done, markers, name)
        env.log.info(f"{name}: marker cause {marker.cause:#x} (seq {marker.seq}), next block exact")
    env.report_cycles()
    await check_idle(env, "after the error cases")


@cocotb.test()
async def test_descriptor_errors(dut):
    """Illegal descriptor writes (PSLVERR, DESC_ERR, nothing queued); a fifth
    legal push to a full queue (PSLVERR, QFULL_ERR, dropped); the four queued
    blocks then code exactly and nothing follows them."""
    env = await start_env(dut, 1_000_000)
    rng = np.random.default_rng(0xDE5C)
    illegal = [
        (tm.Descriptor(0, 4).word(), 0xF),
        (tm.Descriptor(65, 4).word(), 0xF),
        (tm.Descriptor(4, 0).word(), 0xF),
        (tm.Descriptor(4, 127).word(), 0xF),
        (tm.Descriptor(4, 4, 0, tm.STYLE_PTERM).word(), 0xF),
        (tm.Descriptor(4, 4).word() | 1 << 31, 0xF),
        (tm.Descriptor(4, 4).word() | 1 << 7, 0xF),
        (tm.Descriptor(4, 4).word(), 0x7),
        (tm.Descriptor(4, 4).word(), 0x0),
    ]
    for word, strb in illegal:
        assert tm.descriptor_error(word, strb)
        await env.regs.write(REG_DESC, word, strb=strb, error_expected=True)
        status = await env.regs.status()
        assert status.qcount == 0, f"illegal descriptor {word:#x} strb {strb:#x} was queued"
        await env.check_sticky(STICKY_DESC_ERR, f"illegal descriptor ({tm.descriptor_error(word, strb)})")
    # The load pops the first descriptor at once (a buffer is free): the load
    # holds one block and the queue four.
    blocks = [good_block(env, rng, f"queued_{i}", bits=7) for i in range(1 + tm.QUEUE_DEPTH)]
    for block in blocks:
        await env.regs.push(block.desc)
    status = await env.regs.status()
    assert (status.load, status.qcount, status.qfull) == (1, 4, 1), f"STATUS {status}"
    dropped = good_block(env, rng, "dropped")
    await env.regs.push(dropped.desc, error_expected=True)
    await env.check_sticky(STICKY_QFULL_ERR, "push to a full queue")
    env.expect(blocks)
    for block in blocks:
        env.source.add(block.beats)
    await env.finish()
    env.report_cycles()
    await env.check_sticky(STICKY_BLOCK_DONE, "queued blocks")
    await env.check_counts(len(blocks), 0, "queue full")
    await check_idle(env, "after the queue")


@cocotb.test()
async def test_apb_errors(dut):
    """Every unmapped and unaligned address: PSLVERR, read data zero, no side
    effect (a write of ones pushes nothing and sets nothing)."""
    env = await start_env(dut, 200_000)
    for addr in unmapped_offsets():
        data = await env.regs.read(addr, error_expected=True)
        assert data == 0, f"unmapped read {addr:#04x} returned {data:#010x}"
        await env.regs.write(addr, 0xFFFFFFFF, error_expected=True)
        await env.regs.write(addr, tm.Descriptor(2, 2).word(), error_expected=True)
    status = await env.regs.status()
    assert status.raw == 0, f"STATUS {status.raw:#x} after unmapped writes"
    await env.check_sticky(0, "after unmapped writes")
    await check_idle(env, "after unmapped writes")
