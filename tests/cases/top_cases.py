"""Case list of the top-level tests: one tile per case, as plain data.

CASES is the continuous-integration set. With ARBOR_FULL_SWEEP=1 in the
environment, cases() returns it with every legal width, height and level
count of the default parameters instead of the sampled subset.
"""

import os
from dataclasses import dataclass

from cases import images
from arbor_dwt.model.dwt_model import BAND_HH, BAND_HL, BAND_LH, BAND_LL, Params, TileConfig, legal_configs


@dataclass(frozen=True)
class TopCase:
    """One tile: the register set, the image and the design's PIX_W."""

    name: str
    width: int
    height: int
    levels: int
    kind: str
    seed: int
    pix_w: int = 8
    signed: bool = False
    rct: bool = True
    gray: bool = False
    enable: bool = True

    @property
    def config(self):
        return TileConfig(
            width=self.width,
            height=self.height,
            levels=self.levels,
            signed=self.signed,
            rct=self.rct,
            gray=self.gray,
            enable=self.enable,
        )

    @property
    def params(self):
        """Design parameters the case needs: PIX_W, the default MAX_TILE and LEVELS_MAX."""
        return Params(pix_w=self.pix_w)

    def pixels(self):
        return images.make(self.kind, self.width, self.height, self.pix_w, self.signed, self.seed)


SWEEP_SEED = 0x0005_1EE9
MODE_SEED = 0x0000_40DE
KIND_SEED = images.NOISE_SEED


def _sweep_case(index, cfg):
    return TopCase(
        name=f"sweep_{cfg.width}x{cfg.height}_l{cfg.levels}",
        width=cfg.width,
        height=cfg.height,
        levels=cfg.levels,
        kind="noise",
        seed=SWEEP_SEED + index,
    )


# Every legal (width, height, levels) at the default parameters: 41 tiles.
FULL_SWEEP = [_sweep_case(index, cfg) for index, cfg in enumerate(legal_configs(Params()))]

# A fixed subset in which every width, every height and every level count
# appears, the 8-sample sides at their largest level count (2).
CI_SWEEP_SIZES = [
    (8, 8, 2),
    (8, 16, 1),
    (16, 8, 2),
    (8, 64, 2),
    (64, 8, 1),
    (16, 16, 3),
    (16, 32, 1),
    (32, 16, 2),
    (32, 32, 3),
    (32, 64, 3),
    (64, 32, 2),
    (64, 64, 3),
]
CI_SWEEP = [
    case for case in FULL_SWEEP if (case.width, case.height, case.levels) in CI_SWEEP_SIZES
]

# Every formula image kind once, 8-bit RCT; the worst-case kinds are in WORST_CASES.
KIND_CASES = [
    TopCase(name=f"kind_{kind}", width=32, height=32, levels=3, kind=kind, seed=KIND_SEED)
    for kind in images.BASIC_KINDS
]

# Component modes at both input widths: RCT and bypass, unsigned and signed, GRAY.
_MODES = [
    ("rct_unsigned", dict(rct=True, signed=False, gray=False), (32, 16, 2)),
    ("rct_signed", dict(rct=True, signed=True, gray=False), (16, 32, 3)),
    ("bypass_unsigned", dict(rct=False, signed=False, gray=False), (64, 16, 3)),
    ("bypass_signed", dict(rct=False, signed=True, gray=False), (16, 64, 2)),
    ("gray_unsigned", dict(rct=False, signed=False, gray=True), (32, 32, 3)),
    ("gray_signed", dict(rct=False, signed=True, gray=True), (64, 32, 1)),
]
MODE_CASES = [
    TopCase(
        name=f"mode_{mode}_pix{pix_w}",
        width=width,
        height=height,
        levels=levels,
        kind="noise",
        seed=MODE_SEED + 16 * pix_w + index,
        pix_w=pix_w,
        **fields,
    )
    for pix_w in (8, 12)
    for index, (mode, fields, (width, height, levels)) in enumerate(_MODES)
]

SPECIAL_CASES = [
    # Every sample at the most positive 12-bit value, three levels.
    TopCase(name="full_scale_pix12_l3", width=64, height=64, levels=3, kind="full_scale", seed=0, pix_w=12),
    # The same at the most negative value, read as signed input.
    TopCase(
        name="min_value_pix12_l3_signed",
        width=64,
        height=64,
        levels=3,
        kind="min_value",
        seed=0,
        pix_w=12,
        signed=True,
    ),
    # The largest level count an 8 x 8 tile allows.
    TopCase(name="tile_8x8_l2", width=8, height=8, levels=2, kind="noise", seed=KIND_SEED + 8),
]

# Worst-case growth for every subband of a 12-bit, three-level 64 x 64 tile:
# the ten output subbands and the two intermediate LL bands kept in memory.
WORST_CASES = [
    TopCase(
        name=f"{images.worst_kind(level, band)}_pix12",
        width=64,
        height=64,
        levels=3,
        kind=images.worst_kind(level, band),
        seed=0,
        pix_w=12,
    )
    for level in (1, 2, 3)
    for band in (BAND_LL, BAND_HL, BAND_LH, BAND_HH)
]


def full_sweep_requested():
    return os.environ.get("ARBOR_FULL_SWEEP", "") == "1"


def sweep_cases():
    """The size sweep: all 41 legal sizes with ARBOR_FULL_SWEEP=1, else the sampled 12."""
    return FULL_SWEEP if full_sweep_requested() else CI_SWEEP


CASES = CI_SWEEP + KIND_CASES + MODE_CASES + SPECIAL_CASES + WORST_CASES


def cases():
    """Every top-level case, the size sweep as the environment asks."""
    return sweep_cases() + KIND_CASES + MODE_CASES + SPECIAL_CASES + WORST_CASES


def cases_for(pix_w):
    """The cases of one design build (one PIX_W)."""
    return [case for case in cases() if case.pix_w == pix_w]


def by_name(name):
    for case in FULL_SWEEP + CASES:
        if case.name == name:
            return case
    raise KeyError(name)
