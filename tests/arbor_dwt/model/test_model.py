"""Self-checks of the reference model, the test images and the top-level case list.

Expected values come from the specification's own figures and worked
example, from vectors worked by hand from its equations, or from an
independent second implementation of the in-place transform.
"""

from fractions import Fraction

import numpy as np
import pytest

from cases import images, top_cases
from arbor_dwt.model import dwt_model
from arbor_dwt.model.dwt_model import (
    BAND_HH,
    BAND_HL,
    BAND_LH,
    BAND_LL,
    BAND_NAMES,
    LANES_ALL,
    LANES_GRAY,
    Beat,
    Params,
    TileConfig,
    abort_marker,
    coef_bound_for,
    components,
    dwt53_forward_2d,
    dwt53_forward_trace,
    dwt53_inverse_2d,
    emission_order,
    expected_beats,
    from_twos,
    is_legal,
    legal_configs,
    level_bounds,
    level_shift,
    level_unshift,
    lift53_forward_1d,
    lift53_inverse_1d,
    max_abs_coefficient,
    max_abs_value,
    pack_pixel,
    rct_forward,
    rct_inverse,
    reconstruct,
    to_twos,
    unpack_coef_data,
)

RGB_MODES = {
    "rct_unsigned": dict(rct=True, signed=False, gray=False),
    "rct_signed": dict(rct=True, signed=True, gray=False),
    "bypass_signed": dict(rct=False, signed=True, gray=False),
    "gray_unsigned": dict(rct=False, signed=False, gray=True),
}


def assert_reconstructs(pixels, cfg, params):
    """Model beats rebuild the input exactly (lane 0 only, zeros elsewhere, in GRAY)."""
    beats = expected_beats(pixels, cfg, params)
    rebuilt = reconstruct(beats, cfg, params)
    if cfg.gray:
        assert np.array_equal(rebuilt[:, :, 0], pixels[:, :, 0])
        assert not rebuilt[:, :, 1:].any()
    else:
        assert np.array_equal(rebuilt, pixels)


# ---------------------------------------------------------------------------
# 1-D lifting
# ---------------------------------------------------------------------------


def test_spec_worked_example():
    low, high = lift53_forward_1d([10, 3, -4, 7])
    assert high.tolist() == [0, 11]
    assert low.tolist() == [10, -1]
    assert lift53_inverse_1d(low, high).tolist() == [10, 3, -4, 7]


# Worked by hand from the predict and update equations, with x[N] = x[N-2]
# and H[-1] = H[0]; floor is toward minus infinity.
HAND_VECTORS = [
    # N = 2, x = (5, -3):
    #   H0 = -3 - floor((5 + 5) / 2)     = -3 - 5 = -8
    #   L0 =  5 + floor((-8 - 8 + 2) / 4) = 5 + floor(-3.5) = 5 - 4 = 1
    ([5, -3], [1], [-8]),
    # N = 6 ramp, x = (1, 2, 3, 4, 5, 6), x[6] = x[4] = 5:
    #   H0 = 2 - floor((1 + 3) / 2) = 0;  H1 = 4 - floor((3 + 5) / 2) = 0
    #   H2 = 6 - floor((5 + 5) / 2) = 1
    #   L0 = 1 + floor((0 + 0 + 2) / 4) = 1;  L1 = 3 + floor(2 / 4) = 3
    #   L2 = 5 + floor((0 + 1 + 2) / 4) = 5
    ([1, 2, 3, 4, 5, 6], [1, 3, 5], [0, 0, 1]),
    # N = 8 with odd negative sums, where floor and truncation differ,
    # x = (-1, 0, 0, -7, 2, 5, -3, -3), x[8] = x[6] = -3:
    #   H0 =  0 - floor((-1 + 0) / 2)  =  0 + 1 =  1
    #   H1 = -7 - floor((0 + 2) / 2)   = -7 - 1 = -8
    #   H2 =  5 - floor((2 - 3) / 2)   =  5 + 1 =  6
    #   H3 = -3 - floor((-3 - 3) / 2)  = -3 + 3 =  0
    #   L0 = -1 + floor((1 + 1 + 2) / 4)  = -1 + 1 =  0
    #   L1 =  0 + floor((1 - 8 + 2) / 4)  = floor(-1.25) = -2
    #   L2 =  2 + floor((-8 + 6 + 2) / 4) =  2 + 0 =  2
    #   L3 = -3 + floor((6 + 0 + 2) / 4)  = -3 + 2 = -1
    ([-1, 0, 0, -7, 2, 5, -3, -3], [0, -2, 2, -1], [1, -8, 6, 0]),
    # N = 4 constant: every H is 0 and L = x[2n] + floor(2 / 4) = 7.
    ([7, 7, 7, 7], [7, 7], [0, 0]),
    # N = 4 alternating full 8-bit Cb swing, x = (255, -255, 255, -255), x[4] = 255:
    #   H0 = -255 - floor((255 + 255) / 2) = -510;  H1 = -255 - 255 = -510
    #   L0 = 255 + floor((-510 - 510 + 2) / 4) = 255 + floor(-254.5) = 255 - 255 = 0
    #   L1 = 255 + floor(-254.5) = 0
    ([255, -255, 255, -255], [0, 0], [-510, -510]),
]


@pytest.mark.parametrize("line, low_expected, high_expected", HAND_VECTORS)
def test_hand_vectors(line, low_expected, high_expected):
    low, high = lift53_forward_1d(line)
    assert low.tolist() == low_expected
    assert high.tolist() == high_expected
    assert lift53_inverse_1d(low, high).tolist() == line


def test_lifting_round_trip_random_lines():
    rng = np.random.default_rng(0x11F7)
    for length in range(2, 66, 2):
        for magnitude in (1, 255, 4095, 90_000):
            line = rng.integers(-magnitude, magnitude + 1, size=length)
            low, high = lift53_forward_1d(line)
            assert low.shape == high.shape == (length // 2,)
            assert np.array_equal(lift53_inverse_1d(low, high), line)


def test_lifting_along_either_axis_matches_lines():
    rng = np.random.default_rng(0xA715)
    block = rng.integers(-4095, 4096, size=(6, 8))
    low_rows, high_rows = lift53_forward_1d(block, axis=1)
    low_cols, high_cols = lift53_forward_1d(block, axis=0)
    for row in range(6):
        low, high = lift53_forward_1d(block[row])
        assert np.array_equal(low_rows[row], low) and np.array_equal(high_rows[row], high)
    for col in range(8):
        low, high = lift53_forward_1d(block[:, col])
        assert np.array_equal(low_cols[:, col], low) and np.array_equal(high_cols[:, col], high)


@pytest.mark.parametrize("length", [0, 1, 3, 7])
def test_lifting_rejects_odd_or_empty_lines(length):
    with pytest.raises(ValueError):
        lift53_forward_1d(np.zeros(length, dtype=np.int64))


# ---------------------------------------------------------------------------
# 2-D transform
# ---------------------------------------------------------------------------


def scalar_lift(line):
    """The 5/3 lifting written a second way: scalar loops with explicit
    boundary cases, result interleaved (L[n] at 2n, H[n] at 2n+1)."""
    count = len(line) // 2
    high = []
    for n in range(count):
        right = line[2 * n + 2] if 2 * n + 2 < len(line) else line[len(line) - 2]
        high.append(line[2 * n + 1] - (line[2 * n] + right) // 2)
    out = []
    for n in range(count):
        left = high[n - 1] if n > 0 else high[0]
        out.append(line[2 * n] + (left + high[n] + 2) // 4)
        out.append(high[n])
    return out


def in_place_reference(array, levels):
    """The transform as the tile memory performs it (specification, sections
    Lifting and Tile memory): level k works at physical positions
    (i << (k-1), j << (k-1)); a column pass then a row pass, in place."""
    height, width = array.shape
    memory = [[int(value) for value in row] for row in array]
    for level in range(1, levels + 1):
        step = 1 << (level - 1)
        level_width, level_height = width >> (level - 1), height >> (level - 1)
        for j in range(level_width):
            line = scalar_lift([memory[i * step][j * step] for i in range(level_height)])
            for i in range(level_height):
                memory[i * step][j * step] = line[i]
        for i in range(level_height):
            line = scalar_lift([memory[i * step][j * step] for j in range(level_width)])
            for j in range(level_width):
                memory[i * step][j * step] = line[j]
    subbands = {}
    for level in range(1, levels + 1):
        step = 1 << (level - 1)
        rows, cols = height >> level, width >> level
        # Even row / odd column is HL (horizontally high), odd row / even column LH.
        offsets = {BAND_HL: (0, 1), BAND_LH: (1, 0), BAND_HH: (1, 1)}
        if level == levels:
            offsets[BAND_LL] = (0, 0)
        for band, (row_offset, col_offset) in offsets.items():
            subbands[(level, band)] = np.array(
                [
                    [memory[(2 * n + row_offset) * step][(2 * m + col_offset) * step] for m in range(cols)]
                    for n in range(rows)
                ]
            )
    return subbands


IN_PLACE_SIZES = [(8, 8, 2), (16, 8, 1), (8, 32, 2), (32, 16, 3), (64, 64, 3)]


@pytest.mark.parametrize("width, height, levels", IN_PLACE_SIZES)
def test_2d_matches_in_place_description(width, height, levels):
    rng = np.random.default_rng(width * 100 + height + levels)
    array = rng.integers(-511, 512, size=(height, width))
    expected = in_place_reference(array, levels)
    subbands = dwt53_forward_2d(array, levels)
    assert set(subbands) == set(expected)
    for key, values in expected.items():
        assert np.array_equal(subbands[key], values), key


def test_2d_round_trip_every_legal_size_at_largest_parameters():
    params = Params(pix_w=12, max_tile=256, levels_max=6)
    rng = np.random.default_rng(0x2D)
    for cfg in legal_configs(params):
        array = rng.integers(-4095, 4096, size=(cfg.height, cfg.width))
        subbands = dwt53_forward_2d(array, cfg.levels)
        for level in range(1, cfg.levels + 1):
            for band in (BAND_HL, BAND_LH, BAND_HH):
                assert subbands[(level, band)].shape == (cfg.height >> level, cfg.width >> level)
        assert (cfg.levels, BAND_LL) in subbands
        assert not any((level, BAND_LL) in subbands for level in range(1, cfg.levels))
        assert np.array_equal(dwt53_inverse_2d(subbands, cfg.levels, array.shape), array)


def test_constant_tile_has_only_dc():
    subbands = dwt53_forward_2d(np.full((16, 32), -77), 2)
    for (level, band), values in subbands.items():
        if band == BAND_LL:
            assert (values == -77).all()
        else:
            assert not values.any()


def test_horizontal_edge_is_horizontally_high():
    # Columns alternate +100 / -100: a horizontal-frequency pattern that
    # JPEG 2000 calls HL (horizontally high pass, vertically low pass).
    array = np.tile([100, -100], (8, 4))
    subbands = dwt53_forward_2d(array, 1)
    assert (subbands[(1, BAND_HL)] == -200).all()
    assert not subbands[(1, BAND_LH)].any()
    assert not subbands[(1, BAND_HH)].any()


def smallest_example_pixels():
    """The specification's smallest example (section Lifting): an 8 x 8 GRAY
    tile, signed input, sample (0, 0) = 2 and every other sample 0."""
    pixels = np.zeros((8, 8, 3), dtype=np.int64)
    pixels[0, 0, 0] = 2
    return pixels


SMALLEST_EXAMPLE_CFG = TileConfig(8, 8, 1, signed=True, rct=False, gray=True)


def test_spec_smallest_example_columns_then_rows():
    # Values typed from the specification: the column pass gives L = 2 in
    # row 0 and H = -1 in row 1 of column 0; the row pass then gives
    # LL(0,0) = 2, HL(0,0) = -1, LH(0,0) = 0, HH(0,0) = 1, every other
    # coefficient 0. (Rows first would give HL(0,0) = 0 and LH(0,0) = -1.)
    params = Params()
    pixels = smallest_example_pixels()
    lane = components(pixels, SMALLEST_EXAMPLE_CFG, params)[0]
    assert int(lane[0, 0]) == 2 and int(np.abs(lane).sum()) == 2
    subbands, intermediates = dwt53_forward_trace(lane, 1)
    col_low, col_high = intermediates[(1, "col_low")], intermediates[(1, "col_high")]
    assert int(col_low[0, 0]) == 2 and int(col_high[0, 0]) == -1
    assert int(np.abs(col_low).sum()) == 2 and int(np.abs(col_high).sum()) == 1
    want = {BAND_LL: 2, BAND_HL: -1, BAND_LH: 0, BAND_HH: 1}
    beats = expected_beats(pixels, SMALLEST_EXAMPLE_CFG, params)
    assert len(beats) == 64
    for beat in beats:
        assert beat.lanes == LANES_GRAY and beat.data[1:] == (0, 0) and beat.level == 1
        value = want[beat.band] if (beat.row, beat.col) == (0, 0) else 0
        assert beat.data[0] == value, (BAND_NAMES[beat.band], beat.row, beat.col)
    # The first row pass row is row 0 (vertically low): LL(0,n), HL(0,n) pairs.
    assert [(beat.band, beat.row, beat.col, beat.data[0]) for beat in beats[:4]] == [
        (BAND_LL, 0, 0, 2),
        (BAND_HL, 0, 0, -1),
        (BAND_LL, 0, 1, 0),
        (BAND_HL, 0, 1, 0),
    ]
    # Row 1 (vertically high) follows: LH(0,n), HH(0,n).
    assert [(beat.band, beat.row, beat.col, beat.data[0]) for beat in beats[8:10]] == [
        (BAND_LH, 0, 0, 0),
        (BAND_HH, 0, 0, 1),
    ]
    assert np.array_equal(reconstruct(beats, SMALLEST_EXAMPLE_CFG, params), pixels)


def _pse(index, length):
    """Periodic symmetric extension of JPEG 2000 Part 1, annex F (PSE_O) for a
    line of `length` samples starting at coordinate 0."""
    period = 2 * (length - 1)
    folded = index % period
    return min(folded, period - folded)


def _standard_1d_sr(interleaved):
    """1D_SR of annex F for the reversible 5/3 filter, written from the
    standard's equations on the interleaved signal Y (low samples at even,
    high samples at odd coordinates), i0 = 0, i1 = N:
    X(2n)   = Y(2n)   - floor((Y(2n-1) + Y(2n+1) + 2) / 4),  0 <= n < N/2 + 1
    X(2n+1) = Y(2n+1) + floor((X(2n) + X(2n+2)) / 2),        0 <= n < N/2
    with Y extended by PSE over the coordinates the steps read."""
    length = len(interleaved)
    if length == 1:
        return [interleaved[0]]
    extended = {index: int(interleaved[_pse(index, length)]) for index in range(-1, length + 2)}
    out = {}
    for n in range(0, length // 2 + 1):
        low = extended[2 * n]
        out[2 * n] = low - (extended[2 * n - 1] + extended[2 * n + 1] + 2) // 4
    for n in range(0, length // 2):
        out[2 * n + 1] = extended[2 * n + 1] + (out[2 * n] + out[2 * n + 2]) // 2
    return [out[index] for index in range(length)]


def standard_inverse_2d(subbands, levels, shape):
    """2D_SR of annex F, independent of the model's inverse: per level from
    the last, 2D_INTERLEAVE, then HOR_SR (every row), then VER_SR (every
    column)."""
    height, width = shape
    current = [[int(value) for value in row] for row in subbands[(levels, BAND_LL)]]
    for level in range(levels, 0, -1):
        rows, cols = height >> (level - 1), width >> (level - 1)
        grid = [[0] * cols for _ in range(rows)]
        parts = {
            (0, 0): current,
            (0, 1): subbands[(level, BAND_HL)],
            (1, 0): subbands[(level, BAND_LH)],
            (1, 1): subbands[(level, BAND_HH)],
        }
        for (row_offset, col_offset), band in parts.items():
            for m in range(rows // 2):
                for n in range(cols // 2):
                    grid[2 * m + row_offset][2 * n + col_offset] = int(band[m][n])
        for i in range(rows):
            grid[i] = _standard_1d_sr(grid[i])
        for j in range(cols):
            column = _standard_1d_sr([grid[i][j] for i in range(rows)])
            for i in range(rows):
                grid[i][j] = column[i]
        current = grid
    return np.array(current, dtype=np.int64)


def test_standard_inverse_rebuilds_smallest_example():
    params = Params()
    pixels = smallest_example_pixels()
    beats = expected_beats(pixels, SMALLEST_EXAMPLE_CFG, params)
    subbands = {}
    for band in (BAND_LL, BAND_HL, BAND_LH, BAND_HH):
        subbands[(1, band)] = np.zeros((4, 4), dtype=np.int64)
    for beat in beats:
        subbands[(beat.level, beat.band)][beat.row, beat.col] = beat.data[0]
    rebuilt = standard_inverse_2d(subbands, 1, (8, 8))
    assert np.array_equal(rebuilt, components(pixels, SMALLEST_EXAMPLE_CFG, params)[0])


@pytest.mark.parametrize("width, height, levels", [(8, 8, 2), (16, 32, 3), (64, 64, 3), (64, 8, 1)])
def test_standard_inverse_rebuilds_model_coefficients(width, height, levels):
    rng = np.random.default_rng(0x5D + width + 3 * height + levels)
    for magnitude in (1, 255, 4095):
        array = rng.integers(-magnitude, magnitude + 1, size=(height, width))
        subbands = dwt53_forward_2d(array, levels)
        assert np.array_equal(standard_inverse_2d(subbands, levels, array.shape), array)


def test_model_inverse_is_the_standard_inverse():
    # On arbitrary subbands (not only a forward transform's), the model's own
    # inverse is 2D_SR: rows first, then columns, level by level.
    rng = np.random.default_rng(0x25D)
    for width, height, levels in ((8, 8, 1), (16, 8, 2), (32, 64, 3)):
        subbands = {}
        for level in range(1, levels + 1):
            for band in (BAND_HL, BAND_LH, BAND_HH):
                subbands[(level, band)] = rng.integers(-3000, 3001, size=(height >> level, width >> level))
        subbands[(levels, BAND_LL)] = rng.integers(-3000, 3001, size=(height >> levels, width >> levels))
        model = dwt53_inverse_2d(subbands, levels, (height, width))
        assert np.array_equal(model, standard_inverse_2d(subbands, levels, (height, width)))


def test_standard_inverse_detects_rows_first():
    # Negative control: a rows-first forward transform is not undone by the
    # standard's inverse, so the check above can tell the two orders apart.
    array = np.zeros((8, 8), dtype=np.int64)
    array[0, 0] = 2
    row_low, row_high = lift53_forward_1d(array, axis=1)
    ll, lh = lift53_forward_1d(row_low, axis=0)
    hl, hh = lift53_forward_1d(row_high, axis=0)
    rows_first = {(1, BAND_LL): ll, (1, BAND_HL): hl, (1, BAND_LH): lh, (1, BAND_HH): hh}
    assert (int(hl[0, 0]), int(lh[0, 0])) == (0, -1)
    assert not np.array_equal(standard_inverse_2d(rows_first, 1, array.shape), array)


# ---------------------------------------------------------------------------
# Level shift and RCT
# ---------------------------------------------------------------------------


@pytest.mark.parametrize("pix_w", [8, 12])
def test_level_shift_every_code(pix_w):
    codes = np.arange(1 << pix_w)
    half = 1 << (pix_w - 1)
    unsigned = level_shift(codes, pix_w, signed=False)
    signed = level_shift(codes, pix_w, signed=True)
    assert unsigned.tolist() == list(range(-half, half))
    # Unsigned shift is the inversion of the sample MSB.
    assert np.array_equal(unsigned & ((1 << pix_w) - 1), codes ^ half)
    # Signed input: the raw code is the two's-complement pattern.
    assert signed[0] == 0 and signed[half - 1] == half - 1
    assert signed[half] == -half and signed[-1] == -1
    assert np.array_equal(level_unshift(unsigned, pix_w, False), codes)
    assert np.array_equal(level_unshift(signed, pix_w, True), codes)


@pytest.mark.parametrize("bad_code", [-1, 256, 1000])
def test_level_shift_rejects_codes_outside_the_port(bad_code):
    with pytest.raises(ValueError):
        level_shift([bad_code], 8, signed=True)


def test_rct_hand_pixel():
    # Unsigned 8-bit (200, 100, 50) shifts to (72, -28, -78):
    #   Y  = floor((72 - 56 - 78) / 4) = floor(-15.5) = -16
    #   Cb = -78 + 28 = -50,  Cr = 72 + 28 = 100
    cfg = TileConfig(8, 8, 1)
    pixels = np.zeros((8, 8, 3), dtype=np.int64)
    pixels[3, 5] = (200, 100, 50)
    lanes = components(pixels, cfg, Params())
    assert [int(lane[3, 5]) for lane in lanes] == [-16, -50, 100]
    # The inverse: G = -16 - floor(50 / 4) = -28, R = 100 - 28 = 72, B = -50 - 28 = -78.
    assert [int(value) for value in rct_inverse(-16, -50, 100)] == [72, -28, -78]


def test_rct_round_trip_full_8bit_range():
    values = np.arange(-128, 128)
    green, blue = np.meshgrid(values, values, indexing="ij")
    for red_value in values:
        red = np.full_like(green, red_value)
        y, cb, cr = rct_forward(red, green, blue)
        assert y.min() >= -128 and y.max() <= 127
        assert cb.min() >= -255 and cb.max() <= 255 and cr.min() >= -255 and cr.max() <= 255
        back = rct_inverse(y, cb, cr)
        assert np.array_equal(np.stack(back), np.stack([red, green, blue]))


def test_rct_round_trip_12bit_corners_and_samples():
    half = 1 << 11
    rng = np.random.default_rng(0x12C7)
    corners = np.array([-half, -half + 1, -1, 0, 1, half - 2, half - 1])
    red, green, blue = (axis.ravel() for axis in np.meshgrid(corners, corners, corners, indexing="ij"))
    red = np.concatenate([red, rng.integers(-half, half, 1 << 20)])
    green = np.concatenate([green, rng.integers(-half, half, 1 << 20)])
    blue = np.concatenate([blue, rng.integers(-half, half, 1 << 20)])
    y, cb, cr = rct_forward(red, green, blue)
    assert y.min() >= -half and y.max() <= half - 1
    assert np.abs(cb).max() <= 2 * half - 1 and np.abs(cr).max() <= 2 * half - 1
    back = rct_inverse(y, cb, cr)
    assert np.array_equal(np.stack(back), np.stack([red, green, blue]))


def test_components_modes():
    params = Params()
    pixels = images.make("noise", 16, 8, 8, False, seed=5)
    shifted = pixels - 128
    bypass = components(pixels, TileConfig(16, 8, 1, rct=False), params)
    for lane in range(3):
        assert np.array_equal(bypass[lane], shifted[:, :, lane])
    gray = components(pixels, TileConfig(16, 8, 1, rct=False, gray=True), params)
    assert np.array_equal(gray[0], shifted[:, :, 0])
    assert not gray[1].any() and not gray[2].any()
    # GRAY ignores the input lanes 1 and 2 whatever they carry.
    other = pixels.copy()
    other[:, :, 1:] = 255 - other[:, :, 1:]
    assert np.array_equal(components(other, TileConfig(16, 8, 1, rct=False, gray=True), params)[0], gray[0])
    with pytest.raises(ValueError):
        components(pixels, TileConfig(16, 8, 1, rct=True, gray=True), params)
    with pytest.raises(ValueError):
        components(pixels, TileConfig(8, 16, 1), params)


# ---------------------------------------------------------------------------
# Tile round trip
# ---------------------------------------------------------------------------


@pytest.mark.parametrize("mode", sorted(RGB_MODES))
@pytest.mark.parametrize("pix_w", [8, 12])
@pytest.mark.parametrize("kind", images.KINDS)
def test_perfect_reconstruction_every_kind(kind, pix_w, mode):
    fields = RGB_MODES[mode]
    cfg = TileConfig(32, 32, 3, **fields)
    pixels = images.make(kind, 32, 32, pix_w, fields["signed"])
    assert_reconstructs(pixels, cfg, Params(pix_w=pix_w))


@pytest.mark.parametrize("pix_w", [8, 12])
def test_perfect_reconstruction_every_legal_size(pix_w):
    params = Params(pix_w=pix_w)
    configs = legal_configs(params)
    for index, cfg in enumerate(configs):
        pixels = images.make("noise", cfg.width, cfg.height, pix_w, False, seed=1000 + index)
        assert_reconstructs(pixels, cfg, params)


def test_reconstruct_places_by_tags_not_by_order():
    cfg, params = TileConfig(16, 8, 2), Params()
    pixels = images.make("noise", 16, 8, 8, False, seed=77)
    beats = expected_beats(pixels, cfg, params)
    shuffled = [beats[index] for index in np.random.default_rng(3).permutation(len(beats))]
    assert np.array_equal(reconstruct(shuffled, cfg, params), pixels)


def test_reconstruct_rejects_incomplete_or_foreign_beats():
    cfg, params = TileConfig(8, 8, 1), Params()
    beats = expected_beats(images.make("noise", 8, 8, 8, False, seed=9), cfg, params)
    with pytest.raises(ValueError):
        reconstruct(beats[:-1], cfg, params)
    with pytest.raises(ValueError):
        reconstruct(beats + [beats[0]], cfg, params)
    with pytest.raises(ValueError):
        reconstruct(beats[:-1] + [abort_marker()], cfg, params)
    with pytest.raises(ValueError):
        reconstruct(beats[:-1] + [beats[-1]._replace(lanes=LANES_GRAY)], cfg, params)
    with pytest.raises(ValueError):
        reconstruct(beats[:-1] + [beats[-1]._replace(level=2)], cfg, params)


# ---------------------------------------------------------------------------
# Beats and emission order
# ---------------------------------------------------------------------------


def test_spec_example_16x16_two_levels():
    order = emission_order(TileConfig(16, 16, 2))
    # Level 1, row pass row 0 (vertically low, not the last level): HL only.
    assert order[:8] == [(1, BAND_HL, 0, col) for col in range(8)]
    # Row 1 (vertically high): LH(0,0), HH(0,0), LH(0,1), HH(0,1), .. HH(0,7).
    assert order[8:24] == [(1, band, 0, col) for col in range(8) for band in (BAND_LH, BAND_HH)]
    assert order[24] == (1, BAND_HL, 1, 0)
    # Level 1 sends its three detail bands of 8 x 8 each: 192 beats.
    assert order[192:202] == [
        (2, BAND_LL, 0, 0),
        (2, BAND_HL, 0, 0),
        (2, BAND_LL, 0, 1),
        (2, BAND_HL, 0, 1),
        (2, BAND_LL, 0, 2),
        (2, BAND_HL, 0, 2),
        (2, BAND_LL, 0, 3),
        (2, BAND_HL, 0, 3),
        (2, BAND_LH, 0, 0),
        (2, BAND_HH, 0, 0),
    ]


def config_id(cfg):
    return f"{cfg.width}x{cfg.height}_l{cfg.levels}"


@pytest.mark.parametrize("cfg", legal_configs(Params()), ids=config_id)
def test_order_properties_every_legal_size(cfg):
    order = emission_order(cfg)
    assert len(order) == cfg.width * cfg.height
    assert len(set(order)) == len(order)
    levels = [level for level, _, _, _ in order]
    assert levels == sorted(levels)
    for level, band, row, col in order:
        assert 1 <= level <= cfg.levels
        assert band != BAND_LL or level == cfg.levels
        assert 0 <= row < cfg.height >> level and 0 <= col < cfg.width >> level
    last_level = cfg.levels
    assert order[-1] == (last_level, BAND_HH, (cfg.height >> last_level) - 1, (cfg.width >> last_level) - 1)
    # Row pass order: within a level, level row i = 2 row + (1 for LH, HH)
    # never decreases, and inside a level row the columns run left to right.
    for level in range(1, cfg.levels + 1):
        entries = [(row, band, col) for lvl, band, row, col in order if lvl == level]
        level_rows = [2 * row + (band in (BAND_LH, BAND_HH)) for row, band, _ in entries]
        assert level_rows == sorted(level_rows)
        for level_row in set(level_rows):
            cols = [col for (_, _, col), i in zip(entries, level_rows) if i == level_row]
            assert cols == sorted(cols)
            assert len(cols) == (cfg.width >> level) * (2 if level_row % 2 or level == cfg.levels else 1)


def row_pass_reads(cfg):
    """Beats of every row-pass read, derived from the specification's port
    schedule and engine rule (sections Port schedule, Lifting engine, Flow
    control and credits): rows in order, words p in order; the engine returns
    pair n on sample 2n+2, the last pair on sample W_k-1, so word p > 0
    completes pair p-1 and the last word also the last pair; an even row
    gives (LL, HL), LL a beat at the last level only, an odd row (LH, HH).
    Returns [(level, take, beats of that read)]."""
    reads = []
    for level in range(1, cfg.levels + 1):
        level_width = cfg.width >> (level - 1)
        level_height = cfg.height >> (level - 1)
        words = level_width // 2
        for level_row in range(level_height):
            row = level_row >> 1
            if level_row % 2:
                bands = (BAND_LH, BAND_HH)
            elif level == cfg.levels:
                bands = (BAND_LL, BAND_HL)
            else:
                bands = (BAND_HL,)
            for word in range(words):
                pairs = [] if word == 0 else [word - 1]
                if word == words - 1:
                    pairs.append(words - 1)
                beats = [(level, band, row, pair) for pair in pairs for band in bands]
                # The specification's take: 0 for word 0, B for a middle word,
                # 2B for the last, B = 1 on an even row below the last level.
                pair_beats = 1 if (level_row % 2 == 0 and level < cfg.levels) else 2
                take = 0 if word == 0 else (2 * pair_beats if word == words - 1 else pair_beats)
                reads.append((level, take, beats))
    return reads


@pytest.mark.parametrize("cfg", legal_configs(Params()), ids=config_id)
def test_row_pass_schedule_gives_emission_order_and_takes(cfg):
    reads = row_pass_reads(cfg)
    assert [beat for _, _, beats in reads for beat in beats] == emission_order(cfg)
    for _, take, beats in reads:
        # 0, 1, 2 or 4: never above BEATS_PER_READ_MAX = 4.
        assert take == len(beats) and take in (0, 1, 2, 4)


def test_beat_fields():
    params = Params()
    pixels = images.make("noise", 16, 16, 8, False, seed=21)
    beats = expected_beats(pixels, TileConfig(16, 16, 2), params)
    assert len(beats) == 256
    assert [beat.last for beat in beats] == [0] * 255 + [1]
    assert all(beat.abort == 0 and beat.lanes == LANES_ALL for beat in beats)
    assert all(len(beat.data) == 3 for beat in beats)
    gray_beats = expected_beats(pixels, TileConfig(16, 16, 2, rct=False, gray=True), params)
    assert all(beat.lanes == LANES_GRAY and beat.data[1:] == (0, 0) for beat in gray_beats)
    assert any(beat.data[0] for beat in gray_beats)
    assert [beat[2:6] for beat in gray_beats] == [beat[2:6] for beat in beats]


def test_abort_marker():
    assert abort_marker() == Beat(data=(0, 0, 0), lanes=0, level=0, band=0, row=0, col=0, last=1, abort=1)


# ---------------------------------------------------------------------------
# Aborted tiles
# ---------------------------------------------------------------------------


def test_aborted_prefix_exact_in_column_passes_and_drains():
    """Sections Errors, Tile FSM and Emission order: an ABORT in COL(k) or in
    the DRAIN after it lets out the beats of levels 1 .. k-1 (none at k = 1:
    the column pass makes none); in the DRAIN after ROW(k) those of levels
    1 .. k. A 32 x 32 tile at three levels has 3/4 of 32 x 32 = 768 beats at
    level 1, 3/4 of 16 x 16 = 192 at level 2 and 8 x 8 = 64 at level 3."""
    cfg = TileConfig(32, 32, 3)
    row, col, drain = dwt_model.PHASE_ROW, dwt_model.PHASE_COL, dwt_model.PHASE_DRAIN
    assert (row, col, drain) == (4, 5, 6)
    assert [dwt_model.level_beat_count(cfg, level) for level in (1, 2, 3)] == [768, 192, 64]
    assert dwt_model.aborted_prefix_range(cfg, col, 1) == (0, 0)
    assert dwt_model.aborted_prefix_range(cfg, drain, 1, entered_from=col) == (0, 0)
    assert dwt_model.aborted_prefix_range(cfg, drain, 1, entered_from=row) == (768, 768)
    assert dwt_model.aborted_prefix_range(cfg, col, 2) == (768, 768)
    assert dwt_model.aborted_prefix_range(cfg, drain, 2, entered_from=col) == (768, 768)
    assert dwt_model.aborted_prefix_range(cfg, drain, 2, entered_from=row) == (960, 960)
    assert dwt_model.aborted_prefix_range(cfg, col, 3) == (960, 960)
    # After the last read of ROW(L): the whole tile, then the marker.
    assert dwt_model.aborted_prefix_range(cfg, drain, 3, entered_from=row) == (1024, 1024)
    assert dwt_model.aborted_prefix_range(cfg, drain, 2) == (768, 960)
    # A one-level 16 x 8 tile: COL(1) and its DRAIN send nothing, the DRAIN
    # after ROW(1) all 128 beats.
    small = TileConfig(16, 8, 1)
    assert dwt_model.aborted_prefix_range(small, col, 1) == (0, 0)
    assert dwt_model.aborted_prefix_range(small, drain, 1, entered_from=row) == (128, 128)
    with pytest.raises(ValueError):
        dwt_model.aborted_prefix_range(cfg, row, 4)
    with pytest.raises(ValueError):
        dwt_model.aborted_prefix_range(cfg, 2, 1)


def test_aborted_prefix_range_in_row_passes():
    """ROW(k): from the beats out at the pulse (plus at least three in flight
    with coef_ready high, or at least 32 - 3 credits' worth held with
    coef_ready stalled) to the beats out one cycle later plus the 32 credits,
    never beyond the level's last beat nor below the earlier levels'."""
    cfg = TileConfig(32, 32, 3)
    row = dwt_model.PHASE_ROW
    high, stalled = dwt_model.READY_HIGH, dwt_model.READY_STALLED
    assert dwt_model.aborted_prefix_range(cfg, row, 1, out_by_pulse=40, out_by_next=41) == (40, 73)
    assert dwt_model.aborted_prefix_range(cfg, row, 1, out_by_pulse=40, out_by_next=41, ready=high) == (43, 73)
    assert dwt_model.aborted_prefix_range(cfg, row, 1, out_by_pulse=20, out_by_next=20, ready=stalled) == (49, 52)
    # Near the level's end the credits reach past it: the level bounds.
    assert dwt_model.aborted_prefix_range(cfg, row, 1, out_by_pulse=750, out_by_next=751, ready=high) == (753, 768)
    # Before a beat of the level is out nothing is known to be in flight.
    assert dwt_model.aborted_prefix_range(cfg, row, 2, out_by_pulse=768, out_by_next=768, ready=high) == (768, 800)
    assert dwt_model.aborted_prefix_range(cfg, row, 3, out_by_pulse=1000, out_by_next=1001) == (1000, 1024)
    with pytest.raises(ValueError):
        dwt_model.aborted_prefix_range(cfg, row, 2, out_by_pulse=100)
    with pytest.raises(ValueError):
        dwt_model.aborted_prefix_range(cfg, row, 1, out_by_pulse=10, ready="sometimes")


def test_expected_beats_rejects_illegal_sets():
    pixels = images.make("zero", 8, 8, 8, False)
    with pytest.raises(ValueError):
        expected_beats(pixels, TileConfig(8, 8, 3), Params())


def test_port_encodings():
    assert pack_pixel([0x12, 0x34, 0x56], 8) == 0x563412
    assert to_twos(-1, 14) == 0x3FFF and from_twos(0x3FFF, 14) == -1
    assert from_twos(0x1FFF, 14) == 8191 and from_twos(0x2000, 14) == -8192
    word = (to_twos(-5188, 14) << 28) | (to_twos(5187, 14) << 14) | to_twos(-1, 14)
    assert unpack_coef_data(word, 14) == (-1, 5187, -5188)
    with pytest.raises(ValueError):
        to_twos(8192, 14)


# ---------------------------------------------------------------------------
# Validation
# ---------------------------------------------------------------------------

LEGALITY = [
    # (width, height, levels, rct, gray, legal) at MAX_TILE 64, LEVELS_MAX 3
    (64, 64, 3, True, False, True),
    (8, 8, 2, True, False, True),  # 8 >> 2 = 2: the largest level count of 8 x 8
    (8, 8, 3, True, False, False),  # 8 >> 3 = 1: LL under 2 samples a side
    (8, 64, 2, True, False, True),
    (64, 8, 3, True, False, False),
    (16, 16, 3, True, False, True),
    (64, 64, 4, True, False, False),  # above LEVELS_MAX
    (64, 64, 0, True, False, False),
    (128, 64, 1, True, False, False),  # above MAX_TILE
    (4, 4, 1, True, False, False),  # below 8
    (24, 32, 1, True, False, False),  # not a power of two
    (64 + 256, 64, 1, True, False, False),  # 320: power of two in its low bits only
    (64, 64 + 256, 1, True, False, False),
    (64 + 65536, 64, 1, True, False, False),
    (0, 64, 1, True, False, False),
    (64, 0, 1, True, False, False),
    (-64, 64, 1, True, False, False),
    (32, 32, 2, False, True, True),  # GRAY without RCT
    (32, 32, 2, True, True, False),  # GRAY and RCT
    (32, 32, 2, False, False, True),  # bypass
]


@pytest.mark.parametrize("width, height, levels, rct, gray, legal", LEGALITY)
def test_is_legal_rules(width, height, levels, rct, gray, legal):
    for signed in (False, True):
        for enable in (False, True):
            cfg = TileConfig(width, height, levels, signed=signed, rct=rct, gray=gray, enable=enable)
            assert is_legal(cfg, Params()) is legal


def test_is_legal_follows_the_parameters():
    largest = Params(max_tile=256, levels_max=6)
    assert is_legal(TileConfig(256, 128, 6), largest) is True  # 128 >> 6 = 2
    assert is_legal(TileConfig(256, 64, 6), largest) is False  # 64 >> 6 = 1
    assert is_legal(TileConfig(256, 256, 7), largest) is False
    assert is_legal(TileConfig(128, 64, 3), Params(max_tile=128)) is True
    assert is_legal(TileConfig(16, 16, 2), Params(levels_max=1)) is False


def test_legal_size_count_at_default_parameters():
    # Sides 8, 16, 32, 64: the 7 pairs with an 8-sample side allow levels
    # 1 and 2, the other 9 pairs levels 1 to 3: 7 * 2 + 9 * 3 = 41.
    assert len(legal_configs(Params())) == 41


# ---------------------------------------------------------------------------
# Coefficient width
# ---------------------------------------------------------------------------


def test_coef_width_table():
    # The specification's table, section Coefficient width.
    assert Params(pix_w=8).coef_w == 14
    assert Params(pix_w=12).coef_w == 18
    assert Params(pix_w=8).coef_bound == 5188
    assert Params(pix_w=12).coef_bound == 82948
    assert (Params(pix_w=8, levels_max=1).coef_bound, Params(pix_w=8, levels_max=1).coef_w) == (1020, 11)
    assert (Params(pix_w=12, levels_max=1).coef_bound, Params(pix_w=12, levels_max=1).coef_w) == (16380, 15)
    assert (Params(pix_w=12, levels_max=4).coef_bound, Params(pix_w=12, levels_max=4).coef_w) == (186640, 19)
    # The derived widths of the parameter table at MAX_TILE 64, LEVELS_MAX 3.
    for params, word_w in ((Params(pix_w=8), 28), (Params(pix_w=12), 36)):
        assert params.word_w == word_w
        assert (params.mem_addr_w, params.mem_depth, params.level_w, params.pos_w) == (11, 2048, 2, 5)
    assert Params(pix_w=12).in_w == 13


def test_coef_width_is_the_smallest_that_holds_the_bound():
    for pix_w in range(8, 13):
        for levels_max in range(1, 7):
            params = Params(pix_w=pix_w, max_tile=256, levels_max=levels_max)
            assert -(1 << (params.coef_w - 1)) <= -params.coef_bound
            assert params.coef_bound <= (1 << (params.coef_w - 1)) - 1
            assert params.coef_bound > (1 << (params.coef_w - 2)) - 1


def test_coef_bound_is_the_closed_form_of_the_recurrence():
    # 4 M_L with M_1 = 2^PIX_W - 1, M_(k+1) = 2.25 M_k + 1.875, rounded down.
    for pix_w in range(8, 13):
        for levels in range(1, 7):
            bounds = level_bounds(pix_w, levels)
            assert coef_bound_for(pix_w, levels) == int(bounds[(levels, "HH")])
            largest = max(bounds.values())
            assert largest == bounds[(levels, "HH")]


# The per-level bound table of section Coefficient width, typed from the
# specification: value name -> (factor, offset) of "factor M_k + offset".
SPEC_LEVEL_BOUNDS = {
    "col_low": (Fraction("1.5"), Fraction("0.75")),
    "col_high": (Fraction(2), Fraction(0)),
    "LL": (Fraction("2.25"), Fraction("1.875")),
    "HL": (Fraction(3), Fraction("1.5")),
    "LH": (Fraction(3), Fraction("0.75")),
    "HH": (Fraction(4), Fraction(0)),
}


@pytest.mark.parametrize("pix_w", [8, 10, 12])
@pytest.mark.parametrize("levels", [1, 2, 3, 4, 6])
def test_level_bounds_are_the_specification_table(pix_w, levels):
    """level_bounds against the table typed from the specification: column L
    1.5 M + 0.75, column H 2 M, LL 2.25 M + 1.875, HL 3 M + 1.5, LH 3 M + 0.75,
    HH 4 M, with M_1 = 2^PIX_W - 1 and M_(k+1) the LL bound of level k, whose
    closed form is M_k + 1.5 = 2.25^(k-1) (M_1 + 1.5)."""
    bounds = level_bounds(pix_w, levels)
    first_input = Fraction(2**pix_w - 1)
    assert set(bounds) == {(level, name) for level in range(1, levels + 1) for name in ["input", *SPEC_LEVEL_BOUNDS]}
    for level in range(1, levels + 1):
        level_input = Fraction(9, 4) ** (level - 1) * (first_input + Fraction(3, 2)) - Fraction(3, 2)
        assert bounds[(level, "input")] == level_input, level
        for name, (factor, offset) in SPEC_LEVEL_BOUNDS.items():
            assert bounds[(level, name)] == factor * level_input + offset, (level, name)
    # The largest value anywhere is HH of the last level, COEF_BOUND rounded down.
    assert max(bounds.values()) == bounds[(levels, "HH")]
    assert coef_bound_for(pix_w, levels) == int(bounds[(levels, "HH")])


def worst_case_checks(pix_w, levels, level, band, width=64, height=64):
    """Run one worst-case pattern; return (target magnitude, linear prediction)."""
    params = Params(pix_w=pix_w, levels_max=levels)
    cfg = TileConfig(width, height, levels)
    pixels = images.make(images.worst_kind(level, band), width, height, pix_w, False)
    bounds = level_bounds(pix_w, levels)
    lanes = components(pixels, cfg, params)
    for lane in lanes:
        assert np.abs(lane).max() <= bounds[(1, "input")]
        subbands, intermediates = dwt53_forward_trace(lane, levels)
        for (lvl, name), values in intermediates.items():
            assert np.abs(values).max() <= bounds[(lvl, name)], (lvl, name)
        for (lvl, bnd), values in subbands.items():
            assert np.abs(values).max() <= bounds[(lvl, BAND_NAMES[bnd])]
    assert max_abs_value(pixels, cfg, params) <= params.coef_bound
    beats = expected_beats(pixels, cfg, params)
    assert max_abs_coefficient(beats) <= params.coef_bound
    assert params.coef_bound < 1 << (params.coef_w - 1)
    # The target coefficient in the Cb lane against the linear filter's L1 norm.
    subbands, intermediates = dwt53_forward_trace(lanes[1], levels)
    target_band = subbands[(level, band)] if (level, band) in subbands else intermediates[(level, "LL")]
    row, col = images.worst_case_target(width, height, level)
    vertical, horizontal = images.worst_case_weights(width, height, level, band)
    norm = int(np.abs(vertical).sum()) * int(np.abs(horizontal).sum())
    prediction = norm * (2**pix_w - 1) / 2 ** (2 * images.IMPULSE_BITS)
    return abs(int(target_band[row, col])), prediction


@pytest.mark.parametrize("pix_w", [8, 12])
@pytest.mark.parametrize("band", [BAND_LL, BAND_HL, BAND_LH, BAND_HH])
@pytest.mark.parametrize("level", [1, 2, 3])
def test_worst_case_growth_stays_within_bound(level, band, pix_w):
    magnitude, prediction = worst_case_checks(pix_w, 3, level, band)
    # The sign pattern reaches what the linear filter allows (the floors of
    # the lifting may add or take away a little); no other input can do better.
    assert magnitude >= prediction - 2
    assert magnitude <= prediction + 4


@pytest.mark.parametrize("levels", [1, 2])
def test_worst_case_within_bound_of_fewer_levels(levels):
    for level in range(1, levels + 1):
        for band in (BAND_LL, BAND_HL, BAND_LH, BAND_HH):
            worst_case_checks(12, levels, level, band)


def test_worst_case_hh1_reaches_its_table_bound():
    # HH of level 1 is exactly 4 M_1 = 4 (2^PIX_W - 1) for the 1-pixel
    # checkerboard: the table's bound is reached, not only respected.
    magnitude, _ = worst_case_checks(12, 3, 1, BAND_HH)
    assert magnitude == 4 * 4095


@pytest.mark.parametrize("mode", ["bypass_signed", "gray_unsigned"])
def test_worst_case_other_modes_within_bound(mode):
    fields = RGB_MODES[mode]
    params = Params(pix_w=12)
    cfg = TileConfig(64, 64, 3, **fields)
    for kind in images.WORST_KINDS:
        pixels = images.make(kind, 64, 64, 12, fields["signed"])
        assert max_abs_value(pixels, cfg, params) <= params.coef_bound


def test_equivalent_filters_match_2d_impulses():
    # The separable filters behind the patterns equal the 2-D model's own
    # response to scaled impulses at a few pixels.
    width = height = 32
    scale = images.IMPULSE_BITS
    for level, band in ((1, BAND_HH), (2, BAND_HL), (3, BAND_LH), (3, BAND_LL)):
        vertical, horizontal = images.worst_case_weights(width, height, level, band)
        row, col = images.worst_case_target(width, height, level)
        for pixel_row, pixel_col in ((16, 16), (15, 18), (12, 9), (0, 0), (20, 14)):
            impulse = np.zeros((height, width), dtype=np.int64)
            impulse[pixel_row, pixel_col] = 1 << scale
            subbands, intermediates = dwt53_forward_trace(impulse, 3)
            response = subbands[(level, band)] if (level, band) in subbands else intermediates[(level, "LL")]
            expected = int(vertical[pixel_row]) * int(horizontal[pixel_col])
            assert int(response[row, col]) << scale == expected


def test_table_bounds_hold_for_every_kind():
    for pix_w in (8, 12):
        params = Params(pix_w=pix_w)
        bounds = level_bounds(pix_w, 3)
        for kind in images.KINDS:
            pixels = images.make(kind, 32, 32, pix_w, False)
            for lane in components(pixels, TileConfig(32, 32, 3), params):
                _, intermediates = dwt53_forward_trace(lane, 3)
                for (level, name), values in intermediates.items():
                    assert np.abs(values).max() <= bounds[(level, name)]


# ---------------------------------------------------------------------------
# Images
# ---------------------------------------------------------------------------


@pytest.mark.parametrize("signed", [False, True])
@pytest.mark.parametrize("pix_w", [8, 12])
def test_images_are_raw_codes(pix_w, signed):
    for kind in images.KINDS:
        pixels = images.make(kind, 64, 32, pix_w, signed)
        assert pixels.shape == (32, 64, 3) and pixels.dtype == np.int64
        assert pixels.min() >= 0 and pixels.max() < 1 << pix_w, kind


def test_image_constants():
    half = 1 << 11
    assert (level_shift(images.make("zero", 8, 8, 12, False), 12, False) == 0).all()
    assert (level_shift(images.make("zero", 8, 8, 12, True), 12, True) == 0).all()
    assert (images.make("raw_zero", 8, 8, 12, True) == 0).all()
    assert (images.make("full_scale", 8, 8, 12, False) == 4095).all()
    assert (level_shift(images.make("max_value", 8, 8, 12, True), 12, True) == half - 1).all()
    assert (level_shift(images.make("min_value", 8, 8, 12, True), 12, True) == -half).all()


def test_image_patterns():
    ramp = level_shift(images.make("ramp_h", 16, 8, 8, True), 8, True)
    assert (np.diff(ramp[:, :, 0], axis=1) > 0).all() and (np.diff(ramp[:, :, 1], axis=1) < 0).all()
    assert ramp[0, 0, 0] == -128 and ramp[0, -1, 0] == 127
    vertical = level_shift(images.make("ramp_v", 8, 16, 8, False), 8, False)
    assert (np.diff(vertical[:, :, 0], axis=0) > 0).all() and (np.diff(vertical[:, :, 0], axis=1) == 0).all()
    diagonal = level_shift(images.make("ramp_d", 16, 16, 8, False), 8, False)
    assert diagonal[0, 0, 0] == -128 and diagonal[-1, -1, 0] == 127 and diagonal[3, 5, 0] == diagonal[5, 3, 0]
    checker = level_shift(images.make("checker_1", 8, 8, 8, False), 8, False)
    assert checker[0, 0, 0] == 127 and checker[0, 1, 0] == -128 and checker[1, 1, 0] == 127
    assert checker[0, 0, 1] == -128
    squares = level_shift(images.make("checker_4", 16, 8, 8, False), 8, False)
    assert (squares[:4, :4, 0] == 127).all() and (squares[:4, 4:8, 0] == -128).all()
    assert (squares[4:8, 4:8, 0] == 127).all()


def test_noise_is_seeded():
    first = images.make("noise", 16, 16, 12, False, seed=4)
    assert np.array_equal(first, images.make("noise", 16, 16, 12, False, seed=4))
    assert not np.array_equal(first, images.make("noise", 16, 16, 12, False, seed=5))
    assert np.array_equal(images.make("noise", 16, 16, 8, True), images.make("noise", 16, 16, 8, True))


def test_worst_case_pattern_lanes():
    pixels = images.make("worst_l2_hh", 32, 32, 12, False)
    shifted = level_shift(pixels, 12, False)
    assert set(np.unique(shifted).tolist()) == {-2048, 2047}
    assert np.array_equal(shifted[:, :, 0], shifted[:, :, 2])
    assert np.array_equal(shifted[:, :, 1], -1 - shifted[:, :, 0])
    _, cb, cr = rct_forward(shifted[:, :, 0], shifted[:, :, 1], shifted[:, :, 2])
    assert np.abs(cb).min() == 4095 and np.abs(cr).min() == 4095
    with pytest.raises(ValueError):
        images.make("worst_l4_hh", 8, 8, 8, False)
    with pytest.raises(ValueError):
        images.make("stripes", 8, 8, 8, False)


# ---------------------------------------------------------------------------
# Top-level case list
# ---------------------------------------------------------------------------


def test_ci_sweep_covers_every_width_height_and_level():
    sides = {8, 16, 32, 64}
    assert 10 <= len(top_cases.CI_SWEEP) <= 14
    assert {case.width for case in top_cases.CI_SWEEP} == sides
    assert {case.height for case in top_cases.CI_SWEEP} == sides
    assert {case.levels for case in top_cases.CI_SWEEP} == {1, 2, 3}
    assert len(top_cases.CI_SWEEP) == len(top_cases.CI_SWEEP_SIZES)
    assert len(top_cases.FULL_SWEEP) == 41


def test_full_sweep_by_environment(monkeypatch):
    monkeypatch.setenv("ARBOR_FULL_SWEEP", "1")
    assert top_cases.sweep_cases() == top_cases.FULL_SWEEP
    assert len(top_cases.cases()) == len(top_cases.CASES) - len(top_cases.CI_SWEEP) + 41
    monkeypatch.delenv("ARBOR_FULL_SWEEP")
    assert top_cases.cases() == top_cases.CASES


def test_case_list_coverage():
    cases = top_cases.CASES
    distinct = set(top_cases.CASES + top_cases.FULL_SWEEP)
    assert len({case.name for case in distinct}) == len(distinct)
    assert {case.kind for case in cases} == set(images.KINDS)
    assert {case.pix_w for case in cases} == {8, 12}
    for pix_w in (8, 12):
        modes = {(case.rct, case.signed, case.gray) for case in cases if case.pix_w == pix_w}
        for mode in ((True, False, False), (True, True, False), (False, False, False), (False, True, False)):
            assert mode in modes
        assert (False, False, True) in modes and (False, True, True) in modes
    assert any(case.kind == "full_scale" and case.pix_w == 12 and case.levels == 3 for case in cases)
    assert any((case.width, case.height, case.levels) == (8, 8, 2) for case in cases)
    worst = {(case.kind, case.pix_w, case.levels) for case in top_cases.WORST_CASES}
    for level in (1, 2, 3):
        for band in (BAND_HL, BAND_LH, BAND_HH):
            assert (images.worst_kind(level, band), 12, 3) in worst
    assert (images.worst_kind(3, BAND_LL), 12, 3) in worst
    assert top_cases.by_name("tile_8x8_l2").levels == 2


@pytest.mark.parametrize("case", top_cases.CASES, ids=lambda case: case.name)
def test_every_case_is_legal_and_round_trips(case):
    assert is_legal(case.config, case.params)
    assert_reconstructs(case.pixels(), case.config, case.params)
