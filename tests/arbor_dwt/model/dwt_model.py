"""Bit-exact NumPy model of arbor-dwt: level shift, RCT, reversible 5/3 DWT, beats.

Written from the specification alone (sections Validation, Level shift and
component transform, Lifting, Coefficient width, Beat format, Emission order,
Abort marker; for the length of an aborted tile's prefix also Port schedule,
Flow control and credits, Errors and Tile FSM). All arithmetic is int64;
every floor is a >> or a //.
"""

from collections import namedtuple
from dataclasses import dataclass
from fractions import Fraction

import numpy as np

BAND_LL, BAND_HL, BAND_LH, BAND_HH = 0, 1, 2, 3
BAND_NAMES = {BAND_LL: "LL", BAND_HL: "HL", BAND_LH: "LH", BAND_HH: "HH"}
DETAIL_BANDS = (BAND_HL, BAND_LH, BAND_HH)

LANES_ALL = 0b111
LANES_GRAY = 0b001
LANES_NONE = 0b000
LANE_COUNT = 3


def clog2(value):
    """Ceiling of log2 for value >= 1, as Verilog's $clog2."""
    return (value - 1).bit_length()


def is_power_of_two(value):
    return isinstance(value, (int, np.integer)) and value > 0 and (value & (value - 1)) == 0


def coef_bound_for(pix_w, levels):
    """COEF_BOUND of the specification, section Coefficient width (integer division)."""
    return (9 ** (levels - 1)) * (2 ** (pix_w + 2) + 2) // (4 ** (levels - 1)) - 6


@dataclass(frozen=True)
class TileConfig:
    """One register set: the fields of CFG and SIZE (width and height in samples)."""

    width: int
    height: int
    levels: int
    signed: bool = False
    rct: bool = True
    gray: bool = False
    enable: bool = True

    @property
    def lane_mask(self):
        return LANES_GRAY if self.gray else LANES_ALL


@dataclass(frozen=True)
class Params:
    """Design parameters and the widths the specification derives from them."""

    pix_w: int = 8
    max_tile: int = 64
    levels_max: int = 3

    def __post_init__(self):
        if not 8 <= self.pix_w <= 12:
            raise ValueError(f"PIX_W {self.pix_w} outside 8 to 12")
        if not (is_power_of_two(self.max_tile) and 8 <= self.max_tile <= 256):
            raise ValueError(f"MAX_TILE {self.max_tile} is not a power of two in 8 to 256")
        if not 1 <= self.levels_max <= 6:
            raise ValueError(f"LEVELS_MAX {self.levels_max} outside 1 to 6")
        if (self.max_tile >> self.levels_max) < 2:
            raise ValueError("MAX_TILE >> LEVELS_MAX must be at least 2")

    @property
    def coef_bound(self):
        """Largest coefficient magnitude at any legal setting (HH of level LEVELS_MAX)."""
        return coef_bound_for(self.pix_w, self.levels_max)

    @property
    def coef_w(self):
        """Magnitude bits of COEF_BOUND plus a sign bit."""
        return clog2(self.coef_bound + 1) + 1

    @property
    def in_w(self):
        return self.pix_w + 1

    @property
    def word_w(self):
        return 2 * self.coef_w

    @property
    def log2_tile(self):
        return self.max_tile.bit_length() - 1

    @property
    def mem_addr_w(self):
        return 2 * self.log2_tile - 1

    @property
    def mem_depth(self):
        return self.max_tile * self.max_tile // 2

    @property
    def level_w(self):
        return clog2(self.levels_max + 1)

    @property
    def pos_w(self):
        return self.log2_tile - 1


# One output beat. data: three signed ints, lane 0..2, zero in a lane whose
# mask bit is 0; lanes: 0b111, 0b001 (GRAY) or 0 (abort marker); last and
# abort are 0 or 1.
Beat = namedtuple("Beat", "data lanes level band row col last abort")


def abort_marker():
    """The abort marker: coef_abort = coef_last = 1, lane mask zero, every other field zero."""
    return Beat(data=(0, 0, 0), lanes=LANES_NONE, level=0, band=0, row=0, col=0, last=1, abort=1)


# ---------------------------------------------------------------------------
# Validation
# ---------------------------------------------------------------------------


def is_legal(cfg, params):
    """True when the set passes every rule of the specification, section Validation.

    Width and height may be any integer (the register fields keep 16 bits,
    so values such as 0 or 320 can be written and must be rejected).
    """
    for side in (cfg.width, cfg.height):
        if not (is_power_of_two(side) and 8 <= side <= params.max_tile):
            return False
    if not 1 <= cfg.levels <= params.levels_max:
        return False
    if (min(cfg.width, cfg.height) >> cfg.levels) < 2:
        return False
    if cfg.gray and cfg.rct:
        return False
    return True


def legal_configs(params, signed=False, rct=True, gray=False):
    """Every legal (width, height, levels) at these parameters, as TileConfigs."""
    sides = [1 << bits for bits in range(3, params.log2_tile + 1)]
    configs = []
    for width in sides:
        for height in sides:
            for levels in range(1, params.levels_max + 1):
                cfg = TileConfig(width, height, levels, signed=signed, rct=rct, gray=gray)
                if is_legal(cfg, params):
                    configs.append(cfg)
    return configs


# ---------------------------------------------------------------------------
# Level shift and component transform
# ---------------------------------------------------------------------------


def level_shift(samples, pix_w, signed):
    """Raw pixel-port codes to signed PIX_W-bit sample values (int64 array).

    The pixel port always carries a raw PIX_W-bit code 0 .. 2^PIX_W - 1 per
    lane. SIGNED = 0: the code is an unsigned sample and the DC level shift
    subtracts 2^(PIX_W-1) (the inversion of the MSB). SIGNED = 1: the code is
    the sample's two's-complement bit pattern, so codes 2^(PIX_W-1) and above
    stand for code - 2^PIX_W, and the value passes unchanged. A negative
    Python integer is not a raw code and is rejected.
    """
    codes = np.asarray(samples, dtype=np.int64)
    if np.any(codes < 0) or np.any(codes >= (1 << pix_w)):
        raise ValueError(f"raw sample code outside 0 .. 2^{pix_w} - 1")
    half = 1 << (pix_w - 1)
    if signed:
        return np.where(codes >= half, codes - (1 << pix_w), codes)
    return codes - half


def level_unshift(values, pix_w, signed):
    """Inverse of level_shift: signed PIX_W-bit values back to raw port codes."""
    values = np.asarray(values, dtype=np.int64)
    half = 1 << (pix_w - 1)
    if np.any(values < -half) or np.any(values >= half):
        raise ValueError(f"sample value outside the signed {pix_w}-bit range")
    if signed:
        return values & ((1 << pix_w) - 1)
    return values + half


def rct_forward(r, g, b):
    """Reversible component transform (JPEG 2000 Part 1, annex G): (Y, Cb, Cr)."""
    r = np.asarray(r, dtype=np.int64)
    g = np.asarray(g, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    y = (r + 2 * g + b) >> 2
    cb = b - g
    cr = r - g
    return y, cb, cr


def rct_inverse(y, cb, cr):
    """Inverse RCT: G = Y - floor((Cb + Cr) / 4), R = Cr + G, B = Cb + G."""
    y = np.asarray(y, dtype=np.int64)
    cb = np.asarray(cb, dtype=np.int64)
    cr = np.asarray(cr, dtype=np.int64)
    g = y - ((cb + cr) >> 2)
    r = cr + g
    b = cb + g
    return r, g, b


def _check_pixels(pixels, cfg):
    pixels = np.asarray(pixels, dtype=np.int64)
    if pixels.shape != (cfg.height, cfg.width, LANE_COUNT):
        raise ValueError(f"pixels of shape {pixels.shape}, expected ({cfg.height}, {cfg.width}, 3)")
    return pixels


def components(pixels, cfg, params):
    """The three lanes that enter level 1: a list of int64 (H x W) arrays.

    RCT: Y, Cb, Cr of the shifted R, G, B. Bypass: the shifted R, G, B.
    GRAY: lane 0 is the shifted input lane 0; lanes 1 and 2 are zeros (the
    input lanes 1 and 2 are ignored, whatever they carry).
    """
    pixels = _check_pixels(pixels, cfg)
    if cfg.gray and cfg.rct:
        raise ValueError("GRAY and RCT together are not a legal set")
    if cfg.gray:
        gray = level_shift(pixels[:, :, 0], params.pix_w, cfg.signed)
        zeros = np.zeros_like(gray)
        return [gray, zeros, zeros.copy()]
    shifted = level_shift(pixels, params.pix_w, cfg.signed)
    red, green, blue = shifted[:, :, 0], shifted[:, :, 1], shifted[:, :, 2]
    if cfg.rct:
        return list(rct_forward(red, green, blue))
    return [red.copy(), green.copy(), blue.copy()]


# ---------------------------------------------------------------------------
# Reversible 5/3 lifting
# ---------------------------------------------------------------------------


def _check_line_length(length):
    if length < 2 or length % 2:
        raise ValueError(f"line length {length}: the 5/3 lifting needs an even length of at least 2")


def lift53_forward_1d(x, axis=-1):
    """Forward reversible 5/3 lifting of lines along axis: (low L[n], high H[n]).

    predict H[n] = x[2n+1] - floor((x[2n] + x[2n+2]) / 2)
    update  L[n] = x[2n]   + floor((H[n-1] + H[n] + 2) / 4)
    with the whole-sample symmetric extension x[N] = x[N-2], H[-1] = H[0].
    """
    lines = np.moveaxis(np.asarray(x, dtype=np.int64), axis, -1)
    _check_line_length(lines.shape[-1])
    even = lines[..., 0::2]
    odd = lines[..., 1::2]
    even_next = np.concatenate([even[..., 1:], even[..., -1:]], axis=-1)
    high = odd - ((even + even_next) >> 1)
    high_prev = np.concatenate([high[..., :1], high[..., :-1]], axis=-1)
    low = even + ((high_prev + high + 2) >> 2)
    return np.moveaxis(low, -1, axis), np.moveaxis(high, -1, axis)


def lift53_inverse_1d(low, high, axis=-1):
    """Inverse 5/3 lifting: undo the update, then the predict, and interleave."""
    low = np.moveaxis(np.asarray(low, dtype=np.int64), axis, -1)
    high = np.moveaxis(np.asarray(high, dtype=np.int64), axis, -1)
    if low.shape != high.shape or low.shape[-1] < 1:
        raise ValueError("low and high halves must have the same, non-empty shape")
    high_prev = np.concatenate([high[..., :1], high[..., :-1]], axis=-1)
    even = low - ((high_prev + high + 2) >> 2)
    even_next = np.concatenate([even[..., 1:], even[..., -1:]], axis=-1)
    odd = high + ((even + even_next) >> 1)
    lines = np.empty(low.shape[:-1] + (2 * low.shape[-1],), dtype=np.int64)
    lines[..., 0::2] = even
    lines[..., 1::2] = odd
    return np.moveaxis(lines, -1, axis)


def dwt53_forward_trace(array, levels):
    """Forward 2-D transform returning (subbands, intermediates).

    subbands: {(level, band): array}, LL only for the last level.
    intermediates: {(level, name): array} for every value a level writes,
    name in "col_low", "col_high" (column pass) and "LL" (every level's LL).
    """
    current = np.asarray(array, dtype=np.int64)
    if current.ndim != 2:
        raise ValueError("the 2-D transform takes a 2-D array")
    if levels < 1:
        raise ValueError("at least one level")
    height, width = current.shape
    if height % (1 << levels) or width % (1 << levels):
        raise ValueError(f"a {width} x {height} array cannot take {levels} levels")
    subbands = {}
    intermediates = {}
    for level in range(1, levels + 1):
        # Column pass (JPEG 2000 Part 1, annex F, VER_SD): every column is a
        # line; L to the even, H to the odd rows.
        col_low, col_high = lift53_forward_1d(current, axis=0)
        # Row pass (HOR_SD): vertically low rows give LL and HL, vertically
        # high rows LH and HH.
        ll, hl = lift53_forward_1d(col_low, axis=1)
        lh, hh = lift53_forward_1d(col_high, axis=1)
        subbands[(level, BAND_HL)] = hl
        subbands[(level, BAND_LH)] = lh
        subbands[(level, BAND_HH)] = hh
        intermediates[(level, "col_low")] = col_low
        intermediates[(level, "col_high")] = col_high
        intermediates[(level, "LL")] = ll
        current = ll
    subbands[(levels, BAND_LL)] = current
    return subbands, intermediates


def dwt53_forward_2d(array, levels):
    """Forward 2-D 5/3 DWT: {(level, band): array}, columns then rows per level
    (annex F, 2D_SD), level k+1 on the LL of level k, LL kept for the last
    level only."""
    subbands, _ = dwt53_forward_trace(array, levels)
    return subbands


def dwt53_inverse_2d(subbands, levels, shape):
    """Inverse of dwt53_forward_2d (annex F, 2D_SR): rows then columns, from
    the last level down."""
    current = np.asarray(subbands[(levels, BAND_LL)], dtype=np.int64)
    for level in range(levels, 0, -1):
        col_low = lift53_inverse_1d(current, subbands[(level, BAND_HL)], axis=1)
        col_high = lift53_inverse_1d(subbands[(level, BAND_LH)], subbands[(level, BAND_HH)], axis=1)
        current = lift53_inverse_1d(col_low, col_high, axis=0)
    if current.shape != tuple(shape):
        raise ValueError(f"subbands rebuild a {current.shape} array, expected {tuple(shape)}")
    return current


# ---------------------------------------------------------------------------
# Coefficient bounds
# ---------------------------------------------------------------------------


def level_bounds(pix_w, levels):
    """Per-level bounds of the specification's table, section Coefficient width.

    {(level, name): Fraction} with name "input", "col_low", "col_high", "LL",
    "HL", "LH", "HH"; M_1 = 2^PIX_W - 1 and M_(k+1) = the LL bound of level k.
    HL is the row H of a column-L row, LH the row L of a column-H row.
    """
    bounds = {}
    bound_in = Fraction(2**pix_w - 1)
    for level in range(1, levels + 1):
        bounds[(level, "input")] = bound_in
        bounds[(level, "col_low")] = Fraction(3, 2) * bound_in + Fraction(3, 4)
        bounds[(level, "col_high")] = 2 * bound_in
        bounds[(level, "LL")] = Fraction(9, 4) * bound_in + Fraction(15, 8)
        bounds[(level, "HL")] = 3 * bound_in + Fraction(3, 2)
        bounds[(level, "LH")] = 3 * bound_in + Fraction(3, 4)
        bounds[(level, "HH")] = 4 * bound_in
        bound_in = bounds[(level, "LL")]
    return bounds


def max_abs_coefficient(beats):
    """Largest |coefficient| over the data lanes of a beat list."""
    return max((abs(value) for beat in beats for value in beat.data), default=0)


def max_abs_value(pixels, cfg, params):
    """Largest |value| the tile's transform stores: level-1 inputs, column-pass
    outputs and every subband (intermediate LL included), over all lanes."""
    largest = 0
    for lane in components(pixels, cfg, params):
        subbands, intermediates = dwt53_forward_trace(lane, cfg.levels)
        arrays = [lane] + list(subbands.values()) + list(intermediates.values())
        largest = max(largest, max(int(np.abs(array).max()) for array in arrays))
    return largest


# ---------------------------------------------------------------------------
# Output stream
# ---------------------------------------------------------------------------


def subband_shape(cfg, level):
    """(rows, columns) of every subband of a level: (H >> level, W >> level)."""
    return cfg.height >> level, cfg.width >> level


def emission_order(cfg):
    """(level, band, row, col) of every beat, in the specification's emission
    order: level by level, each in the order its row pass produces them."""
    order = []
    for level in range(1, cfg.levels + 1):
        level_width = cfg.width >> (level - 1)
        level_height = cfg.height >> (level - 1)
        for level_row in range(level_height):
            row = level_row >> 1
            for col in range(level_width // 2):
                if level_row % 2 == 0:
                    # Vertically low row: LL at the last level, then HL.
                    if level == cfg.levels:
                        order.append((level, BAND_LL, row, col))
                    order.append((level, BAND_HL, row, col))
                else:
                    # Vertically high row: LH, then HH.
                    order.append((level, BAND_LH, row, col))
                    order.append((level, BAND_HH, row, col))
    return order


def expected_beats(pixels, cfg, params):
    """Every beat of one tile, in emission order, coef_last on the final one."""
    if not is_legal(cfg, params):
        raise ValueError(f"illegal set {cfg} at {params}")
    mask = cfg.lane_mask
    lanes = components(pixels, cfg, params)
    lane_subbands = [
        dwt53_forward_2d(lane, cfg.levels) if (mask >> index) & 1 else None
        for index, lane in enumerate(lanes)
    ]
    order = emission_order(cfg)
    beats = []
    for index, (level, band, row, col) in enumerate(order):
        data = tuple(
            int(subbands[(level, band)][row, col]) if subbands is not None else 0
            for subbands in lane_subbands
        )
        last = 1 if index == len(order) - 1 else 0
        beats.append(Beat(data, mask, level, band, row, col, last, 0))
    return beats


# ---------------------------------------------------------------------------
# Aborted tiles
# ---------------------------------------------------------------------------

# STATUS.PHASE codes of the pass phases (section Register map).
PHASE_ROW, PHASE_COL, PHASE_DRAIN = 4, 5, 6
# The credit pool and the most beats one read creates (section Flow control
# and credits).
OUT_CREDITS = 32
BEATS_PER_READ_MAX = 4
# Fewest cycles from a row-pass read to its beats on the port: the read is on
# the port flops in cycle t, its even sample reaches the engines in t+2
# (section Port schedule), the engine returns a pair LIFT_LAT = 4 cycles
# after its trigger sample, in t+6 at the earliest (section Lifting engine),
# and a beat whose tags are presented in t+6 is on coef_* in t+9 at the
# earliest (section Flow control and credits).
READ_TO_PORT_MIN = 9
# Fewest beats in flight, not yet on the port, at an ABORT in a row pass with
# coef_ready high (see aborted_prefix_range).
ROW_PASS_IN_FLIGHT_MIN = 3
# What the consumer did before the ABORT, for aborted_prefix_range.
READY_UNKNOWN = "unknown"
READY_HIGH = "coef_ready high"
READY_STALLED = "coef_ready low, reads waiting for credits"


def level_beat_count(cfg, level):
    """Beats of one level (section Emission order): HL, LH and HH, plus LL at the last level."""
    rows, cols = subband_shape(cfg, level)
    return rows * cols * (4 if level == cfg.levels else 3)


def beats_through_level(cfg, level):
    """Beats of levels 1 .. level together (0 for level 0)."""
    return sum(level_beat_count(cfg, lvl) for lvl in range(1, level + 1))


def aborted_prefix_range(
    cfg, phase, level, entered_from=None, out_by_pulse=0, out_by_next=None, ready=READY_UNKNOWN
):
    """(fewest, most) beats an aborted tile sends before its marker, for an
    ABORT whose command pulse falls in pass phase `phase` (PHASE_ROW,
    PHASE_COL or PHASE_DRAIN) of `level` while the tile is in flight.

    entered_from: the phase DRAIN was entered from (PHASE_COL or PHASE_ROW;
    None when unknown). out_by_pulse, out_by_next: beats of the tile that
    transferred on the port in the cycles up to and including the pulse's
    cycle, and up to and including the cycle after it. ready: READY_HIGH
    when coef_ready was high all through the row pass up to the pulse,
    READY_STALLED when coef_ready was held low long enough before the pulse
    that the reads wait for credits (and no beat transferred meanwhile).

    From the specification: an ABORT during ROW, COL or DRAIN stops the reads
    and lets every beat in flight leave, then the marker (sections Errors,
    Abort marker); a beat is in flight from the read that creates it (section
    Flow control and credits); passes run COL(1), ROW(1), .., COL(L), ROW(L),
    a pass ending when its last read is issued (section Tile FSM), and only
    row passes make beats (sections Port schedule, Emission order). So:

    - COL(k), and DRAIN after COL(k): every read of ROW(1) .. ROW(k-1) was
      issued and COL(k) makes none: exactly the beats of levels 1 .. k-1
      (none for k = 1).
    - DRAIN after ROW(k): every read of ROW(k) was issued: exactly the beats
      of levels 1 .. k (at k = L the whole tile, coef_last included, then the
      marker: an ABORT after the last read).
    - ROW(k): the beats already out, and those of reads issued before the
      ABORT takes effect, which at most includes the read on the port in the
      cycle after the pulse (decided in the pulse's cycle: the specification
      does not say whether that decision sees the ABORT). A read is issued
      only with credits for its beats, and a beat keeps its credit until it
      transfers, so the beats created never exceed the beats transferred by
      then plus OUT_CREDITS: at most out_by_next + OUT_CREDITS, and at most
      the beats of levels 1 .. k. At least the beats out at the pulse, and:
      with coef_ready high, once a beat of level k is out (so ROW(k) began
      READ_TO_PORT_MIN cycles or more before the pulse), the eight cycles
      before the pulse hold four read slots, each with a read of ROW(k) (one
      read every second cycle; a consumer of one beat per clock never
      throttles the passes; the phase is still ROW, so the last read is not
      issued yet), whose beats reach the port only after the pulse. Of four
      consecutive reads at most one is the word 0 of a row (0 beats) when a
      row has four words or more, and each other read creates at least one;
      with two words a row, two of the four are last words of two beats or
      more: at least ROW_PASS_IN_FLIGHT_MIN = 3 beats beyond out_by_pulse.
      With coef_ready held low, the reads go on until fewer than
      BEATS_PER_READ_MAX credits are free, so at least OUT_CREDITS -
      (BEATS_PER_READ_MAX - 1) beats are held beyond those out, and no read
      can be issued after the pulse.
    """
    if phase not in (PHASE_ROW, PHASE_COL, PHASE_DRAIN) or not 1 <= level <= cfg.levels:
        raise ValueError(f"phase {phase} level {level} is not a pass of a {cfg.levels}-level tile")
    before = beats_through_level(cfg, level - 1)
    through = beats_through_level(cfg, level)
    if phase == PHASE_COL:
        return before, before
    if phase == PHASE_DRAIN:
        if entered_from == PHASE_COL:
            return before, before
        if entered_from == PHASE_ROW:
            return through, through
        if entered_from is None:
            return before, through
        raise ValueError(f"DRAIN is entered from ROW or COL, not from phase {entered_from}")
    if out_by_next is None:
        out_by_next = out_by_pulse
    if not before <= out_by_pulse <= out_by_next <= through:
        raise ValueError(f"{out_by_pulse}, {out_by_next} beats out do not fit ROW({level}) of {cfg}")
    fewest = out_by_pulse
    most = min(through, out_by_next + OUT_CREDITS)
    if ready == READY_HIGH and out_by_pulse > before:
        fewest = out_by_pulse + ROW_PASS_IN_FLIGHT_MIN
    elif ready == READY_STALLED:
        fewest = out_by_pulse + OUT_CREDITS - (BEATS_PER_READ_MAX - 1)
    elif ready not in (READY_HIGH, READY_UNKNOWN):
        raise ValueError(f"unknown consumer state {ready}")
    return min(fewest, through), most


def reconstruct(beats, cfg, params):
    """Raw pixel array (H, W, 3) rebuilt from a tile's beats by the inverse
    5/3, the inverse RCT and the inverse level shift.

    Each coefficient is placed by its beat's level, band, row and column, so
    the beats may come in any order, but every subband position must appear
    exactly once and every beat must carry the tile's lane mask. GRAY
    rebuilds lane 0 only; lanes 1 and 2 of the result are raw code 0.
    """
    if not is_legal(cfg, params):
        raise ValueError(f"illegal set {cfg} at {params}")
    mask = cfg.lane_mask
    bands_at = {level: list(DETAIL_BANDS) for level in range(1, cfg.levels + 1)}
    bands_at[cfg.levels].append(BAND_LL)
    lane_subbands = []
    seen = {}
    for _ in range(LANE_COUNT):
        lane_subbands.append(
            {
                (level, band): np.zeros(subband_shape(cfg, level), dtype=np.int64)
                for level, bands in bands_at.items()
                for band in bands
            }
        )
    for key in lane_subbands[0]:
        seen[key] = np.zeros(lane_subbands[0][key].shape, dtype=bool)
    for beat in beats:
        if beat.abort:
            raise ValueError("an abort marker is not a coefficient of the tile")
        if beat.lanes != mask:
            raise ValueError(f"beat lane mask {beat.lanes:#05b}, tile mask {mask:#05b}")
        key = (beat.level, beat.band)
        if key not in seen:
            raise ValueError(f"no subband {BAND_NAMES.get(beat.band, beat.band)} at level {beat.level}")
        rows, cols = seen[key].shape
        if not (0 <= beat.row < rows and 0 <= beat.col < cols):
            raise ValueError(f"position ({beat.row}, {beat.col}) outside subband {key}")
        if seen[key][beat.row, beat.col]:
            raise ValueError(f"position ({beat.row}, {beat.col}) of subband {key} sent twice")
        seen[key][beat.row, beat.col] = True
        for lane in range(LANE_COUNT):
            lane_subbands[lane][key][beat.row, beat.col] = beat.data[lane]
    for key, filled in seen.items():
        if not filled.all():
            raise ValueError(f"subband {key} misses {int((~filled).sum())} coefficients")
    shape = (cfg.height, cfg.width)
    lanes = [dwt53_inverse_2d(subbands, cfg.levels, shape) for subbands in lane_subbands]
    raw = np.zeros((cfg.height, cfg.width, LANE_COUNT), dtype=np.int64)
    if cfg.gray:
        raw[:, :, 0] = level_unshift(lanes[0], params.pix_w, cfg.signed)
        return raw
    if cfg.rct:
        lanes = list(rct_inverse(*lanes))
    for lane in range(LANE_COUNT):
        raw[:, :, lane] = level_unshift(lanes[lane], params.pix_w, cfg.signed)
    return raw


# ---------------------------------------------------------------------------
# Port encodings
# ---------------------------------------------------------------------------


def to_twos(value, bits):
    """Signed integer to its bits-wide two's-complement code."""
    if not -(1 << (bits - 1)) <= value < (1 << (bits - 1)):
        raise ValueError(f"{value} does not fit {bits} bits signed")
    return value & ((1 << bits) - 1)


def from_twos(code, bits):
    """bits-wide two's-complement code to a signed integer."""
    code &= (1 << bits) - 1
    return code - (1 << bits) if code >> (bits - 1) else code


def pack_pixel(codes, pix_w):
    """Three raw lane codes to the pix_data word (lane i at [i*PIX_W +: PIX_W])."""
    word = 0
    for lane, code in enumerate(codes):
        code = int(code)
        if not 0 <= code < (1 << pix_w):
            raise ValueError(f"raw code {code} does not fit {pix_w} bits")
        word |= code << (lane * pix_w)
    return word


def unpack_coef_data(word, coef_w):
    """The coef_data word to three signed lane values (lane i at [i*COEF_W +: COEF_W])."""
    return tuple(from_twos(int(word) >> (lane * coef_w), coef_w) for lane in range(LANE_COUNT))
