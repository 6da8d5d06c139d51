"""Self-checks of the arbor_idwt reference model.

Expected values come from the specification's own tables and worked
examples, from vectors worked by hand from its equations, from forward then
inverse giving the input back, or from an independent implementation of
JPEG 2000 Part 1, annex F (2D_SD and 2D_SR, written below from the
standard's procedures with scalar loops and explicit symmetric extension).
"""

import numpy as np
import pytest

from cases import images
from arbor_dwt.model import dwt_model
from arbor_idwt.model import idwt_model as model
from arbor_idwt.model.idwt_model import (
    BAND_HH,
    BAND_HL,
    BAND_LH,
    BAND_LL,
    CAUSE_DUP,
    CAUSE_LANE,
    CAUSE_LONG,
    CAUSE_MARK,
    CAUSE_SHORT,
    CAUSE_TAG,
    LANES_ALL,
    LANES_GRAY,
    PIXEL_MARKER,
    STICKY_ABORT_DONE,
    STICKY_CLIP,
    STICKY_TILE_DONE,
    IdwtParams,
    Pixel,
    TileConfig,
    abort_marker,
)

DEFAULT = IdwtParams()
WIDE = IdwtParams(pix_w=12)

MODES = {
    "rct_unsigned": dict(rct=True, signed=False, gray=False),
    "rct_signed": dict(rct=True, signed=True, gray=False),
    "bypass_unsigned": dict(rct=False, signed=False, gray=False),
    "bypass_signed": dict(rct=False, signed=True, gray=False),
    "gray_unsigned": dict(rct=False, signed=False, gray=True),
    "gray_signed": dict(rct=False, signed=True, gray=True),
}


def config(width, height, levels, mode="rct_unsigned"):
    return TileConfig(width, height, levels, **MODES[mode])


def config_id(cfg):
    return f"{cfg.width}x{cfg.height}_l{cfg.levels}"


def assert_round_trip(pixels, cfg, params, order, seed=model.ORDER_SEED):
    """arbor-dwt's forward transform then this model's inverse give the input back:
    one done tile, raster stream with pix_last on the final pixel, no CLIP."""
    beats = model.tile_beats(pixels, cfg, params, order, seed)
    outcomes, stream = model.decode_stream(beats, cfg, params)
    assert len(outcomes) == 1
    outcome = outcomes[0]
    assert outcome.status == "done", outcome.cause
    expected = model.expected_pixels(pixels, cfg)
    assert np.array_equal(outcome.codes, expected)
    assert outcome.saturated == 0 and outcome.clamped == 0
    assert outcome.sticky == 1 << STICKY_TILE_DONE
    assert len(stream) == cfg.width * cfg.height
    assert [pixel.last for pixel in stream] == [0] * (len(stream) - 1) + [1]
    assert not any(pixel.abort for pixel in stream)
    flat = expected.reshape(-1, 3)
    assert all(pixel.data == tuple(int(v) for v in flat[index]) for index, pixel in enumerate(stream))


# ---------------------------------------------------------------------------
# Parameters
# ---------------------------------------------------------------------------


# The parameter table of the specification (MAX_TILE 64, LEVELS_MAX 3).
SPEC_WIDTHS = {
    8: dict(coef_bound=5188, coef_w=14, coef_bus_w=42, pix_bus_w=24, rct_w=16),
    12: dict(coef_bound=82948, coef_w=18, coef_bus_w=54, pix_bus_w=36, rct_w=20),
}
SPEC_COMMON = dict(
    level_w=2,
    pos_w=5,
    log2w_w=3,
    row_w=6,
    col_w=6,
    bank_addr_w=11,
    bank_depth=2048,
    rf_addr_w=6,
    rf_data_w=64,
    beat_cnt_w=13,
)


@pytest.mark.parametrize("pix_w", [8, 12])
def test_parameter_table(pix_w):
    params = IdwtParams(pix_w=pix_w)
    for name, value in {**SPEC_WIDTHS[pix_w], **SPEC_COMMON}.items():
        assert getattr(params, name) == value, name


def test_twelve_bits_four_levels():
    params = IdwtParams(pix_w=12, max_tile=64, levels_max=4)
    assert (params.coef_bound, params.coef_w) == (186640, 19)


def test_coef_width_formula_over_the_parameter_range():
    """COEF_BOUND and COEF_W by the table's formula, typed here, and arbor-dwt's
    coefficient port width (the two ports connect)."""
    for pix_w in range(8, 13):
        for max_tile in (8, 16, 64, 256):
            for levels_max in range(1, 7):
                if (max_tile >> levels_max) < 2:
                    with pytest.raises(ValueError):
                        IdwtParams(pix_w, max_tile, levels_max)
                    continue
                params = IdwtParams(pix_w, max_tile, levels_max)
                bound = 9 ** (levels_max - 1) * (2 ** (pix_w + 2) + 2) // 4 ** (levels_max - 1) - 6
                assert params.coef_bound == bound
                # clog2(bound + 1) is the bit length of bound.
                assert params.coef_w == bound.bit_length() + 1
                assert 2 ** (params.coef_w - 2) <= bound < 2 ** (params.coef_w - 1)
                assert params.coef_w == params.dwt_params().coef_w


@pytest.mark.parametrize("bad", [(7, 64, 3), (13, 64, 3), (8, 48, 3), (8, 512, 3), (8, 64, 0), (8, 64, 7), (8, 8, 3)])
def test_parameters_rejected(bad):
    with pytest.raises(ValueError):
        IdwtParams(*bad)


LEGALITY = [
    (8, 8, 1, False, True),
    (8, 8, 2, False, True),
    (8, 8, 3, False, False),
    (64, 64, 3, False, True),
    (64, 8, 2, False, True),
    (64, 8, 3, False, False),
    (128, 64, 1, False, False),
    (4, 64, 1, False, False),
    (48, 64, 1, False, False),
    (64, 0, 1, False, False),
    (64, 64, 0, False, False),
    (64, 64, 4, False, False),
    (64, 64, 3, True, False),
]


@pytest.mark.parametrize("width, height, levels, gray_with_rct, legal", LEGALITY)
def test_validation_rules(width, height, levels, gray_with_rct, legal):
    cfg = TileConfig(width, height, levels, rct=True, gray=gray_with_rct)
    assert model.is_legal(cfg, DEFAULT) == legal


def test_legal_configs_at_default_parameters():
    """41 legal (width, height, levels) at MAX_TILE 64, LEVELS_MAX 3: sides 8 ..
    64, and a side of 8 allows two levels only."""
    configs = model.legal_configs(DEFAULT)
    assert len(configs) == 41
    for cfg in configs:
        assert min(cfg.width, cfg.height) >> cfg.levels >= 2
    assert len(model.legal_configs(DEFAULT, rct=False, gray=True)) == 41
    assert model.legal_configs(DEFAULT, rct=True, gray=True) == []


def test_sat():
    assert model.sat(100, 4) == 7 and model.sat(-100, 4) == -8 and model.sat(5, 4) == 5
    assert model.sat(np.array([8, 7, -8, -9]), 4).tolist() == [7, 7, -8, -8]


# ---------------------------------------------------------------------------
# Lifting: the specification's worked example and hand vectors
# ---------------------------------------------------------------------------

EXAMPLE_X = [10, 3, -4, 7, 0, 5, 12, -6]
EXAMPLE_Y = [10, 0, -2, 9, 2, -1, 7, -18]


def test_worked_example_forward_is_arbor_dwts():
    low, high = dwt_model.lift53_forward_1d(EXAMPLE_X)
    assert low.tolist() == [10, -2, 2, 7] and high.tolist() == [0, 9, -1, -18]
    assert model.forward_lifting_1d(EXAMPLE_X).tolist() == EXAMPLE_Y
    # arbor-dwt's worked example, N = 4: L = (10, -1), H = (0, 11).
    assert model.forward_lifting_1d([10, 3, -4, 7]).tolist() == [10, 0, -1, 11]


def test_worked_example_inverse():
    for coef_w in (None, 14, 18):
        values, saturated = model.inverse_lifting_1d(EXAMPLE_Y, coef_w)
        assert values.tolist() == EXAMPLE_X
        assert not saturated.any()
    # The specification's steps, one by one.
    pairs = model.engine_pairs(EXAMPLE_Y, 14)
    assert [(even, odd) for even, odd, _ in pairs] == [(10, 3), (-4, 7), (0, 5), (12, -6)]


def test_worked_example_engine_timing():
    """Samples on cycles 0 .. 7: pairs at 7, 9, 11 and the tail pair at 13."""
    triggers = model.engine_triggers(8)
    assert triggers == {3: 0, 5: 1, 7: 2}
    times = {pair: sample + model.LIFT_LAT for sample, pair in triggers.items()}
    times[3] = 7 + model.LIFT_TAIL_LAT
    assert times == {0: 7, 1: 9, 2: 11, 3: 13}


# (coef_w, y, x, saturated) worked by hand from the equations of section
# Widths and saturation; 4-bit coefficients hold -8 .. 7.
SAT_VECTORS = [
    (4, [-8, 7, 7, -8], [-8, 6, 7, -1], [1, 0, 0, 0]),
    (4, [7, 7, 7, 7], [3, 7, 3, 7], [0, 1, 0, 1]),
    # x[2n+2] enters step 2 already saturated: x[1] = 7 + ((-8 - 8) >> 1) = -1
    (4, [-8, 7, -8, 7], [-8, -1, -8, -1], [1, 0, 1, 0]),
    (4, [0, 0, 0, 0], [0, 0, 0, 0], [0, 0, 0, 0]),
    # floor of negative sums: x[0] = 1 - ((-3 - 3 + 2) >> 2) = 2, x[2] = 2,
    # x[1] = -3 + ((2 + 2) >> 1) = -1, x[3] = -3 + 2 = -1
    (4, [1, -3, 1, -3], [2, -1, 2, -1], [0, 0, 0, 0]),
    # x[0] = -1 - ((1 + 1 + 2) >> 2) = -2; x[2] = -1 - ((1 - 1 + 2) >> 2) = -1;
    # x[1] = 1 + ((-2 - 1) >> 1) = -1; x[3] = -1 + ((-1 - 1) >> 1) = -2
    (6, [-1, 1, -1, -1], [-2, -1, -1, -2], [0, 0, 0, 0]),
]


@pytest.mark.parametrize("coef_w, line, expected, saturated", SAT_VECTORS)
def test_saturation_hand_vectors(coef_w, line, expected, saturated):
    values, flags = model.inverse_lifting_1d(line, coef_w)
    assert values.tolist() == expected
    assert flags.astype(int).tolist() == saturated


def test_engine_result_sample():
    # x[0] at y[1], x[1] and x[2] at y[3], x[3] and x[4] at y[5], x[5], x[6] and x[7] at y[7]
    assert [model.engine_result_sample(index, 8) for index in range(8)] == [1, 3, 3, 5, 5, 7, 7, 7]


def test_lifting_inverts_arbor_dwts_forward_on_random_lines():
    rng = np.random.default_rng(7)
    for length in (4, 6, 8, 10, 16, 32, 64, 128, 256):
        lines = rng.integers(-5000, 5000, size=(20, length))
        low, high = dwt_model.lift53_forward_1d(lines, axis=1)
        interleaved = np.empty_like(lines)
        interleaved[:, 0::2] = low
        interleaved[:, 1::2] = high
        values, saturated = model.inverse_lifting_1d(interleaved, 18, axis=1)
        assert np.array_equal(values, lines) and not saturated.any()
        transposed, _ = model.inverse_lifting_1d(interleaved.T, 18, axis=0)
        assert np.array_equal(transposed, lines.T)


def test_lifting_matches_arbor_dwts_inverse_without_saturation():
    rng = np.random.default_rng(8)
    for length in (4, 8, 64):
        lines = rng.integers(-(1 << 12), 1 << 12, size=(50, length))
        expected = dwt_model.lift53_inverse_1d(lines[:, 0::2], lines[:, 1::2], axis=1)
        values, saturated = model.inverse_lifting_1d(lines, 18, axis=1)
        assert np.array_equal(values, expected) and not saturated.any()


def test_saturation_only_clamps_the_exact_results():
    """With saturation every result lies in range, and where no result of a
    line saturated the line equals the exact transform."""
    rng = np.random.default_rng(9)
    coef_w = 14
    lines = rng.integers(-(1 << 13), 1 << 13, size=(400, 16))
    values, saturated = model.inverse_lifting_1d(lines, coef_w, axis=1)
    exact, _ = model.inverse_lifting_1d(lines, None, axis=1)
    assert values.min() >= -(1 << 13) and values.max() < 1 << 13
    clean = ~saturated.any(axis=1)
    assert clean.any() and (~clean).any()
    assert np.array_equal(values[clean], exact[clean])


@pytest.mark.parametrize("length", [0, 2, 3, 5])
def test_lifting_rejects_bad_lengths(length):
    with pytest.raises(ValueError):
        model.inverse_lifting_1d([0] * length, 14)


def test_lifting_rejects_inputs_wider_than_coef_w():
    with pytest.raises(ValueError):
        model.inverse_lifting_1d([0, 0, 8192, 0], 14)


# ---------------------------------------------------------------------------
# 2-D inverse and the in-place layout
# ---------------------------------------------------------------------------


def test_subbands_to_tile_round_trip_and_positions():
    cfg = config(32, 16, 3)
    rng = np.random.default_rng(10)
    tile = rng.integers(-100, 100, size=(16, 32))
    subbands = model.tile_to_subbands(tile, cfg)
    assert np.array_equal(model.subbands_to_tile(subbands, cfg), tile)
    for (level, band), array in subbands.items():
        assert array.shape == model.subband_shape(cfg, level)
        for row in range(array.shape[0]):
            for col in range(array.shape[1]):
                r, c = model.physical_position(level, band, row, col)
                assert tile[r, c] == array[row, col]


# ---------------------------------------------------------------------------
# An independent 2-D 5/3 of JPEG 2000 Part 1, annex F
#
# Written from the standard's procedures, not from the model: 1D_EXTR
# (periodic symmetric extension by index mirroring), 1D_FILTD_5-3R and
# 1D_FILTR_5-3R sample by sample, 2D_SD = VER_SD (every column) then HOR_SD
# (every row) then 2D_DEINTERLEAVE, 2D_SR = 2D_INTERLEAVE then HOR_SR (every
# row) then VER_SR (every column); FDWT / IDWT over the LL band of each
# level. Signals start at an even coordinate (i0 = 0), so the low band
# takes the even samples.
# ---------------------------------------------------------------------------


def annex_f_extend(index, length):
    """1D_EXTR: the index of the sample that periodic symmetric extension puts
    at `index` (mirroring about 0 and about length - 1)."""
    period = 2 * (length - 1)
    index %= period
    return index if index < length else period - index


def annex_f_sd_1d(signal):
    """1D_SD with 1D_FILTD_5-3R: Y(2n+1) = X(2n+1) - floor((X(2n) + X(2n+2)) / 2),
    then Y(2n) = X(2n) + floor((Y(2n-1) + Y(2n+1) + 2) / 4); interleaved."""
    x = [int(value) for value in signal]
    length = len(x)
    y = [0] * length

    def sample(index):
        return x[annex_f_extend(index, length)]

    for index in range(1, length, 2):
        y[index] = sample(index) - (sample(index - 1) + sample(index + 1)) // 2

    def high(index):
        return y[annex_f_extend(index, length)]

    for index in range(0, length, 2):
        y[index] = x[index] + (high(index - 1) + high(index + 1) + 2) // 4
    return y


def annex_f_sr_1d(signal):
    """1D_SR with 1D_FILTR_5-3R: X(2n) = Y(2n) - floor((Y(2n-1) + Y(2n+1) + 2) / 4),
    then X(2n+1) = Y(2n+1) + floor((X(2n) + X(2n+2)) / 2)."""
    y = [int(value) for value in signal]
    length = len(y)
    x = [0] * length

    def coef(index):
        return y[annex_f_extend(index, length)]

    for index in range(0, length, 2):
        x[index] = coef(index) - (coef(index - 1) + coef(index + 1) + 2) // 4

    def even(index):
        return x[annex_f_extend(index, length)]

    for index in range(1, length, 2):
        x[index] = y[index] + (even(index - 1) + even(index + 1)) // 2
    return x


def annex_f_columns(array, transform):
    rows, cols = len(array), len(array[0])
    result = [row[:] for row in array]
    for col in range(cols):
        line = transform([array[row][col] for row in range(rows)])
        for row in range(rows):
            result[row][col] = line[row]
    return result


def annex_f_rows(array, transform):
    return [transform(row) for row in array]


def annex_f_2d_sd(array):
    """2D_SD: VER_SD, HOR_SD, 2D_DEINTERLEAVE; returns {band: subband}."""
    interleaved = annex_f_rows(annex_f_columns(array, annex_f_sd_1d), annex_f_sd_1d)
    return {
        BAND_LL: [row[0::2] for row in interleaved[0::2]],
        BAND_HL: [row[1::2] for row in interleaved[0::2]],
        BAND_LH: [row[0::2] for row in interleaved[1::2]],
        BAND_HH: [row[1::2] for row in interleaved[1::2]],
    }


# 2D_INTERLEAVE's placement of each band, typed from annex F: (horizontal,
# vertical) high-pass flags, that is the column and row offset in the
# interleaved array (LL even rows and columns, HL odd columns of even rows,
# LH even columns of odd rows, HH odd rows and columns).
ANNEX_F_BAND_OFFSETS = {BAND_LL: (0, 0), BAND_HL: (1, 0), BAND_LH: (0, 1), BAND_HH: (1, 1)}


def annex_f_2d_sr(bands):
    """2D_INTERLEAVE, HOR_SR, VER_SR; returns the rebuilt array."""
    rows, cols = 2 * len(bands[BAND_LL]), 2 * len(bands[BAND_LL][0])
    interleaved = [[0] * cols for _ in range(rows)]
    for band, (h, v) in ANNEX_F_BAND_OFFSETS.items():
        for row, values in enumerate(bands[band]):
            for col, value in enumerate(values):
                interleaved[2 * row + v][2 * col + h] = value
    return annex_f_columns(annex_f_rows(interleaved, annex_f_sr_1d), annex_f_sr_1d)


def annex_f_fdwt(array, levels):
    """2D_FDWT: 2D_SD on the LL band of each level; {(level, band): subband}."""
    subbands = {}
    current = [[int(value) for value in row] for row in np.asarray(array).tolist()]
    for level in range(1, levels + 1):
        bands = annex_f_2d_sd(current)
        for band in (BAND_HL, BAND_LH, BAND_HH):
            subbands[(level, band)] = bands[band]
        current = bands[BAND_LL]
    subbands[(levels, BAND_LL)] = current
    return subbands


def annex_f_idwt(subbands, levels):
    """2D_IDWT: 2D_SR from the last level down; the rebuilt array."""
    current = subbands[(levels, BAND_LL)]
    for level in range(levels, 0, -1):
        bands = {band: subbands[(level, band)] for band in (BAND_HL, BAND_LH, BAND_HH)}
        bands[BAND_LL] = current
        current = annex_f_2d_sr(bands)
    return current


def subband_arrays(subbands):
    return {key: np.array(value, dtype=np.int64) for key, value in subbands.items()}


def test_annex_f_reference_on_the_worked_examples():
    """The independent reference reproduces both specifications' worked
    lines, and 2D_SD of the smallest example gives arbor-dwt's coefficients."""
    assert annex_f_sd_1d(EXAMPLE_X) == EXAMPLE_Y
    assert annex_f_sr_1d(EXAMPLE_Y) == EXAMPLE_X
    assert annex_f_sd_1d([10, 3, -4, 7]) == [10, 0, -1, 11]
    impulse = [[0] * 8 for _ in range(8)]
    impulse[0][0] = 2
    bands = annex_f_2d_sd(impulse)
    assert (bands[BAND_LL][0][0], bands[BAND_HL][0][0], bands[BAND_LH][0][0], bands[BAND_HH][0][0]) == (2, -1, 0, 1)
    assert sum(abs(value) for band in bands.values() for row in band for value in row) == 4
    assert annex_f_2d_sr(bands) == impulse


# Sizes (width, height, levels) of the cross-checks against the reference:
# every legal size and level count at the default parameters (41 sets).
ANNEX_F_SIZES = [(cfg.width, cfg.height, cfg.levels) for cfg in model.legal_configs(DEFAULT)]


def test_annex_f_sizes_are_every_legal_set():
    """The cross-check runs every legal set of the default parameters: sides 8
    to 64, one to three levels, the LL band at least 2 a side (section
    Validation), 41 sets, counted here from the rules."""
    sides = (8, 16, 32, 64)
    typed = {
        (width, height, levels)
        for width in sides
        for height in sides
        for levels in (1, 2, 3)
        if min(width, height) >> levels >= 2
    }
    assert len(ANNEX_F_SIZES) == len(typed) == 41
    assert set(ANNEX_F_SIZES) == typed


@pytest.mark.parametrize("width, height, levels", ANNEX_F_SIZES, ids=[f"{w}x{h}_l{l}" for w, h, l in ANNEX_F_SIZES])
def test_2d_inverse_is_annex_f_2d_sr(width, height, levels):
    """The model's inverse is bit-exact against the independent 2D_SR: on
    coefficient sets an independent 2D_SD forward makes of random samples
    (both give the samples back), and on random coefficient sets small
    enough never to saturate (where rows-first and columns-first differ
    most). The model's forward (the stimulus of every test) is 2D_SD."""
    cfg = config(width, height, levels)
    rng = np.random.default_rng(width * 1000 + height * 10 + levels)
    for trial in range(3):
        samples = rng.integers(-2048, 2048, size=(height, width))
        subbands = annex_f_fdwt(samples, levels)
        tile = model.subbands_to_tile(subband_arrays(subbands), cfg)
        assert np.array_equal(model.forward_2d(samples, levels), tile)
        rebuilt, saturated = model.inverse_2d(tile, levels, WIDE.coef_w)
        assert saturated == 0
        assert np.array_equal(rebuilt, np.array(annex_f_idwt(subbands, levels)))
        assert np.array_equal(rebuilt, samples)
        coefficients = rng.integers(-300, 300, size=(height, width))
        rebuilt, saturated = model.inverse_2d(coefficients, levels, DEFAULT.coef_w)
        assert saturated == 0
        reference = annex_f_idwt(
            {key: value.tolist() for key, value in model.tile_to_subbands(coefficients, cfg).items()}, levels
        )
        assert np.array_equal(rebuilt, np.array(reference)), (trial, width, height, levels)


def test_2d_inverse_order_shows():
    """The order is part of bit-exactness: on random coefficients the
    columns-first inverse differs from the reference, the model does not."""
    cfg = config(16, 16, 2)
    rng = np.random.default_rng(17)
    tile = rng.integers(-300, 300, size=(16, 16))
    reference = np.array(
        annex_f_idwt({key: value.tolist() for key, value in model.tile_to_subbands(tile, cfg).items()}, 2)
    )
    columns_first = np.array(tile, dtype=np.int64)
    for level in (2, 1):
        step = 1 << (level - 1)
        array, _ = model.inverse_lifting_1d(columns_first[::step, ::step], None, axis=0)
        columns_first[::step, ::step], _ = model.inverse_lifting_1d(array, None, axis=1)
    assert not np.array_equal(columns_first, reference)
    assert np.array_equal(model.inverse_2d(tile, 2)[0], reference)


def test_2d_inverse_rows_before_columns():
    """The passes run row then column at each level: on saturating data too
    the model's result is the row-first one, with saturation at each pass."""
    cfg = config(8, 8, 1)
    rng = np.random.default_rng(11)
    coef_w = 6
    differ = 0
    for _ in range(50):
        tile = rng.integers(-32, 32, size=(8, 8))
        rows, _ = model.inverse_lifting_1d(tile, coef_w, axis=1)
        row_first, _ = model.inverse_lifting_1d(rows, coef_w, axis=0)
        cols, _ = model.inverse_lifting_1d(tile, coef_w, axis=0)
        column_first, _ = model.inverse_lifting_1d(cols, coef_w, axis=1)
        samples, _ = model.inverse_2d(tile, cfg.levels, coef_w)
        assert np.array_equal(samples, row_first)
        differ += int(not np.array_equal(row_first, column_first))
    assert differ > 25


# The smallest example of the specification (section Inverse transform,
# Lifting equations): an 8 x 8 GRAY tile at one level.
SMALLEST_EXAMPLE = {(1, BAND_LL, 0, 0): 2, (1, BAND_HL, 0, 0): -1, (1, BAND_LH, 0, 0): 0, (1, BAND_HH, 0, 0): 1}


def test_smallest_example():
    """LL(0,0) = 2, HL(0,0) = -1, LH(0,0) = 0, HH(0,0) = 1, every other
    coefficient 0: the row pass rebuilds 2 at (0, 0) and -1 at (1, 0), the
    column pass sample (0, 0) = 2 and every other sample 0; signed GRAY
    output: code 2 at pixel (0, 0), 0 everywhere else, lanes 1 and 2 zero."""
    cfg = config(8, 8, 1, "gray_signed")
    tile = np.zeros((8, 8), dtype=np.int64)
    for (level, band, row, col), value in SMALLEST_EXAMPLE.items():
        tile[model.physical_position(level, band, row, col)] = value
    assert tile[0, 0] == 2 and tile[0, 1] == -1 and tile[1, 1] == 1 and np.abs(tile).sum() == 4
    rows, _ = model.inverse_lifting_1d(tile, DEFAULT.coef_w, axis=1)
    expected_rows = np.zeros((8, 8), dtype=np.int64)
    expected_rows[0, 0], expected_rows[1, 0] = 2, -1
    assert np.array_equal(rows, expected_rows)
    samples, saturated = model.inverse_2d(tile, 1, DEFAULT.coef_w)
    expected = np.zeros((8, 8), dtype=np.int64)
    expected[0, 0] = 2
    assert np.array_equal(samples, expected) and saturated == 0
    # The same tile as 64 beats in arbor-dwt's emission order, through the load and the output stage.
    lanes = [tile, np.zeros_like(tile), np.zeros_like(tile)]
    beats = model.beats_from_tiles(lanes, cfg, model.ORDER_EMISSION)
    assert len(beats) == 64
    assert beats[0][:6] == ((2, 0, 0), LANES_GRAY, 1, BAND_LL, 0, 0)
    assert beats[1][:6] == ((-1, 0, 0), LANES_GRAY, 1, BAND_HL, 0, 0)
    assert beats[8][:6] == ((0, 0, 0), LANES_GRAY, 1, BAND_LH, 0, 0)
    assert beats[9][:6] == ((1, 0, 0), LANES_GRAY, 1, BAND_HH, 0, 0)
    assert [beat.last for beat in beats] == [0] * 63 + [1]
    outcomes, stream = model.decode_stream(beats, cfg, DEFAULT)
    assert [outcome.status for outcome in outcomes] == ["done"]
    codes = np.zeros((8, 8, 3), dtype=np.int64)
    codes[0, 0, 0] = 2
    assert np.array_equal(outcomes[0].codes, codes)
    assert stream[0] == Pixel((2, 0, 0), 0, 0) and stream[1] == Pixel((0, 0, 0), 0, 0)
    assert stream[8] == Pixel((0, 0, 0), 0, 0) and stream[-1] == Pixel((0, 0, 0), 1, 0)
    assert outcomes[0].sticky == 1 << STICKY_TILE_DONE
    # The old order (columns first) rebuilds 3, -1, 1 at (0,0), (0,1), (1,0): the example tells them apart.
    cols, _ = model.inverse_lifting_1d(tile, None, axis=0)
    column_first, _ = model.inverse_lifting_1d(cols, None, axis=1)
    assert (column_first[0, 0], column_first[0, 1], column_first[1, 0]) == (3, -1, 1)
    # And it is what the forward makes of that image (arbor-dwt's smallest example).
    image = np.zeros((8, 8), dtype=np.int64)
    image[0, 0] = 2
    assert np.array_equal(model.forward_2d(image, 1), tile)


def test_2d_inverse_counts_saturations():
    tile = np.full((8, 8), 7)
    tile[0::2, 0::2] = -8
    _, saturated = model.inverse_2d(tile, 1, 4)
    assert saturated > 0
    _, none = model.inverse_2d(np.zeros((8, 8), dtype=np.int64), 1, 4)
    assert none == 0


# ---------------------------------------------------------------------------
# Addresses
# ---------------------------------------------------------------------------

# The example table of section Layout (MAX_TILE 64): level, band, n, m, r, c, bank, word.
ADDRESS_TABLE = [
    (1, BAND_HL, 0, 0, 0, 1, 1, 0x000),
    (1, BAND_LH, 0, 0, 1, 0, 0, 0x020),
    (1, BAND_HH, 0, 0, 1, 1, 1, 0x020),
    (1, BAND_HL, 0, 1, 0, 3, 0, 0x001),
    (1, BAND_HH, 5, 9, 11, 19, 1, 0x169),
    (1, BAND_HH, 31, 31, 63, 63, 0, 0x7FF),
    (2, BAND_HL, 0, 0, 0, 2, 1, 0x001),
    (2, BAND_LH, 3, 2, 14, 8, 1, 0x1C4),
    (2, BAND_HH, 15, 15, 62, 62, 1, 0x7DF),
    (3, BAND_LL, 0, 0, 0, 0, 0, 0x000),
    (3, BAND_LL, 0, 1, 0, 8, 1, 0x004),
    (3, BAND_HL, 0, 0, 0, 4, 1, 0x002),
    (3, BAND_LH, 2, 3, 20, 24, 0, 0x28C),
    (3, BAND_HH, 7, 7, 60, 60, 0, 0x79E),
    (3, BAND_LL, 7, 7, 56, 56, 1, 0x71C),
]


@pytest.mark.parametrize("level, band, row, col, r, c, bank, word", ADDRESS_TABLE)
def test_address_table(level, band, row, col, r, c, bank, word):
    assert model.physical_position(level, band, row, col) == (r, c)
    assert model.beat_address(level, band, row, col, DEFAULT) == (bank, word)
    assert model.position_of(bank, word, DEFAULT) == (r, c)


@pytest.mark.parametrize(
    "params", [DEFAULT, IdwtParams(8, 8, 2), IdwtParams(8, 256, 6), IdwtParams(12, 128, 4)], ids=lambda p: f"tile{p.max_tile}_l{p.levels_max}"
)
def test_address_map_is_a_bijection(params):
    """Every legal tile's W x H positions land on W x H distinct (bank, word)
    pairs inside the banks, each pair maps back to its position, and the tile
    fills rows 0 .. H-1, columns 0 .. W-1 exactly."""
    for cfg in model.legal_configs(params):
        seen = {}
        for level, band, row, col in model.tile_positions(cfg):
            bank, word = model.beat_address(level, band, row, col, params)
            assert bank in (0, 1) and 0 <= word < params.bank_depth
            assert (bank, word) not in seen, (cfg, level, band, row, col, seen.get((bank, word)))
            position = model.physical_position(level, band, row, col)
            assert model.position_of(bank, word, params) == position
            seen[(bank, word)] = position
        assert len(seen) == cfg.width * cfg.height
        assert set(seen.values()) == {(r, c) for r in range(cfg.height) for c in range(cfg.width)}


def test_64x64_uses_every_word_of_both_banks():
    for levels in (1, 2, 3):
        cfg = config(64, 64, levels)
        pairs = {model.beat_address(*position, DEFAULT) for position in model.tile_positions(cfg)}
        assert pairs == {(bank, word) for bank in (0, 1) for word in range(2048)}


def test_bank_is_column_parity():
    assert [model.bank_of_column(c) for c in range(8)] == [0, 1, 1, 0, 1, 0, 0, 1]


@pytest.mark.parametrize("level", [1, 2, 3, 4, 5, 6])
def test_pass_pairs_are_in_both_banks(level):
    """A level-array pair (2j, 2j+1) sits in two banks, even column in par(j),
    and the pairs of every row of the level array cover its columns once."""
    params = IdwtParams(8, 256, 6)
    width = params.max_tile >> (level - 1)
    for r in (0, 1 << (level - 1), params.max_tile - (1 << (level - 1))):
        columns = []
        for pair in range(width // 2):
            words = model.pass_pair_addresses(level, r, pair, params)
            assert set(words) == {0, 1}
            even, even_word = words[model.parity(pair)]
            odd, odd_word = words[1 - model.parity(pair)]
            assert even == pair << level and odd == even + (1 << (level - 1))
            assert model.bank_of_column(even) == model.parity(pair)
            assert model.bank_of_column(odd) != model.bank_of_column(even)
            assert even_word == model.word_address(r, even, params)
            assert odd_word == model.word_address(r, odd, params)
            if level == 1:
                assert even_word == odd_word
            columns += [even, odd]
        assert columns == [index << (level - 1) for index in range(width)]


# ---------------------------------------------------------------------------
# Beat orders
# ---------------------------------------------------------------------------


@pytest.mark.parametrize("cfg", model.legal_configs(DEFAULT), ids=config_id)
def test_orders_are_permutations(cfg):
    positions = set(model.tile_positions(cfg))
    assert len(positions) == cfg.width * cfg.height
    for order in model.ORDERS:
        listed = model.beat_order(cfg, order)
        assert len(listed) == len(positions) and set(listed) == positions, order


def test_resolution_order_shape():
    cfg = config(16, 8, 2)
    order = model.resolution_order(cfg)
    # LL(2) raster, then HL, LH, HH of level 2, then of level 1.
    assert order[:4] == [(2, BAND_LL, 0, 0), (2, BAND_LL, 0, 1), (2, BAND_LL, 0, 2), (2, BAND_LL, 0, 3)]
    assert order[4:8] == [(2, BAND_LL, 1, 0), (2, BAND_LL, 1, 1), (2, BAND_LL, 1, 2), (2, BAND_LL, 1, 3)]
    bands = []
    for level, band, _, _ in order:
        if not bands or bands[-1] != (level, band):
            bands.append((level, band))
    assert bands == [(2, BAND_LL), (2, BAND_HL), (2, BAND_LH), (2, BAND_HH), (1, BAND_HL), (1, BAND_LH), (1, BAND_HH)]
    assert order[-1] == (1, BAND_HH, 3, 7)


def test_emission_order_spec_example():
    """arbor-dwt's specification, section Emission order: a 16 x 16 tile at
    two levels starts with level 1: HL(0,0) .. HL(0,7), LH(0,0), HH(0,0),
    LH(0,1), HH(0,1), .., HH(0,7), HL(1,0), ...; its level 2 starts LL(0,0),
    HL(0,0), LL(0,1), HL(0,1), .., LL(0,3), HL(0,3), LH(0,0), HH(0,0); the
    final beat is HH(3,3) of level 2."""
    order = model.emission_order(config(16, 16, 2))
    level1 = [(1, BAND_HL, 0, col) for col in range(8)]
    for col in range(8):
        level1 += [(1, BAND_LH, 0, col), (1, BAND_HH, 0, col)]
    level1.append((1, BAND_HL, 1, 0))
    assert order[: len(level1)] == level1
    start = 16 * 16 - 8 * 8
    assert all(position[0] == 1 for position in order[:start]) and order[start][0] == 2
    level2 = []
    for col in range(4):
        level2 += [(2, BAND_LL, 0, col), (2, BAND_HL, 0, col)]
    level2 += [(2, BAND_LH, 0, 0), (2, BAND_HH, 0, 0)]
    assert order[start : start + len(level2)] == level2
    assert order[-1] == (2, BAND_HH, 3, 3)


def row_pass_outputs(cfg):
    """(level, band, row, col) of every beat in the order arbor-dwt's row
    passes hand them to its output unit, derived from arbor-dwt's
    specification sample by sample, not from its emission-order loop
    (sections Port schedule, Lifting engine and arbor_dwt_out): the passes
    run COL(1), ROW(1), .., COL(L), ROW(L) and only row passes make beats;
    ROW(k) takes the rows i of the W_k x H_k level array in order and feeds
    each row's samples 0 .. W_k - 1 in order to one context; the engine
    returns pair n = (L[n], H[n]) on sample 2n + 2, and the last pair on
    sample W_k - 1; on an even row i = 2m the pair is (LL(m, n), HL(m, n)),
    on an odd row (LH(m, n), HH(m, n)); LL is a beat at the last level only
    (written back below it); of a pair's two beats the lo one is written
    first."""
    beats = []
    for level in range(1, cfg.levels + 1):
        level_width = cfg.width >> (level - 1)
        level_height = cfg.height >> (level - 1)
        for level_row in range(level_height):
            odd_row = level_row % 2 == 1
            lo_band, hi_band = (BAND_LH, BAND_HH) if odd_row else (BAND_LL, BAND_HL)
            lo_is_beat = odd_row or level == cfg.levels
            for sample in range(level_width):
                completed = []
                if sample % 2 == 0 and sample >= 2:
                    completed.append(sample // 2 - 1)
                if sample == level_width - 1:
                    completed.append(level_width // 2 - 1)
                for pair in completed:
                    if lo_is_beat:
                        beats.append((level, lo_band, level_row >> 1, pair))
                    beats.append((level, hi_band, level_row >> 1, pair))
    return beats


@pytest.mark.parametrize("cfg", model.legal_configs(DEFAULT), ids=config_id)
def test_emission_order_is_the_row_pass_output_order(cfg):
    """The model's emission order is the order in which arbor-dwt's row passes
    produce the beats, derived above from the row-pass schedule and the
    engine rule: every position once, W x H beats, level by level."""
    order = model.emission_order(cfg)
    assert order == row_pass_outputs(cfg)
    assert len(order) == len(set(order)) == cfg.width * cfg.height


def test_emission_order_is_arbor_dwts():
    """Cross-check with arbor-dwt's own model, written from the same section
    of its specification: the same order and the same beats."""
    cfg = config(32, 16, 2)
    pixels = images.make("noise", 32, 16, 8, False)
    beats = model.tile_beats(pixels, cfg, DEFAULT, model.ORDER_EMISSION)
    assert [(b.level, b.band, b.row, b.col) for b in beats] == dwt_model.emission_order(cfg)
    assert beats == dwt_model.expected_beats(pixels, cfg, DEFAULT.dwt_params())


def test_random_order_is_seeded():
    cfg = config(16, 16, 2)
    first = model.random_order(cfg, 5)
    assert first == model.random_order(cfg, 5)
    assert first != model.random_order(cfg, 6)
    assert first != model.resolution_order(cfg)


def test_reorder_keeps_data_and_moves_last():
    cfg = config(16, 8, 1)
    pixels = images.make("ramp_d", 16, 8, 8, False)
    emitted = model.tile_beats(pixels, cfg, DEFAULT)
    by_tag = {(b.level, b.band, b.row, b.col): b.data for b in emitted}
    for order in (model.ORDER_RESOLUTION, model.ORDER_RANDOM):
        beats = model.tile_beats(pixels, cfg, DEFAULT, order, seed=3)
        assert [b.last for b in beats] == [0] * (len(beats) - 1) + [1]
        assert all(by_tag[(b.level, b.band, b.row, b.col)] == b.data for b in beats)
    with pytest.raises(ValueError):
        model.reorder_beats(emitted[:-1], cfg, model.ORDER_RESOLUTION)


def test_beats_from_tiles_matches_forward():
    cfg = config(16, 16, 2, "gray_signed")
    pixels = images.make("checker_4", 16, 16, 8, True)
    lanes = model.forward_tiles(pixels, cfg, DEFAULT)
    assert model.beats_from_tiles(lanes, cfg, model.ORDER_EMISSION) == model.tile_beats(pixels, cfg, DEFAULT)


# ---------------------------------------------------------------------------
# Round trip: forward (arbor-dwt's transform) then inverse (this model)
# ---------------------------------------------------------------------------


@pytest.mark.parametrize("mode", sorted(MODES))
@pytest.mark.parametrize("pix_w", [8, 12])
@pytest.mark.parametrize("kind", images.KINDS)
def test_round_trip_every_image_kind(kind, pix_w, mode):
    params = IdwtParams(pix_w=pix_w)
    for width, height, levels in ((64, 64, 3), (32, 16, 3)):
        cfg = config(width, height, levels, mode)
        pixels = images.make(kind, width, height, pix_w, cfg.signed)
        for order in model.ORDERS:
            assert_round_trip(pixels, cfg, params, order)


@pytest.mark.parametrize("pix_w", [8, 12])
@pytest.mark.parametrize("mode", ["rct_unsigned", "bypass_signed", "gray_unsigned"])
def test_round_trip_every_legal_size(pix_w, mode):
    params = IdwtParams(pix_w=pix_w)
    for index, cfg in enumerate(model.legal_configs(params, **MODES[mode])):
        pixels = images.make("noise", cfg.width, cfg.height, pix_w, cfg.signed, seed=index)
        for order in model.ORDERS:
            assert_round_trip(pixels, cfg, params, order, seed=index)


def test_round_trip_largest_parameters():
    params = IdwtParams(pix_w=12, max_tile=256, levels_max=6)
    for cfg in (TileConfig(256, 256, 6), TileConfig(256, 16, 3, rct=False, signed=True), TileConfig(128, 256, 6, rct=False, gray=True)):
        pixels = images.make("noise", cfg.width, cfg.height, 12, cfg.signed)
        assert_round_trip(pixels, cfg, params, model.ORDER_RANDOM)


def test_forward_produced_tiles_never_saturate():
    """Worst-case growth images at 12 bits and three levels make the largest
    forward values; the inverse passes through them again without saturating."""
    params = WIDE
    cfg = config(64, 64, 3)
    largest = 0
    for kind in images.WORST_KINDS:
        pixels = images.make(kind, 64, 64, 12, False)
        lanes = model.forward_tiles(pixels, cfg, params)
        largest = max(largest, max(int(np.abs(lane).max()) for lane in lanes))
        assert_round_trip(pixels, cfg, params, model.ORDER_RESOLUTION)
    assert largest <= params.coef_bound
    # Well beyond the sample range: the growth of three levels is exercised.
    assert largest > 4 * (2**12 - 1)


# ---------------------------------------------------------------------------
# Output stage
# ---------------------------------------------------------------------------


def test_inverse_rct_hand_pixels():
    # G = 10 - ((-3 + 5) >> 2) = 10, R = 5 + 10, B = -3 + 10
    assert [int(v) for v in model.inverse_rct(10, -3, 5)] == [15, 10, 7]
    # G = 0 - ((-5 - 6) >> 2) = 3 (floor of -2.75 is -3), R = -6 + 3, B = -5 + 3
    assert [int(v) for v in model.inverse_rct(0, -5, -6)] == [-3, 3, -2]
    r, g, b = np.meshgrid(np.arange(-128, 128, 7), np.arange(-128, 128, 5), np.arange(-128, 128, 3))
    y, cb, cr = dwt_model.rct_forward(r, g, b)
    back = model.inverse_rct(y, cb, cr)
    assert all(np.array_equal(got, want) for got, want in zip(back, (r, g, b)))


def test_output_stage_clamp_and_codes():
    lanes = [np.array([200, -300, 127, -128, 0]), np.array([1, 2, 3, 4, 5]), np.array([-1, -2, 128, -129, 0])]
    bypass_unsigned = config(8, 8, 1, "bypass_unsigned")
    codes, clamped = model.output_stage(lanes, bypass_unsigned, DEFAULT)
    assert codes[:, 0].tolist() == [255, 0, 255, 0, 128]
    assert codes[:, 2].tolist() == [127, 126, 255, 0, 128]
    assert clamped[:, 0].tolist() == [True, True, False, False, False]
    assert clamped[:, 2].tolist() == [False, False, True, True, False]
    codes, _ = model.output_stage(lanes, config(8, 8, 1, "bypass_signed"), DEFAULT)
    assert codes[:, 0].tolist() == [127, 128, 127, 128, 0]
    assert codes[:, 2].tolist() == [255, 254, 127, 128, 0]


def test_output_stage_gray():
    lanes = [np.array([5, 900, -900]), np.array([9000, -9000, 1]), np.array([9000, -9000, 1])]
    for mode, lane0 in (("gray_unsigned", [133, 255, 0]), ("gray_signed", [5, 127, 128])):
        codes, clamped = model.output_stage(lanes, config(8, 8, 1, mode), DEFAULT)
        assert codes[:, 0].tolist() == lane0
        assert not codes[:, 1:].any()
        assert clamped.tolist() == [[False] * 3, [True, False, False], [True, False, False]]


def test_output_stage_rct_clamps_after_the_transform():
    # Y = 127, Cb = Cr = 100: G = 127 - 50 = 77, R = B = 177 -> 127 (clamped)
    lanes = [np.array([127]), np.array([100]), np.array([100])]
    codes, clamped = model.output_stage(lanes, config(8, 8, 1, "rct_signed"), DEFAULT)
    assert codes[0].tolist() == [127, 77, 127]
    assert clamped[0].tolist() == [True, False, True]


def test_output_pair():
    pixels, clamped = model.output_pair((1, 2, 3), (-1, -2, 300), config(8, 8, 1, "bypass_unsigned"), DEFAULT)
    assert pixels == ((129, 130, 131), (127, 126, 255)) and clamped


@pytest.mark.parametrize("delta", [1, 40, 200, -200, 5000, -5000])
@pytest.mark.parametrize("mode", ["rct_unsigned", "bypass_signed", "gray_unsigned"])
def test_ll_offset_shifts_every_sample(delta, mode):
    """A constant on every LL coefficient moves every rebuilt sample by it
    exactly, so the clamp is predictable: clip(input + delta)."""
    cfg = config(32, 32, 3, mode)
    params = DEFAULT
    pixels = images.make("ramp_d", 32, 32, 8, cfg.signed)
    lanes = model.forward_tiles(pixels, cfg, params)
    if cfg.rct:
        # Only Y moves: G, R and B all move by delta.
        lanes = model.offset_ll(lanes[:1], cfg, params, delta) + lanes[1:]
    else:
        lanes = model.offset_ll(lanes, cfg, params, delta)
    beats = model.beats_from_tiles(lanes, cfg, model.ORDER_RANDOM)
    outcomes, stream = model.decode_stream(beats, cfg, params)
    outcome = outcomes[0]
    values = dwt_model.level_shift(pixels, 8, cfg.signed) + delta
    expected_clamped = (values > 127) | (values < -128)
    expected = dwt_model.level_unshift(np.clip(values, -128, 127), 8, cfg.signed)
    if cfg.gray:
        expected[:, :, 1:] = 0
        expected_clamped[:, :, 1:] = False
    assert np.array_equal(outcome.codes, expected)
    assert outcome.clamped == int(expected_clamped.sum())
    assert outcome.saturated == 0
    assert outcome.clip == bool(expected_clamped.any())
    assert outcome.sticky == (1 << STICKY_TILE_DONE) | (int(expected_clamped.any()) << STICKY_CLIP)
    assert len(stream) == 32 * 32 and stream[-1].last == 1


def test_random_coefficients_saturate_and_clip():
    cfg = config(16, 16, 2, "bypass_signed")
    lanes = model.random_coefficient_tiles(cfg, DEFAULT, seed=12)
    beats = model.beats_from_tiles(lanes, cfg)
    outcome = model.decode_stream(beats, cfg, DEFAULT)[0][0]
    assert outcome.status == "done" and outcome.saturated > 0 and outcome.clip
    assert outcome.codes.min() >= 0 and outcome.codes.max() <= 255
    gray = model.random_coefficient_tiles(config(16, 16, 2, "gray_signed"), DEFAULT, seed=12, magnitude=10)
    assert not gray[1].any() and not gray[2].any() and np.abs(gray[0]).max() <= 10


# ---------------------------------------------------------------------------
# Load checks and errors
# ---------------------------------------------------------------------------


def good_tile(cfg=None, order=model.ORDER_RESOLUTION, kind="noise", params=DEFAULT, seed=model.ORDER_SEED):
    cfg = cfg or config(8, 8, 2)
    pixels = images.make(kind, cfg.width, cfg.height, params.pix_w, cfg.signed)
    return cfg, pixels, model.tile_beats(pixels, cfg, params, order, seed)


def test_load_writes_of_a_good_tile():
    cfg, _, beats = good_tile(config(16, 8, 2))
    load, rest = model.load_tile(beats, cfg, DEFAULT)
    assert rest == [] and load.done and load.ended
    assert len(load.writes) == 128
    for write, beat in zip(load.writes, beats):
        assert (write.bank, write.word) == model.beat_address(beat.level, beat.band, beat.row, beat.col, DEFAULT)
        assert write.data == beat.data


def test_load_zeroes_lanes_1_and_2_in_gray():
    cfg, _, beats = good_tile(config(8, 8, 1, "gray_unsigned"))
    junk = [beat._replace(data=(beat.data[0], 77, -77)) for beat in beats]
    load, _ = model.load_tile(junk, cfg, DEFAULT)
    assert load.done and all(write.data[1:] == (0, 0) for write in load.writes)
    outcome = model.decode_tile(junk, cfg, DEFAULT)[0]
    clean = model.decode_tile(beats, cfg, DEFAULT)[0]
    assert np.array_equal(outcome.codes, clean.codes)


def outcome_of(beats, cfg):
    outcomes, stream = model.decode_stream(beats, cfg, DEFAULT)
    return outcomes, stream


def discarded(outcome, cause, index):
    assert outcome.status == "discarded"
    assert outcome.cause == cause and outcome.load.error_index == index
    assert outcome.stream == [PIXEL_MARKER]
    assert outcome.sticky == (1 << model.CAUSE_STICKY[cause]) | (1 << STICKY_ABORT_DONE)
    assert not [write for write in outcome.load.writes if write.index >= index]


def test_sticky_bits_of_the_causes():
    assert model.CAUSE_STICKY == {
        CAUSE_DUP: 4,
        CAUSE_TAG: 5,
        CAUSE_LANE: 6,
        CAUSE_SHORT: 7,
        CAUSE_LONG: 8,
        CAUSE_MARK: 9,
    }


@pytest.mark.parametrize("distance", [1, 2, 3, 4, 5, 17])
def test_duplicate_at_any_distance(distance):
    cfg, _, beats = good_tile()
    index = 20
    dup = beats[index - distance]._replace(data=(1, 2, 3))
    stream = beats[:index] + [dup] + beats[index + 1 :]
    outcomes, pixels = outcome_of(stream, cfg)
    assert len(outcomes) == 1
    discarded(outcomes[0], CAUSE_DUP, index)
    assert pixels == [PIXEL_MARKER]
    assert len(outcomes[0].load.writes) == index


TAG_CASES = {
    "level_zero": dict(level=0),
    "level_above_l": dict(level=3),
    "ll_below_l": dict(level=1, band=BAND_LL),
    "row_out": dict(level=2, band=BAND_HH, row=2),
    "col_out": dict(level=1, band=BAND_HL, col=4),
    "row_out_l1": dict(level=1, band=BAND_LH, row=4),
}


@pytest.mark.parametrize("case", sorted(TAG_CASES))
def test_tag_errors(case):
    cfg, _, beats = good_tile()  # 8 x 8 at two levels: subbands 2 x 2 at k = 2, 4 x 4 at k = 1
    index = 9
    fields = dict(level=beats[index].level, band=beats[index].band, row=0, col=0)
    fields.update(TAG_CASES[case])
    bad = beats[index]._replace(**fields)
    discarded(outcome_of(beats[:index] + [bad] + beats[index + 1 :], cfg)[0][0], CAUSE_TAG, index)


def test_largest_tags_are_legal():
    cfg, _, beats = good_tile()
    assert all(model.tag_ok(beat, cfg) for beat in beats)
    assert model.tag_ok(beats[0]._replace(level=2, band=BAND_LL, row=1, col=1), cfg)
    assert model.tag_ok(beats[0]._replace(level=1, band=BAND_HH, row=3, col=3), cfg)


@pytest.mark.parametrize("mode, lanes", [("rct_unsigned", 0b001), ("bypass_signed", 0b011), ("rct_signed", 0b000), ("gray_unsigned", 0b111), ("gray_signed", 0b101)])
def test_lane_errors(mode, lanes):
    cfg, _, beats = good_tile(config(8, 8, 2, mode))
    index = 30
    bad = beats[index]._replace(lanes=lanes)
    discarded(outcome_of(beats[:index] + [bad] + beats[index + 1 :], cfg)[0][0], CAUSE_LANE, index)


def test_short_tile_and_the_next_tile():
    cfg, _, beats = good_tile()
    early = beats[:40] + [beats[40]._replace(last=1)]
    outcomes, pixels = outcome_of(early + beats, cfg)
    assert len(outcomes) == 2
    discarded(outcomes[0], CAUSE_SHORT, 40)
    assert outcomes[1].status == "done"
    assert pixels == [PIXEL_MARKER] + outcomes[1].stream


def test_first_beat_with_last_is_short():
    cfg, _, beats = good_tile()
    outcomes, _ = outcome_of([beats[0]._replace(last=1)], cfg)
    discarded(outcomes[0], CAUSE_SHORT, 0)


def test_long_tile_drops_through_next_last():
    cfg, _, beats = good_tile()
    long_tile = beats[:-1] + [beats[-1]._replace(last=0)]
    # Beats after the failing one are dropped without checks (junk tags included) through coef_last.
    junk = [beats[0]._replace(level=0), beats[5], beats[7]._replace(last=1)]
    outcomes, pixels = outcome_of(long_tile + junk + beats, cfg)
    assert len(outcomes) == 2
    discarded(outcomes[0], CAUSE_LONG, 63)
    assert len(outcomes[0].load.beats) == 64 + 3
    assert outcomes[1].status == "done"
    assert pixels == [PIXEL_MARKER] + outcomes[1].stream


def test_incoming_marker_ends_the_tile():
    cfg, _, beats = good_tile()
    for index in (0, 1, 33, 63):
        outcomes, pixels = outcome_of(beats[:index] + [abort_marker()] + beats, cfg)
        assert len(outcomes) == 2
        discarded(outcomes[0], CAUSE_MARK, index)
        assert outcomes[1].status == "done" and pixels[0] == PIXEL_MARKER


def test_marker_ends_a_discard():
    cfg, _, beats = good_tile()
    bad = beats[:3] + [beats[2]] + beats[4:10] + [abort_marker()] + beats
    outcomes, _ = outcome_of(bad, cfg)
    discarded(outcomes[0], CAUSE_DUP, 3)
    assert len(outcomes[0].load.beats) == 11 and outcomes[1].status == "done"


def test_error_on_the_end_beat_ends_the_tile():
    """A failing beat that carries coef_last is the tile's end: the next beat
    starts a new tile (no discard of later beats)."""
    cfg, _, beats = good_tile()
    bad_last = beats[-1]._replace(level=0)
    outcomes, _ = outcome_of(beats[:-1] + [bad_last] + beats, cfg)
    discarded(outcomes[0], CAUSE_TAG, 63)
    assert outcomes[1].status == "done"


PRIORITY_CASES = [
    # (changes to a mid-tile beat, expected cause)
    (dict(abort=1, level=0, lanes=0), CAUSE_MARK),
    (dict(level=0, lanes=0b010), CAUSE_TAG),
    (dict(lanes=0b010, duplicate=True), CAUSE_LANE),
    (dict(duplicate=True, last=1), CAUSE_DUP),
    (dict(last=1), CAUSE_SHORT),
]


@pytest.mark.parametrize("changes, cause", PRIORITY_CASES, ids=[c for _, c in PRIORITY_CASES])
def test_check_priority(changes, cause):
    cfg, _, beats = good_tile()
    index = 12
    changes = dict(changes)
    base = beats[5] if changes.pop("duplicate", False) else beats[index]
    bad = base._replace(**changes)
    outcome = outcome_of(beats[:index] + [bad] + beats[index + 1 :], cfg)[0][0]
    assert outcome.cause == cause and outcome.load.error_index == index


def test_long_beats_when_duplicate_is_beat_w_h():
    """A duplicate that is beat W x H without last is DUP (higher priority)."""
    cfg, _, beats = good_tile()
    bad = beats[:-1] + [beats[0]._replace(last=0)]
    outcome = outcome_of(bad + [beats[0]._replace(last=1)], cfg)[0][0]
    assert outcome.cause == CAUSE_DUP and outcome.load.error_index == 63


def test_check_beat_direct():
    cfg = config(8, 8, 2)
    good = model.Beat((0, 0, 0), LANES_ALL, 2, BAND_LL, 0, 0, 0, 0)
    assert model.check_beat(good, 1, cfg, set()) is None
    assert model.check_beat(good, 1, cfg, {(0, 0)}) == CAUSE_DUP
    assert model.check_beat(good, 64, cfg, set()) == CAUSE_LONG
    assert model.check_beat(good._replace(last=1), 64, cfg, set()) is None
    assert model.check_beat(good._replace(last=1), 63, cfg, set()) == CAUSE_SHORT
    assert model.check_beat(good._replace(lanes=LANES_GRAY), 1, cfg, set()) == CAUSE_LANE


def test_stream_of_tiles_with_a_discard_in_the_middle():
    params = DEFAULT
    cfg_a = config(8, 8, 1)
    cfg_b = config(16, 8, 2, "bypass_signed")
    cfg_c = config(8, 16, 2, "gray_unsigned")
    _, pixels_a, beats_a = good_tile(cfg_a, model.ORDER_EMISSION)
    _, _, beats_b = good_tile(cfg_b, model.ORDER_RANDOM)
    _, pixels_c, beats_c = good_tile(cfg_c, model.ORDER_RANDOM)
    bad_b = beats_b[:50] + [beats_b[10]] + beats_b[51:]
    outcomes, stream = model.decode_stream(beats_a + bad_b + beats_c, [cfg_a, cfg_b, cfg_c], params)
    assert [outcome.status for outcome in outcomes] == ["done", "discarded", "done"]
    assert stream == outcomes[0].stream + [PIXEL_MARKER] + outcomes[2].stream
    assert np.array_equal(outcomes[0].codes, pixels_a)
    assert np.array_equal(outcomes[2].codes, model.expected_pixels(pixels_c, cfg_c))
    assert model.sticky_of(outcomes) == (1 << STICKY_TILE_DONE) | (1 << STICKY_ABORT_DONE) | (1 << model.STICKY_DUP_ERR)
    with pytest.raises(ValueError):
        model.decode_stream(beats_a + beats_a, [cfg_a], params)


def test_open_tile_sends_nothing():
    cfg, _, beats = good_tile()
    outcomes, stream = model.decode_stream(beats[:30], cfg, DEFAULT)
    assert outcomes[0].status == "open" and stream == []
    outcomes, stream = model.decode_stream(beats[:3] + [beats[1]] + beats[4:30], cfg, DEFAULT)
    assert outcomes[0].status == "open" and outcomes[0].cause == CAUSE_DUP and stream == []


def test_abort_in_load():
    cfg, _, beats = good_tile()
    outcomes, stream = model.decode_stream(beats + beats, cfg, DEFAULT, aborted={0})
    assert [outcome.status for outcome in outcomes] == ["aborted", "done"]
    assert stream[0] == PIXEL_MARKER and len(stream) == 1 + 64
    assert outcomes[0].sticky == 1 << STICKY_ABORT_DONE


def test_aborted_stream_rule():
    cfg, _, beats = good_tile()
    full = model.decode_stream(beats, cfg, DEFAULT)[1]
    prefix = [Pixel(pixel.data, 0, 0) for pixel in full]
    assert model.aborted_stream_ok([PIXEL_MARKER], full)
    assert model.aborted_stream_ok(prefix[:10] + [PIXEL_MARKER], full)
    assert model.aborted_stream_ok(prefix[:62] + [PIXEL_MARKER], full)
    assert model.aborted_stream_ok(full + [PIXEL_MARKER], full)
    assert not model.aborted_stream_ok(prefix[:9] + [PIXEL_MARKER], full)  # not whole pairs
    assert not model.aborted_stream_ok(prefix[:10], full)  # no marker
    assert not model.aborted_stream_ok(prefix[1:11] + [PIXEL_MARKER], full)  # not a prefix
    assert not model.aborted_stream_ok(prefix + [PIXEL_MARKER], full)  # whole tile without pix_last
    assert not model.aborted_stream_ok(full[:10] + [PIXEL_MARKER, PIXEL_MARKER], full)


def test_aborted_prefix_range_by_pass():
    """Section Errors with the pass order ROW(L), COL(L), .., ROW(1), COL(1):
    the marker alone before ROW(1); in ROW(1) up to the rows its reads
    complete (output row i - 2 per read of row i: 30 of 32 rows); in COL(1),
    the flush, at least those and up to the whole tile; in the DRAIN after
    COL(1) the whole tile."""
    cfg = config(32, 32, 3)
    for level in (3, 2):
        for phase in (model.PHASE_ROW, model.PHASE_COL, model.PHASE_DRAIN):
            assert model.aborted_prefix_range(cfg, phase, level) == (0, 0)
    assert model.aborted_prefix_range(cfg, model.PHASE_ROW, 1) == (0, 30 * 32)
    assert model.aborted_prefix_range(cfg, model.PHASE_COL, 1) == (30 * 32, 32 * 32)
    assert model.aborted_prefix_range(cfg, model.PHASE_DRAIN, 1) == (32 * 32, 32 * 32)
    assert model.aborted_prefix_range(config(16, 8, 1), model.PHASE_COL, 1) == (6 * 16, 8 * 16)
    with pytest.raises(ValueError):
        model.aborted_prefix_range(cfg, model.PHASE_ROW, 4)
    with pytest.raises(ValueError):
        model.aborted_prefix_range(cfg, 2, 1)


def test_load_rejects_an_illegal_set():
    with pytest.raises(ValueError):
        model.load_tile([], TileConfig(8, 8, 3), DEFAULT)


# ---------------------------------------------------------------------------
# Port encodings
# ---------------------------------------------------------------------------


def test_port_encodings():
    word = model.pack_coef_data((-1, 5, -8192), 14)
    assert word == (0x3FFF | (5 << 14) | (0x2000 << 28))
    assert model.unpack_lanes(word, 14) == (-1, 5, -8192)
    assert model.pixel_word(Pixel((1, 2, 255), 0, 0), 8) == 0xFF0201
    assert model.pixel_word(PIXEL_MARKER, 12) == 0
