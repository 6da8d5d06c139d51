"""Test images as raw pixel-port codes, shape (height, width, 3), lanes R, G, B.

Most kinds are defined on the level-shifted sample values (signed PIX_W
bits) and then encoded as the raw codes of the requested SIGNED setting, so
a ramp is a ramp whichever way the port is read. Only "noise", "raw_zero"
and "full_scale" are defined on the raw codes themselves.
"""

import re

import numpy as np

from arbor_dwt.model.dwt_model import (
    BAND_HH,
    BAND_HL,
    BAND_LH,
    BAND_LL,
    lift53_forward_1d,
    level_unshift,
)

# Fixed seed of the "noise" kind unless a case names its own.
NOISE_SEED = 0x5EED_0A4B

# Kinds defined by a formula (no seed).
BASIC_KINDS = [
    "ramp_h",  # lane 0 rises left to right, lane 1 falls, lane 2 rises from mid-scale and wraps
    "ramp_v",  # the same, top to bottom
    "ramp_d",  # the same along the diagonal (row + column)
    "checker_1",  # 1-pixel checkerboard of the most positive and most negative values
    "checker_4",  # 4 x 4-pixel squares of the same
    "noise",  # uniform random raw codes from numpy.random.default_rng(seed)
    "zero",  # every shifted value 0 (raw 2^(PIX_W-1) unsigned, raw 0 signed)
    "raw_zero",  # every raw code 0 (most negative value unsigned, 0 signed)
    "full_scale",  # every raw code 2^PIX_W - 1 (most positive value unsigned, -1 signed)
    "max_value",  # every shifted value 2^(PIX_W-1) - 1, the most positive
    "min_value",  # every shifted value -2^(PIX_W-1), the most negative
]

BAND_KEYS = {"ll": BAND_LL, "hl": BAND_HL, "lh": BAND_LH, "hh": BAND_HH}
WORST_PATTERN = re.compile(r"worst_l(\d)_(ll|hl|lh|hh)")

# Worst-case growth kinds "worst_l<level>_<band>" for the default three
# levels; make() takes any level the tile size allows.
WORST_LEVELS = 3
WORST_KINDS = [f"worst_l{level}_{band}" for level in range(1, WORST_LEVELS + 1) for band in BAND_KEYS]

KINDS = BASIC_KINDS + WORST_KINDS

# The impulse used to read the equivalent filters out of the integer model:
# inputs that are multiples of 2^IMPULSE_BITS keep every floor of up to seven
# 1-D levels exact, so the response is the exact linear filter, scaled.
IMPULSE_BITS = 24


def worst_kind(level, band):
    """Kind name of the worst-case growth pattern of one subband."""
    names = {code: key for key, code in BAND_KEYS.items()}
    return f"worst_l{level}_{names[band]}"


def _value_range(pix_w):
    return -(1 << (pix_w - 1)), (1 << (pix_w - 1)) - 1


def _ramp(position, length, pix_w):
    """Values rising linearly from the most negative (position 0) to the most
    positive (position length - 1)."""
    lowest, highest = _value_range(pix_w)
    return lowest + (position * (highest - lowest)) // max(length - 1, 1)


def _ramp_lanes(position, length, pix_w):
    rising = _ramp(position, length, pix_w)
    falling = _ramp(length - 1 - position, length, pix_w)
    wrapped = _ramp((position + length // 2) % length, length, pix_w)
    return np.stack([rising, falling, wrapped], axis=-1)


def _checker(width, height, pix_w, square):
    lowest, highest = _value_range(pix_w)
    rows, cols = np.indices((height, width))
    positive = ((rows // square + cols // square) % 2) == 0
    first = np.where(positive, highest, lowest)
    second = np.where(positive, lowest, highest)
    return np.stack([first, second, first], axis=-1)


def equivalent_filter_1d(length, level, high):
    """Weights of the centre coefficient of level `level`'s low or high half
    of a line of `length` samples, one weight per input sample, each scaled
    by 2^IMPULSE_BITS. Read from the model's own forward lifting, one scaled
    unit impulse per input position."""
    if length % (1 << level):
        raise ValueError(f"a line of {length} samples cannot take {level} levels")
    impulses = np.eye(length, dtype=np.int64) << IMPULSE_BITS
    lines = impulses
    for _ in range(level - 1):
        lines, _ = lift53_forward_1d(lines, axis=1)
    low_half, high_half = lift53_forward_1d(lines, axis=1)
    half = high_half if high else low_half
    return half[:, half.shape[1] // 2]


def worst_case_target(width, height, level):
    """(row, col) inside the subband of the coefficient a worst-case pattern aims at."""
    return (height >> level) // 2, (width >> level) // 2


def worst_case_weights(width, height, level, band):
    """(vertical, horizontal) equivalent filters of the target coefficient of
    (level, band); its weight on pixel (r, c) is vertical[r] * horizontal[c]
    scaled by 2^(2 IMPULSE_BITS). HL is horizontally high, vertically low.
    The linear filter of a level is separable, so these weights, and the
    sign patterns built on them, are the same whichever pass of a level
    comes first; only the floors of the integer lifting depend on the order
    (columns then rows), and the tests measure the patterns on the model."""
    horizontal_high = band in (BAND_HL, BAND_HH)
    vertical_high = band in (BAND_LH, BAND_HH)
    vertical = equivalent_filter_1d(height, level, vertical_high)
    horizontal = equivalent_filter_1d(width, level, horizontal_high)
    return vertical, horizontal


def worst_case_signs(width, height, level, band):
    """+1 / -1 per pixel: the sign of the target coefficient's weight (+1 where it is 0)."""
    vertical, horizontal = worst_case_weights(width, height, level, band)
    signs = np.outer(np.sign(vertical), np.sign(horizontal))
    return np.where(signs >= 0, 1, -1)


def _worst_case(width, height, pix_w, level, band):
    """Full positive scale where the weight is positive, full negative where
    it is negative, in the component that reaches the lane: R and B follow
    the sign and G the opposite, so with RCT Cb = B - G and Cr = R - G both
    reach +-(2^PIX_W - 1); bypassed or GRAY lanes reach full scale too."""
    lowest, highest = _value_range(pix_w)
    signs = worst_case_signs(width, height, level, band)
    follow = np.where(signs > 0, highest, lowest)
    oppose = np.where(signs > 0, lowest, highest)
    return np.stack([follow, oppose, follow], axis=-1)


def make(kind, width, height, pix_w, signed, seed=NOISE_SEED):
    """Raw pixel codes (height, width, 3), int64, of one image kind."""
    shape = (height, width, 3)
    lowest, highest = _value_range(pix_w)
    if kind == "noise":
        rng = np.random.default_rng(seed)
        return rng.integers(0, 1 << pix_w, size=shape, dtype=np.int64)
    if kind == "raw_zero":
        return np.zeros(shape, dtype=np.int64)
    if kind == "full_scale":
        return np.full(shape, (1 << pix_w) - 1, dtype=np.int64)
    if kind == "zero":
        values = np.zeros(shape, dtype=np.int64)
    elif kind == "max_value":
        values = np.full(shape, highest, dtype=np.int64)
    elif kind == "min_value":
        values = np.full(shape, lowest, dtype=np.int64)
    elif kind == "ramp_h":
        cols = np.broadcast_to(np.arange(width), (height, width))
        values = _ramp_lanes(cols, width, pix_w)
    elif kind == "ramp_v":
        rows = np.broadcast_to(np.arange(height)[:, None], (height, width))
        values = _ramp_lanes(rows, height, pix_w)
    elif kind == "ramp_d":
        rows, cols = np.indices((height, width))
        values = _ramp_lanes(rows + cols, height + width - 1, pix_w)
    elif kind == "checker_1":
        values = _checker(width, height, pix_w, 1)
    elif kind == "checker_4":
        values = _checker(width, height, pix_w, 4)
    else:
        match = WORST_PATTERN.fullmatch(kind)
        if match is None:
            raise ValueError(f"unknown image kind {kind!r}")
        level, band = int(match.group(1)), BAND_KEYS[match.group(2)]
        values = _worst_case(width, height, pix_w, level, band)
    return level_unshift(np.asarray(values, dtype=np.int64), pix_w, signed)
