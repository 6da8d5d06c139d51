"""Case list of arbor_idwt's top-level tests: one tile per case, as plain data.

A case names its register set, its design PIX_W, the beat order and what the
coefficients are: an image kind of cases.images sent through arbor-dwt's
forward transform, columns then rows (the model's forward_2d; the block must
give the image back), random coefficients over
the whole COEF_W range (saturation and clamping), or a forward tile with an
offset on its LL band (clamping at the output only, of either sign).

The top-level tests run the cases in groups of one PIX_W, back to back in
one simulation (groups()). With ARBOR_FULL_SWEEP=1 in the environment the
size sweep holds every legal width, height and level count of the default
parameters instead of the sampled subset.
"""

from dataclasses import dataclass

from arbor_idwt.model import idwt_model
from arbor_idwt.model.idwt_model import (
    BAND_HH,
    BAND_HL,
    BAND_LH,
    BAND_LL,
    ORDER_EMISSION,
    ORDER_RANDOM,
    ORDER_RESOLUTION,
    IdwtParams,
    TileConfig,
)
from cases import images
from cases.top_cases import full_sweep_requested

# Coefficient kinds that are not images.
COEF_RANDOM = "coef_random"  # uniform over the whole COEF_W range: saturation and clamps
COEF_OFFSET_UP = "coef_offset_up"  # forward tile, LL + offset: clamps at the top of the range
COEF_OFFSET_DOWN = "coef_offset_down"  # forward tile, LL - offset: clamps at the bottom
COEF_KINDS = (COEF_RANDOM, COEF_OFFSET_UP, COEF_OFFSET_DOWN)

SWEEP_SEED = 0x1D37_5EE9
MODE_SEED = 0x1D37_40DE
ORDER_CASE_SEED = 0x1D37_0DE5
CLIP_SEED = 0x1D37_C119
ORDERS = (ORDER_EMISSION, ORDER_RESOLUTION, ORDER_RANDOM)


@dataclass(frozen=True)
class IdwtCase:
    """One tile: the register set, the coefficients, the beat order and the design's PIX_W."""

    name: str
    width: int
    height: int
    levels: int
    kind: str
    seed: int
    order: str = ORDER_EMISSION
    order_seed: int = idwt_model.ORDER_SEED
    pix_w: int = 8
    signed: bool = False
    rct: bool = True
    gray: bool = False

    @property
    def config(self):
        return TileConfig(self.width, self.height, self.levels, signed=self.signed, rct=self.rct, gray=self.gray)

    @property
    def params(self):
        return IdwtParams(pix_w=self.pix_w)

    @property
    def from_image(self):
        return self.kind not in COEF_KINDS

    def pixels(self):
        """The image of an image case (raw pixel codes)."""
        return images.make(self.kind, self.width, self.height, self.pix_w, self.signed, self.seed)

    def beats(self, params=None):
        """The tile's beats in the case's order."""
        params = params or self.params
        cfg = self.config
        if self.from_image:
            return idwt_model.tile_beats(self.pixels(), cfg, params, self.order, self.order_seed)
        if self.kind == COEF_RANDOM:
            lanes = idwt_model.random_coefficient_tiles(cfg, params, self.seed)
        else:
            # Noise through the forward model, then every LL coefficient moved
            # by three quarters of the pixel range: most samples leave it.
            base = images.make("noise", self.width, self.height, self.pix_w, self.signed, self.seed)
            lanes = idwt_model.forward_tiles(base, cfg, params)
            delta = 3 << (self.pix_w - 2)
            lanes = idwt_model.offset_ll(lanes, cfg, params, delta if self.kind == COEF_OFFSET_UP else -delta)
        return idwt_model.beats_from_tiles(lanes, cfg, self.order, self.order_seed)


def _sweep_case(index, cfg):
    return IdwtCase(
        name=f"sweep_{cfg.width}x{cfg.height}_l{cfg.levels}",
        width=cfg.width,
        height=cfg.height,
        levels=cfg.levels,
        kind="noise",
        seed=SWEEP_SEED + index,
        order=ORDERS[index % len(ORDERS)],
        order_seed=SWEEP_SEED + 7 * index,
    )


# Every legal (width, height, levels) at the default parameters, the beat
# order rotating through the three orders.
FULL_SWEEP = [_sweep_case(index, cfg) for index, cfg in enumerate(idwt_model.legal_configs(IdwtParams()))]

# A fixed subset in which every width, every height and every level count
# appears, the 8-sample sides at their largest level count, and the three
# orders each several times.
CI_SWEEP_SIZES = [
    (8, 8, 2),
    (8, 16, 1),
    (16, 8, 2),
    (8, 64, 2),
    (64, 8, 1),
    (16, 16, 3),
    (16, 64, 1),
    (32, 16, 2),
    (32, 32, 3),
    (64, 32, 3),
    (32, 64, 2),
    (64, 64, 1),
]
CI_SWEEP = [case for case in FULL_SWEEP if (case.width, case.height, case.levels) in CI_SWEEP_SIZES]

# Component modes at both input widths: RCT and bypass, unsigned and signed,
# GRAY; one order each, the three orders over the six modes.
_MODES = [
    ("rct_unsigned", dict(rct=True, signed=False, gray=False), (32, 16, 2), ORDER_EMISSION),
    ("rct_signed", dict(rct=True, signed=True, gray=False), (16, 32, 3), ORDER_RESOLUTION),
    ("bypass_unsigned", dict(rct=False, signed=False, gray=False), (64, 16, 3), ORDER_RANDOM),
    ("bypass_signed", dict(rct=False, signed=True, gray=False), (16, 64, 2), ORDER_EMISSION),
    ("gray_unsigned", dict(rct=False, signed=False, gray=True), (32, 32, 3), ORDER_RESOLUTION),
    ("gray_signed", dict(rct=False, signed=True, gray=True), (64, 32, 1), ORDER_RANDOM),
]
MODE_CASES = [
    IdwtCase(
        name=f"mode_{mode}_pix{pix_w}",
        width=width,
        height=height,
        levels=levels,
        kind="noise",
        seed=MODE_SEED + 16 * pix_w + index,
        order=order,
        order_seed=MODE_SEED + index,
        pix_w=pix_w,
        **fields,
    )
    for pix_w in (8, 12)
    for index, (mode, fields, (width, height, levels), order) in enumerate(_MODES)
]

# The largest tile at LEVELS_MAX in each of the three orders.
ORDER_CASES = [
    IdwtCase(
        name=f"order_{order}_64x64_l3",
        width=64,
        height=64,
        levels=3,
        kind="noise",
        seed=ORDER_CASE_SEED + index,
        order=order,
        order_seed=ORDER_CASE_SEED + 100 + index,
    )
    for index, order in enumerate(ORDERS)
]

SPECIAL_CASES = [
    # Every sample at full scale, 12 bits, three levels (the largest forward
    # coefficients of a flat tile) and the most negative value, signed.
    IdwtCase(name="full_scale_pix12_l3", width=64, height=64, levels=3, kind="full_scale", seed=0, pix_w=12),
    IdwtCase(
        name="min_value_pix12_l3_signed",
        width=64,
        height=64,
        levels=3,
        kind="min_value",
        seed=0,
        pix_w=12,
        signed=True,
        order=ORDER_RANDOM,
    ),
    # Worst-case growth of HH at level 3 and LL at level 3, 12 bits.
    IdwtCase(name="worst_l3_hh_pix12", width=64, height=64, levels=3, kind="worst_l3_hh", seed=0, pix_w=12),
    IdwtCase(
        name="worst_l3_ll_pix12",
        width=64,
        height=64,
        levels=3,
        kind="worst_l3_ll",
        seed=0,
        pix_w=12,
        order=ORDER_RESOLUTION,
    ),
    IdwtCase(name="checker_1_rct", width=32, height=32, levels=3, kind="checker_1", seed=0),
    IdwtCase(name="ramp_d_bypass", width=16, height=16, levels=2, kind="ramp_d", seed=0, rct=False),
]

# Coefficients that need clamping (CLIP): random over the COEF_W range
# (lifting saturation and output clamps) in every mode, and LL offsets of
# both signs (output clamps only), at both widths.
CLIP_CASES = [
    IdwtCase(
        name="clip_random_rct_pix8",
        width=32,
        height=32,
        levels=3,
        kind=COEF_RANDOM,
        seed=CLIP_SEED,
        order=ORDER_RANDOM,
    ),
    IdwtCase(
        name="clip_random_bypass_signed_pix8",
        width=16,
        height=32,
        levels=2,
        kind=COEF_RANDOM,
        seed=CLIP_SEED + 1,
        rct=False,
        signed=True,
    ),
    IdwtCase(
        name="clip_random_gray_pix12",
        width=32,
        height=16,
        levels=1,
        kind=COEF_RANDOM,
        seed=CLIP_SEED + 2,
        rct=False,
        gray=True,
        pix_w=12,
    ),
    IdwtCase(name="clip_offset_up_pix8", width=32, height=32, levels=2, kind=COEF_OFFSET_UP, seed=CLIP_SEED + 3),
    IdwtCase(
        name="clip_offset_down_signed_pix8",
        width=16,
        height=16,
        levels=3,
        kind=COEF_OFFSET_DOWN,
        seed=CLIP_SEED + 4,
        signed=True,
        rct=False,
        order=ORDER_RESOLUTION,
    ),
    IdwtCase(
        name="clip_offset_up_gray_pix12",
        width=64,
        height=16,
        levels=2,
        kind=COEF_OFFSET_UP,
        seed=CLIP_SEED + 5,
        rct=False,
        gray=True,
        pix_w=12,
    ),
    IdwtCase(
        name="clip_offset_down_pix12",
        width=32,
        height=32,
        levels=3,
        kind=COEF_OFFSET_DOWN,
        seed=CLIP_SEED + 6,
        pix_w=12,
        order=ORDER_RANDOM,
    ),
]


def sweep_cases():
    """The size sweep: every legal size with ARBOR_FULL_SWEEP=1, else the sampled subset."""
    return FULL_SWEEP if full_sweep_requested() else CI_SWEEP


def groups():
    """The cases in groups of one PIX_W that one simulation runs back to back
    (a configuration change between consecutive tiles): (group name, cases)."""
    grouped = []

    def add(name, members, size):
        for start in range(0, len(members), size):
            part = members[start : start + size]
            suffix = f"_{start // size + 1}" if len(members) > size else ""
            grouped.append((f"{name}{suffix}", part))

    add("sweep", sweep_cases(), 4)
    for pix_w in (8, 12):
        add(f"modes_pix{pix_w}", [case for case in MODE_CASES if case.pix_w == pix_w], 6)
        add(f"special_pix{pix_w}", [case for case in ORDER_CASES + SPECIAL_CASES if case.pix_w == pix_w], 5)
        add(f"clip_pix{pix_w}", [case for case in CLIP_CASES if case.pix_w == pix_w], 4)
    for name, members in grouped:
        assert len({case.pix_w for case in members}) == 1, f"group {name} mixes PIX_W"
    return grouped


def group_by_name(name):
    for group_name, members in groups():
        if group_name == name:
            return members
    raise KeyError(name)


def by_name(name):
    for case in FULL_SWEEP + MODE_CASES + ORDER_CASES + SPECIAL_CASES + CLIP_CASES:
        if case.name == name:
            return case
    raise KeyError(name)


# The smallest example of the specification (section Inverse transform,
# Lifting equations): an 8 x 8 GRAY tile, signed, one level, whose only
# non-zero coefficients are LL(0,0) = 2, HL(0,0) = -1 and HH(0,0) = 1
# (LH(0,0) = 0); the inverse rebuilds sample (0, 0) = 2, every other 0.
SMALLEST_EXAMPLE_CONFIG = TileConfig(8, 8, 1, signed=True, rct=False, gray=True)
SMALLEST_EXAMPLE_COEFS = {
    (1, BAND_LL, 0, 0): 2,
    (1, BAND_HL, 0, 0): -1,
    (1, BAND_LH, 0, 0): 0,
    (1, BAND_HH, 0, 0): 1,
}


def smallest_example_beats():
    """The example's 64 beats in arbor-dwt's emission order, lane 0 only
    (lane mask 3'b001), coef_last on the final beat."""
    cfg = SMALLEST_EXAMPLE_CONFIG
    positions = idwt_model.emission_order(cfg)
    beats = []
    for index, position in enumerate(positions):
        value = SMALLEST_EXAMPLE_COEFS.get(position, 0)
        last = 1 if index == len(positions) - 1 else 0
        beats.append(idwt_model.Beat((value, 0, 0), idwt_model.LANES_GRAY, *position, last, 0))
    return beats


# Seeds of the directed tests' images and orders, one per test, so that a
# test's stimulus does not move when another test changes.
DIRECTED_SEEDS = {
    "backpressure": 0x1D37_BAC0,
    "budget": 0x1D37_B0D6,
    "errors": 0x1D37_E440,
    "abort": 0x1D37_AB00,
    "config": 0x1D37_CF60,
    "reset": 0x1D37_4E5E,
    "roundtrip": 0x1D37_4070,
}

# Round-trip tile sequences: (width, height, levels, mode fields) per tile,
# every mode, size and level changes between consecutive tiles.
ROUNDTRIP_MODES = [
    (32, 32, 3, dict(rct=True, signed=False, gray=False)),
    (16, 64, 2, dict(rct=True, signed=True, gray=False)),
    (64, 16, 1, dict(rct=False, signed=False, gray=False)),
    (8, 8, 2, dict(rct=False, signed=True, gray=False)),
    (64, 32, 3, dict(rct=False, signed=False, gray=True)),
    (16, 16, 2, dict(rct=False, signed=True, gray=True)),
    (64, 64, 3, dict(rct=True, signed=False, gray=False)),
]


def roundtrip_sizes():
    """The round trip's size sweep: every legal size under ARBOR_FULL_SWEEP=1,
    else the sampled subset (modes rotating)."""
    sizes = [(case.width, case.height, case.levels) for case in sweep_cases()]
    modes = [fields for _, _, _, fields in ROUNDTRIP_MODES[:6]]
    return [(width, height, levels, modes[index % len(modes)]) for index, (width, height, levels) in enumerate(sizes)]
