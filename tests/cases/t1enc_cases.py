"""Cases of arbor_t1enc's tests as plain data: code blocks, style sets, MQ
decision sequences and arbor-dwt subbands, each with its fixed seed.

A block case names its size, orientation, style, input format and sample
kind; make_values() turns it into the block's signed samples. The MQ cases
give (context, decision) sequences and item streams for the MQ coder alone.
"""

from dataclasses import dataclass

import numpy as np

from arbor_dwt.model import dwt_model
from arbor_t1enc.model import t1_model as tm
from cases import images

# (width, height) of the sizes every suite covers.
SIZES = [(64, 64), (32, 32), (64, 1), (1, 64), (1, 1), (4, 4), (37, 5)]

ORIENTS = [tm.ORIENT_LL, tm.ORIENT_HL, tm.ORIENT_LH, tm.ORIENT_HH]

STYLE_FLAGS = [tm.STYLE_BYPASS, tm.STYLE_RESET, tm.STYLE_TERMALL, tm.STYLE_VCAUSAL, tm.STYLE_SEGMARK]
STYLE_ALL = tm.STYLE_BUILT

# Style sets: none, each flag alone, the named pairs, all five.
STYLE_SETS = (
    [0]
    + STYLE_FLAGS
    + [
        tm.STYLE_BYPASS | tm.STYLE_TERMALL,
        tm.STYLE_BYPASS | tm.STYLE_RESET,
        tm.STYLE_VCAUSAL | tm.STYLE_SEGMARK,
        STYLE_ALL,
    ]
)


def style_name(style):
    if style == 0:
        return "plain"
    return "+".join(name for bit, name in tm.STYLE_NAMES.items() if style & bit)


# Sample kinds:
#   zero        every sample 0
#   single      one non-zero sample (magnitude 2^bits - 1) at a seeded position
#   random      uniform signed samples of at most `bits` magnitude bits
#   sparse      mostly zero, a few random samples (long run-length columns)
#   full_scale  random with the extremes +-(2^MAG_W - 1) placed in it
#   planes      every magnitude bit pattern of `bits` planes, signs alternating
KINDS = ["zero", "single", "random", "sparse", "full_scale", "planes"]

SEED_BASE = 0x7E1C0DE


@dataclass(frozen=True)
class BlockCase:
    name: str
    width: int
    height: int
    orient: int = tm.ORIENT_LL
    style: int = 0
    kind: str = "random"
    bits: int = 8
    seed: int = SEED_BASE
    fmt: int = tm.FMT_SIGN_MAG


def make_values(case, mag_w=tm.MAG_W_DEFAULT):
    """The signed samples (height x width int64) of a block case."""
    rng = np.random.default_rng(case.seed)
    shape = (case.height, case.width)
    bits = min(case.bits, mag_w)
    top = (1 << bits) - 1
    if case.kind == "zero":
        return np.zeros(shape, dtype=np.int64)
    if case.kind == "single":
        values = np.zeros(shape, dtype=np.int64)
        r = int(rng.integers(0, case.height))
        c = int(rng.integers(0, case.width))
        values[r, c] = top if rng.integers(0, 2) else -top
        return values
    if case.kind == "random":
        return rng.integers(-top, top + 1, size=shape, dtype=np.int64)
    if case.kind == "sparse":
        values = np.zeros(shape, dtype=np.int64)
        mask = rng.random(shape) < 0.04
        values[mask] = rng.integers(-top, top + 1, size=int(mask.sum()), dtype=np.int64)
        return values
    if case.kind == "full_scale":
        full = (1 << mag_w) - 1
        values = rng.integers(-full, full + 1, size=shape, dtype=np.int64)
        values.reshape(-1)[0] = full
        values.reshape(-1)[-1] = -full
        return values
    if case.kind == "planes":
        count = case.width * case.height
        mags = np.arange(count, dtype=np.int64) % (top + 1)
        signs = np.where(np.arange(count) % 2, -1, 1)
        return (mags * signs).reshape(shape)
    raise ValueError(f"unknown kind {case.kind}")


def _seed(*parts):
    value = SEED_BASE
    for part in parts:
        value = (value * 1000003 + int(part)) & 0xFFFFFFFF
    return value


def size_cases():
    """Every size with random samples, each orientation once across the list."""
    out = []
    for index, (width, height) in enumerate(SIZES):
        orient = ORIENTS[index % 4]
        out.append(BlockCase(f"size_{width}x{height}", width, height, orient, 0, "random", 9, _seed(width, height)))
    return out


def orient_cases():
    """Every orientation on a 32 x 32 random and a sparse 16 x 12 block."""
    out = []
    for orient in ORIENTS:
        name = tm.ORIENT_NAMES[orient]
        out.append(BlockCase(f"orient_{name}_random", 32, 32, orient, 0, "random", 7, _seed(1, orient)))
        out.append(BlockCase(f"orient_{name}_sparse", 16, 12, orient, 0, "sparse", 10, _seed(2, orient)))
    return out


def kind_cases():
    """All-zero, one non-zero sample, random at several magnitudes, full scale."""
    out = [
        BlockCase("zero_64x64", 64, 64, kind="zero"),
        BlockCase("zero_1x1", 1, 1, kind="zero"),
        BlockCase("single_64x64", 64, 64, tm.ORIENT_HH, kind="single", bits=13, seed=_seed(3)),
        BlockCase("single_1x1", 1, 1, kind="single", bits=1, seed=_seed(4)),
        BlockCase("single_37x5", 37, 5, tm.ORIENT_HL, kind="single", bits=17, seed=_seed(5)),
        BlockCase("planes_16x16", 16, 16, tm.ORIENT_LH, kind="planes", bits=8),
    ]
    for bits in (1, 2, 4, 11, 16):
        out.append(BlockCase(f"random_b{bits}", 24, 20, ORIENTS[bits % 4], kind="random", bits=bits, seed=_seed(6, bits)))
    out.append(BlockCase("full_scale_64x64", 64, 64, tm.ORIENT_HH, kind="full_scale", seed=_seed(7)))
    out.append(BlockCase("full_scale_37x5", 37, 5, tm.ORIENT_LL, kind="full_scale", seed=_seed(8)))
    return out


def style_cases():
    """Every style set on a block deep enough for raw passes (12 planes, 34 passes)."""
    out = []
    for style in STYLE_SETS:
        name = style_name(style)
        out.append(BlockCase(f"style_{name}_random", 20, 19, tm.ORIENT_HL, style, "random", 12, _seed(9, style)))
        out.append(BlockCase(f"style_{name}_sparse", 33, 8, tm.ORIENT_HH, style, "sparse", 6, _seed(10, style)))
    return out


def truncation_cases():
    """Small blocks whose every pass prefix is decoded (each style set)."""
    return [
        BlockCase(f"trunc_{style_name(style)}", 12, 9, ORIENTS[i % 4], style, "random", 7, _seed(11, style))
        for i, style in enumerate(STYLE_SETS)
    ]


# ---------------------------------------------------------------------------
# arbor-dwt subbands
# ---------------------------------------------------------------------------

TILE = 64
TILE_LEVELS = 3


@dataclass(frozen=True)
class TileCase:
    name: str
    kind: str
    pix_w: int
    gray: bool
    seed: int = images.NOISE_SEED

    @property
    def rct(self):
        return not self.gray

    @property
    def components(self):
        return 1 if self.gray else 3


TILE_CASES = [
    TileCase("rct_noise_p8", "noise", 8, False),
    TileCase("rct_ramp_p8", "ramp_d", 8, False),
    TileCase("gray_checker_p8", "checker_4", 8, True),
    TileCase("gray_noise_p12", "noise", 12, True, seed=_seed(12)),
]


def tile_pixels(case):
    """Raw pixel codes (64, 64, 3) of a tile case."""
    return images.make(case.kind, TILE, TILE, case.pix_w, False, seed=case.seed)


def tile_components(case):
    """The level-1 input lanes (shifted, RCT when on) of a tile case, as int64 arrays."""
    cfg = dwt_model.TileConfig(TILE, TILE, TILE_LEVELS, rct=case.rct, gray=case.gray)
    params = dwt_model.Params(pix_w=case.pix_w)
    lanes = dwt_model.components(tile_pixels(case), cfg, params)
    return lanes[: case.components]


def tile_subbands(case):
    """arbor-dwt's coefficients: one {(level, band): array} per component."""
    return [dwt_model.dwt53_forward_2d(lane, TILE_LEVELS) for lane in tile_components(case)]


# ---------------------------------------------------------------------------
# MQ coder sequences
# ---------------------------------------------------------------------------


@dataclass(frozen=True)
class MQCase:
    """A (context, decision) sequence: mode, length and seed.

    uniform: context 18 (Qe fixed near 1/2), random bits: random-looking bytes,
      many 0xFF bytes and carries.
    runs: long runs of 0 in one context (index driven to the smallest Qe), then
      one to three 1s: 15-bit renormalisations, two byte-outs in a decision.
    mixed: runs of back-to-back decisions of one context at a probability
      drawn per run: the fast-attack and middle Qe states.
    """

    name: str
    mode: str
    length: int
    seed: int


MQ_CASES = [
    MQCase("mq_uniform", "uniform", 60000, _seed(20)),
    MQCase("mq_runs", "runs", 120000, _seed(21)),
    MQCase("mq_mixed", "mixed", 30000, _seed(22)),
]


def mq_sequence(case):
    """[(cx, d)] of an MQ case."""
    rng = np.random.default_rng(case.seed)
    out = []
    if case.mode == "uniform":
        bits = rng.integers(0, 2, size=case.length)
        return [(tm.CX_UNI, int(b)) for b in bits]
    if case.mode == "runs":
        while len(out) < case.length:
            cx = int(rng.integers(0, 17))
            draw = rng.random()
            if draw < 0.5:
                run = int(rng.integers(1, 20))
            elif draw < 0.95:
                run = int(rng.integers(200, 3000))
            else:  # long enough to climb to Qe = 0x0001
                run = int(rng.integers(20000, 40000))
            out += [(cx, 0)] * run
            out += [(cx, 1)] * int(rng.integers(1, 4))
            out += [(tm.CX_UNI, int(b)) for b in rng.integers(0, 2, size=int(rng.integers(0, 24)))]
        return out[: case.length]
    if case.mode == "mixed":
        while len(out) < case.length:
            cx = int(rng.integers(0, tm.NUM_CONTEXTS))
            probability = float(rng.choice([0.5, 0.4, 0.25, 0.1, 0.03, 0.005]))
            run = int(rng.integers(5, 300))
            out += [(cx, int(b)) for b in rng.random(run) < probability]
        return out[: case.length]
    raise ValueError(f"unknown MQ mode {case.mode}")


def mq_item_stream(case, segments=6):
    """A legal item stream for the MQ coder alone: one block whose passes mix
    MQ decisions, raw bits and terminations, built from an MQ case."""
    rng = np.random.default_rng(case.seed ^ 0x5A5A)
    seq = mq_sequence(case)
    items = [tm.Item(tm.OP_BLOCK_START, None, None, tm.StartInfo(0, 0, 0))]
    chunk = max(1, len(seq) // segments)
    k = 0
    for start in range(0, len(seq), chunk):
        part = seq[start : start + chunk]
        for cx, d in part:
            items.append(tm.Item(tm.OP_MQ, cx, d, None))
        items.append(tm.Item(tm.OP_MQ_TERM, None, None, None))
        items.append(tm.Item(tm.OP_PASS_END, None, None, tm.PassInfo(k, tm.PASS_CUP, 0, False, True, False)))
        k += 1
        bits = rng.integers(0, 2, size=int(rng.integers(0, 200)))
        for bit in bits:
            items.append(tm.Item(tm.OP_RAW, None, int(bit), None))
        items.append(tm.Item(tm.OP_RAW_TERM, None, None, None))
        items.append(tm.Item(tm.OP_PASS_END, None, None, tm.PassInfo(k, tm.PASS_MRP, 0, True, True, False)))
        k += 1
    items.append(tm.Item(tm.OP_BLOCK_END, None, None, tm.EndInfo(0, 0, k, 0, 0)))
    return items
