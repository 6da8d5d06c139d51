"""Top-level cocotb test of arbor-dwt's tile memory between the passes: the
words each pass starts from are those the specification places there
(section Tile memory and its Port schedule), valued by the reference model.

The output stream alone cannot see every fault of the passes: a fault that
the next pass undoes leaves the beats right and the memory wrong. So a
monitor replays every write on the memory port of each lane into an image of
the memory, and at the first read of every pass the image must hold the
pass's input array:

  COL(1)      the loaded components, pixel (r, c) in word (r, c/2)
  ROW(k)      the column pass in place: L[n] in level row 2n, H[n] in 2n + 1
  COL(k + 1)  the LL band of level k, in level k + 1's words

A level-k word (i, p) holds samples (i, 2p) and (i, 2p + 1), the even column
in the low half, at physical row i << (k - 1) and physical word column
p << (k - 1). The write and read counts of each pass are checked too.
"""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from arbor_dwt.model.dwt_model import TileConfig, components, dwt53_forward_trace, from_twos, to_twos
from arbor_dwt.tb.apb_regs import PHASE_COL, PHASE_NAMES, PHASE_ROW, STICKY_TILE_DONE
from arbor_dwt.tb.env import describe_cfg
from arbor_dwt.top.common import check_counts, image, start_env, tile_cycles

# The tiles of this test, chosen by +mem_case=<name>: square and non-square,
# every level count, the three modes, signed and unsigned.
MEMORY_CASES = {
    "tile16x16_l3_rct": (TileConfig(16, 16, 3), "noise", 61),
    "tile32x8_l2_bypass_signed": (TileConfig(32, 8, 2, signed=True, rct=False), "noise", 62),
    "tile8x16_l1_gray": (TileConfig(8, 16, 1, rct=False, gray=True), "ramp_d", 63),
}
LANES = 3
# Mismatching words listed in a failure message.
SHOWN = 6


def pass_name(phase, level):
    return f"{PHASE_NAMES[phase]}({level})"


def word_address(params, level, row, word):
    """Address of level word (row, word): {physical row, physical word column}."""
    shift = level - 1
    wcol_w = params.log2_tile - 1
    return ((row << shift) << wcol_w) | (word << shift)


def pack_word(first, second, coef_w):
    """Two samples to a tile-memory word, the first (even column) in the low half."""
    return to_twos(int(first), coef_w) | (to_twos(int(second), coef_w) << coef_w)


def pass_inputs(pixels, cfg, params):
    """{(phase, level): per-lane arrays the pass reads}, from the model."""
    lanes = components(pixels, cfg, params)
    traces = [dwt53_forward_trace(lane, cfg.levels)[1] for lane in lanes]
    inputs = {(PHASE_COL, 1): lanes}
    for level in range(1, cfg.levels + 1):
        interleaved = []
        for trace in traces:
            low = trace[(level, "col_low")]
            high = trace[(level, "col_high")]
            array = np.empty((2 * low.shape[0], low.shape[1]), dtype=np.int64)
            array[0::2] = low
            array[1::2] = high
            interleaved.append(array)
        inputs[(PHASE_ROW, level)] = interleaved
        if level < cfg.levels:
            inputs[(PHASE_COL, level + 1)] = [trace[(level, "LL")] for trace in traces]
    return inputs


def expected_counts(cfg):
    """{(phase, level): (reads, writes)} of the specification's passes: each
    pass reads every word of its level; the column pass rewrites every one,
    the row pass writes W_k / 4 words per even row below the last level and
    none at the last level."""
    counts = {}
    for level in range(1, cfg.levels + 1):
        width = cfg.width >> (level - 1)
        height = cfg.height >> (level - 1)
        words = height * width // 2
        row_writes = 0 if level == cfg.levels else (height // 2) * (width // 4)
        counts[(PHASE_COL, level)] = (words, words)
        counts[(PHASE_ROW, level)] = (words, row_writes)
    return counts


class MemoryImage:
    """Replays the writes on every lane's memory port (the arbor_sram_sp ports
    of the top's lane banks), sampled in the middle of each cycle, and checks
    the image at the first read of each pass."""

    def __init__(self, env, cfg, inputs):
        self.env = env
        self.dut = env.dut
        self.params = env.params
        self.cfg = cfg
        self.inputs = inputs
        self.banks = [self.dut.g_lane[lane].u_mem for lane in range(LANES)]
        self.words = [{} for _ in range(LANES)]
        self.current = None  # (phase, level) of the pass whose reads were seen last
        self.passes = []
        self.counts = {None: [0, 0]}
        self.errors = []
        self.word_w = 2 * self.params.coef_w
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        word_mask = (1 << self.word_w) - 1
        while True:
            await FallingEdge(self.dut.clk)
            if not int(self.dut.rst_n.value):
                continue
            accesses = []
            for bank in self.banks:
                enable = int(bank.mem_ce.value)
                accesses.append((enable, int(bank.mem_we.value) if enable else 0))
            if len(set(accesses)) != 1:
                self.errors.append(f"lanes access the memory differently: {accesses}")
                continue
            enable, write = accesses[0]
            if not enable:
                continue
            address = int(self.banks[0].mem_addr.value)
            if any(int(bank.mem_addr.value) != address for bank in self.banks[1:]):
                self.errors.append("lanes use different addresses")
            if write:
                for lane, bank in enumerate(self.banks):
                    self.words[lane][address] = int(bank.mem_wdata.value) & word_mask
                self.counts[self.current][1] += 1
                continue
            phase = int(self.dut.seq_phase.value)
            level = int(self.dut.seq_level.value)
            if phase in (PHASE_COL, PHASE_ROW) and (phase, level) != self.current:
                self.current = (phase, level)
                self.passes.append(self.current)
                self.counts[self.current] = [0, 0]
                self.check_pass_input(phase, level)
            self.counts[self.current][0] += 1

    def check_pass_input(self, phase, level):
        name = pass_name(phase, level)
        arrays = self.inputs.get((phase, level))
        if arrays is None:
            self.errors.append(f"{name}: no such pass in {describe_cfg(self.cfg)}")
            return
        coef_w = self.params.coef_w
        wrong = []
        for lane in range(LANES):
            if not (self.cfg.lane_mask >> lane) & 1:
                continue
            array = arrays[lane]
            for row in range(array.shape[0]):
                for word in range(array.shape[1] // 2):
                    address = word_address(self.params, level, row, word)
                    want = pack_word(array[row, 2 * word], array[row, 2 * word + 1], coef_w)
                    got = self.words[lane].get(address)
                    if got != want:
                        shown = "never written" if got is None else (
                            f"({from_twos(got, coef_w)}, {from_twos(got >> coef_w, coef_w)})"
                        )
                        wrong.append(
                            f"lane {lane} word ({row}, {word}) at {address:#x}: {shown}, expected "
                            f"({array[row, 2 * word]}, {array[row, 2 * word + 1]})"
                        )
        if wrong:
            self.errors.append(
                f"{name} starts from {len(wrong)} wrong words: " + "; ".join(wrong[:SHOWN])
            )
        self.env.log.info(f"tile memory at the start of {name}: {len(wrong)} wrong words")

    def check(self, what):
        self._task.cancel()
        order = [(PHASE_COL, 1)]
        for level in range(1, self.cfg.levels + 1):
            order.append((PHASE_ROW, level))
            if level < self.cfg.levels:
                order.append((PHASE_COL, level + 1))
        assert self.passes == order, (
            f"{what}: passes {[pass_name(*key) for key in self.passes]}, "
            f"expected {[pass_name(*key) for key in order]}"
        )
        loaded = self.cfg.width * self.cfg.height // 2
        assert self.counts[None] == [0, loaded], (
            f"{what}: before the first pass {self.counts[None][0]} reads and {self.counts[None][1]} "
            f"writes, expected 0 and {loaded}"
        )
        for key, (reads, writes) in expected_counts(self.cfg).items():
            got = tuple(self.counts[key])
            assert got == (reads, writes), (
                f"{what}: {pass_name(*key)} made {got[0]} reads and {got[1]} writes, "
                f"expected {reads} and {writes}"
            )
        assert not self.errors, f"{what}: " + " | ".join(self.errors[:SHOWN])


@cocotb.test()
async def test_memory_between_passes(dut):
    """One tile (+mem_case=<name>): every pass starts from the words the
    specification places in the tile memory, with the model's values; every
    beat against the model; the read and write counts of every pass."""
    name = cocotb.plusargs["mem_case"]
    cfg, kind, seed = MEMORY_CASES[name]
    env = await start_env(dut, tile_cycles(cfg) + 5000)
    pixels = image(env, kind, cfg, seed)
    memory = MemoryImage(env, cfg, pass_inputs(pixels, cfg, env.params))
    await env.begin(cfg)
    segment = env.tile(pixels, cfg, f"{name} ({describe_cfg(cfg)}, {kind})")
    env.source.start([segment])
    await env.finish()
    memory.check(name)
    await env.check_sticky(STICKY_TILE_DONE, name)
    await check_counts(env, 1, 0, name)
