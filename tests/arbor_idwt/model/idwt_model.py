"""Bit-exact NumPy model of arbor_idwt, the inverse 5/3 block for decode.

Written from the block's specification alone (sections Parameters, Beat
format, Load pipeline, Tile memory, Inverse transform, Widths and
saturation, Output path, Errors), and, for the stimulus it builds from
pixels, from arbor-dwt's (sections Lifting and Emission order). All
arithmetic is int64; every floor is a >> of a two's-complement value.

The model has four layers, each usable alone:

* widths and encodings: IdwtParams (every derived width of the parameter
  table), sat(), the tile-memory address of a tagged beat (bank, word);
* the transform: inverse_lifting_1d() (one line, with the saturation rule
  and the results that saturated), inverse_2d() on the in-place tile memory
  image (per level the row pass, then the column pass: JPEG 2000 Part 1,
  annex F, 2D_SR), output_stage() (inverse RCT / bypass / GRAY, clamp,
  inverse level shift, CLIP); forward_2d(), the forward arbor-dwt runs
  (per level the column pass, then the row pass: 2D_SD), for stimulus;
* the load: check_beat() (the first failing check of one beat in priority
  order), load_tile() (one tile's beats in any order: writes, verdict);
* the streams: decode_stream() / decode_tile() give the expected pixel
  stream with pix_last and abort markers and the sticky bits of each tile;
  beat orders (arbor-dwt's emission order, resolution, random permutation
  at a seed) and beat builders from pixels (through forward_2d) or from
  arrays.

Types shared with arbor-dwt (the beat format and the register set are
arbor-dwt's) are re-exported: Beat, TileConfig, abort_marker and the band
and lane-mask codes. From arbor-dwt's model this model takes only those,
the validation rules (the same unit), and the level shift and forward RCT
of its input stage; the transform and the beat order are written here, so
that they follow the specifications whatever state that model is in.
"""

from collections import namedtuple
from dataclasses import dataclass, field

import numpy as np

from arbor_dwt.model import dwt_model
from arbor_dwt.model.dwt_model import (  # noqa: F401  (re-exported)
    BAND_HH,
    BAND_HL,
    BAND_LH,
    BAND_LL,
    BAND_NAMES,
    LANES_ALL,
    LANES_GRAY,
    LANES_NONE,
    Beat,
    TileConfig,
    abort_marker,
    clog2,
    from_twos,
    is_power_of_two,
    pack_pixel,
    to_twos,
)

LANE_COUNT = 3
BANK_COUNT = 2

# Horizontal and vertical high-pass flags (h, v) of each band code.
BAND_FLAGS = {BAND_LL: (0, 0), BAND_HL: (1, 0), BAND_LH: (0, 1), BAND_HH: (1, 1)}

# STICKY bits (specification, register map).
STICKY_TILE_DONE = 0
STICKY_ABORT_DONE = 1
STICKY_CFG_ERR = 2
STICKY_START_ERR = 3
STICKY_DUP_ERR = 4
STICKY_TAG_ERR = 5
STICKY_LANE_ERR = 6
STICKY_SHORT_ERR = 7
STICKY_LONG_ERR = 8
STICKY_MARK_ERR = 9
STICKY_CLIP = 10
STICKY_W = 11

# Beat error causes in the load's priority order, with their STICKY bit.
CAUSE_MARK = "MARK_ERR"
CAUSE_TAG = "TAG_ERR"
CAUSE_LANE = "LANE_ERR"
CAUSE_DUP = "DUP_ERR"
CAUSE_SHORT = "SHORT_ERR"
CAUSE_LONG = "LONG_ERR"
CAUSES = (CAUSE_MARK, CAUSE_TAG, CAUSE_LANE, CAUSE_DUP, CAUSE_SHORT, CAUSE_LONG)
CAUSE_STICKY = {
    CAUSE_MARK: STICKY_MARK_ERR,
    CAUSE_TAG: STICKY_TAG_ERR,
    CAUSE_LANE: STICKY_LANE_ERR,
    CAUSE_DUP: STICKY_DUP_ERR,
    CAUSE_SHORT: STICKY_SHORT_ERR,
    CAUSE_LONG: STICKY_LONG_ERR,
}

# Constants of the specification's pipeline (section Load pipeline, Lifting
# engine, Output path, Credits).
LOAD_LAT = 5
DUP_FWD = 3
LIFT_LAT = 4
LIFT_TAIL_LAT = 6
LIFT_TAIL_GAP = 2
LIFT_CONTEXTS = 2
OUT_LAT = 4
OUT_FIFO_DEPTH = 32

ORDER_EMISSION = "emission"
ORDER_RESOLUTION = "resolution"
ORDER_RANDOM = "random"
ORDERS = (ORDER_EMISSION, ORDER_RESOLUTION, ORDER_RANDOM)
# Seed of the random beat permutation unless a test names its own.
ORDER_SEED = 0x1D0_5EED


def parity(value):
    """XOR of the bits of a non-negative integer."""
    return bin(int(value)).count("1") & 1


# ---------------------------------------------------------------------------
# Parameters and derived widths
# ---------------------------------------------------------------------------


@dataclass(frozen=True)
class IdwtParams(dwt_model.Params):
    """Design parameters PIX_W, MAX_TILE, LEVELS_MAX and every width the
    specification's parameter table derives from them.

    The parameter ranges and COEF_BOUND / COEF_W are arbor-dwt's by
    definition (the same formula from the same parameters, so the two
    coefficient ports match): they are inherited from arbor-dwt's Params,
    and the model's self-checks compare them with this block's table.
    arbor-dwt's own tile-memory widths (in_w, word_w, mem_addr_w,
    mem_depth) do not describe this block; bank_addr_w and bank_depth do."""

    @property
    def coef_bus_w(self):
        return LANE_COUNT * self.coef_w

    @property
    def pix_bus_w(self):
        return LANE_COUNT * self.pix_w

    @property
    def rct_w(self):
        return self.coef_w + 2

    @property
    def log2w_w(self):
        return clog2(self.log2_tile + 1)

    @property
    def row_w(self):
        return self.log2_tile

    @property
    def col_w(self):
        return self.log2_tile

    @property
    def bank_addr_w(self):
        return self.row_w + self.col_w - 1

    @property
    def bank_depth(self):
        return self.max_tile * self.max_tile // 2

    @property
    def rf_addr_w(self):
        return self.row_w

    @property
    def rf_data_w(self):
        return self.max_tile

    @property
    def beat_cnt_w(self):
        return 2 * self.log2_tile + 1

    @property
    def coef_min(self):
        return -(1 << (self.coef_w - 1))

    @property
    def coef_max(self):
        return (1 << (self.coef_w - 1)) - 1

    @property
    def pix_min(self):
        return -(1 << (self.pix_w - 1))

    @property
    def pix_max(self):
        return (1 << (self.pix_w - 1)) - 1

    def dwt_params(self):
        """arbor-dwt's Params of the same build (its coefficient port is this input)."""
        return dwt_model.Params(self.pix_w, self.max_tile, self.levels_max)


# The validation rules are arbor-dwt's, checked by the same unit: the
# model's is_legal and legal_configs are arbor-dwt's functions.
is_legal = dwt_model.is_legal
legal_configs = dwt_model.legal_configs


def lane_mask(cfg):
    """The lane mask every beat of the mode must carry: 3'b001 in GRAY, else 3'b111."""
    return LANES_GRAY if cfg.gray else LANES_ALL


def sat(values, coef_w):
    """Saturate to [-2^(COEF_W-1), 2^(COEF_W-1) - 1] (arrays or integers)."""
    low, high = -(1 << (coef_w - 1)), (1 << (coef_w - 1)) - 1
    if isinstance(values, (int, np.integer)):
        return int(min(max(int(values), low), high))
    return np.clip(np.asarray(values, dtype=np.int64), low, high)


# ---------------------------------------------------------------------------
# Tile-memory layout
# ---------------------------------------------------------------------------


def physical_position(level, band, row, col):
    """(r, c) of subband position (row n, col m) of (level k, band):
    r = (2n + v) << (k-1), c = (2m + h) << (k-1)."""
    horizontal, vertical = BAND_FLAGS[band]
    return (2 * row + vertical) << (level - 1), (2 * col + horizontal) << (level - 1)


def bank_of_column(column):
    """par(c): the bank of a physical column."""
    return parity(column)


def word_address(r, c, params):
    """addr(r, c) = r * (MAX_TILE / 2) + (c >> 1)."""
    return r * (params.max_tile // 2) + (c >> 1)


def beat_address(level, band, row, col, params):
    """(bank, word) of a tagged position: par(c) and addr(r, c)."""
    r, c = physical_position(level, band, row, col)
    return bank_of_column(c), word_address(r, c, params)


def column_of(bank, word, params):
    """Physical column c back from (bank, word): c >> 1 is the word's low part,
    the low bit of c is the one that makes par(c) equal the bank."""
    half = word % (params.max_tile // 2)
    for low_bit in (0, 1):
        column = (half << 1) | low_bit
        if bank_of_column(column) == bank:
            return column
    raise AssertionError("unreachable")


def position_of(bank, word, params):
    """(r, c) back from (bank, word): the inverse of the address map."""
    return word // (params.max_tile // 2), column_of(bank, word, params)


def pass_pair_addresses(level, r, pair, params):
    """The two words of level-array pair `pair` (columns 2j, 2j+1) at physical
    row r in the passes of `level`: {bank: (column, word)}. The even column
    ce = j << k is in bank par(j), the odd column co = ce | 1 << (k-1) in the
    other bank."""
    even = pair << level
    odd = even | (1 << (level - 1))
    return {
        parity(pair): (even, word_address(r, even, params)),
        1 - parity(pair): (odd, word_address(r, odd, params)),
    }


def subband_shape(cfg, level):
    """(rows, columns) of every subband of a level: (H >> k, W >> k)."""
    return cfg.height >> level, cfg.width >> level


def tile_positions(cfg):
    """Every (level, band, row, col) of a tile (W x H of them), resolution order."""
    return resolution_order(cfg)


# ---------------------------------------------------------------------------
# Inverse lifting
# ---------------------------------------------------------------------------


def inverse_lifting_1d(lines, coef_w=None, axis=-1):
    """Inverse reversible 5/3 of interleaved lines along `axis`.

    Input y: y[2n] = L[n], y[2n+1] = H[n], even length N >= 4 (any shape;
    the lines run along axis). Returns (x, saturated): x the rebuilt lines,
    saturated a bool array of the same shape, True where that result was
    clamped by sat (always False with coef_w None, the exact transform).

        x[2n]   = sat(L[n] - ((H[n-1] + H[n] + 2) >> 2))     H[-1] = H[0]
        x[2n+1] = sat(H[n] + ((x[2n] + x[2n+2]) >> 1))       x[N] = x[N-2]
    """
    y = np.moveaxis(np.asarray(lines, dtype=np.int64), axis, -1)
    length = y.shape[-1]
    if length < 4 or length % 2:
        raise ValueError(f"line length {length}: the engine takes even lengths of at least 4")
    low = y[..., 0::2]
    high = y[..., 1::2]
    if coef_w is not None:
        bound = 1 << (coef_w - 1)
        if np.any(y < -bound) or np.any(y >= bound):
            raise ValueError(f"an input does not fit {coef_w} bits")
    high_prev = np.concatenate([high[..., :1], high[..., :-1]], axis=-1)
    even_wide = low - ((high_prev + high + 2) >> 2)
    even = even_wide if coef_w is None else sat(even_wide, coef_w)
    even_next = np.concatenate([even[..., 1:], even[..., -1:]], axis=-1)
    odd_wide = high + ((even + even_next) >> 1)
    odd = odd_wide if coef_w is None else sat(odd_wide, coef_w)
    out = np.empty_like(y)
    out[..., 0::2] = even
    out[..., 1::2] = odd
    saturated = np.zeros(y.shape, dtype=bool)
    saturated[..., 0::2] = even != even_wide
    saturated[..., 1::2] = odd != odd_wide
    return np.moveaxis(out, -1, axis), np.moveaxis(saturated, -1, axis)


def engine_pairs(line, coef_w):
    """What the engine returns for one line: [(x[2q], x[2q+1], saturated)] for
    q = 0 .. N/2 - 1, saturated a pair of bools (even, odd result)."""
    values, saturated = inverse_lifting_1d(line, coef_w)
    return [
        (int(values[2 * q]), int(values[2 * q + 1]), (bool(saturated[2 * q]), bool(saturated[2 * q + 1])))
        for q in range(len(values) // 2)
    ]


def engine_result_sample(index, length):
    """Index of the sample whose arrival computes result x[index] in the engine:
    x[2n] at y[2n+1] (step 1), x[2n-1] at y[2n+1] (step 2, n >= 1), and the
    last result x[N-1] at the last sample y[N-1] (the tail)."""
    if index % 2 == 0:
        return index + 1
    if index == length - 1:
        return length - 1
    return index + 2


def engine_triggers(length):
    """Sample index -> pair index returned LIFT_LAT after it: y[2n+1] (n >= 1)
    returns pair n-1. The tail pair N/2 - 1 follows the last sample by
    LIFT_TAIL_LAT."""
    return {2 * n + 1: n - 1 for n in range(1, length // 2)}


def inverse_2d(tile, levels, coef_w=None):
    """Inverse 2-D 5/3 of one component in place, levels L down to 1.

    tile: the H x W physical tile-memory image (Mallat in-place order: the
    level-k array is every 2^(k-1)-th row and column). Each level runs its
    row pass (every row of the level-k array is a line: an even row holds
    LL, HL interleaved, an odd row LH, HH) and then its column pass (every
    column is a line): ROW(L), COL(L), .., ROW(1), COL(1), the 2D_SR
    procedure of JPEG 2000 Part 1, annex F (HOR_SR, then VER_SR). Returns
    (samples, saturated_count)."""
    current = np.array(tile, dtype=np.int64)
    saturated_count = 0
    for level in range(levels, 0, -1):
        step = 1 << (level - 1)
        array = current[::step, ::step]
        array, saturated = inverse_lifting_1d(array, coef_w, axis=1)
        saturated_count += int(saturated.sum())
        array, saturated = inverse_lifting_1d(array, coef_w, axis=0)
        saturated_count += int(saturated.sum())
        current[::step, ::step] = array
    return current, saturated_count


def forward_lifting_1d(lines, axis=-1):
    """Forward reversible 5/3 of lines along `axis` (arbor-dwt's specification,
    section Lifting), interleaved: y[2n] = L[n], y[2n+1] = H[n].

        H[n] = x[2n+1] - ((x[2n] + x[2n+2]) >> 1)       x[N] = x[N-2]
        L[n] = x[2n]   + ((H[n-1] + H[n] + 2) >> 2)     H[-1] = H[0]
    """
    x = np.moveaxis(np.asarray(lines, dtype=np.int64), axis, -1)
    length = x.shape[-1]
    if length < 4 or length % 2:
        raise ValueError(f"line length {length}: the forward lifting takes even lengths of at least 4")
    even = x[..., 0::2]
    odd = x[..., 1::2]
    even_next = np.concatenate([even[..., 1:], even[..., -1:]], axis=-1)
    high = odd - ((even + even_next) >> 1)
    high_prev = np.concatenate([high[..., :1], high[..., :-1]], axis=-1)
    low = even + ((high_prev + high + 2) >> 2)
    out = np.empty_like(x)
    out[..., 0::2] = low
    out[..., 1::2] = high
    return np.moveaxis(out, -1, axis)


def forward_2d(samples, levels):
    """arbor-dwt's forward 2-D 5/3 of one component, in place, levels 1 to L.

    Each level runs its column pass (every column of the level-k array is a
    line: L to row 2n, H to row 2n+1) and then its row pass (even rows give
    LL, HL; odd rows LH, HH), the 2D_SD procedure of JPEG 2000 Part 1,
    annex F (VER_SD, then HOR_SD); level k+1 works on the LL of level k.
    Returns the H x W in-place image this block's tile memory holds."""
    current = np.array(samples, dtype=np.int64)
    if current.ndim != 2:
        raise ValueError("the 2-D transform takes a 2-D array")
    height, width = current.shape
    if levels < 1 or height % (1 << levels) or width % (1 << levels):
        raise ValueError(f"a {width} x {height} array cannot take {levels} levels")
    for level in range(1, levels + 1):
        step = 1 << (level - 1)
        array = forward_lifting_1d(current[::step, ::step], axis=0)
        current[::step, ::step] = forward_lifting_1d(array, axis=1)
    return current


def subbands_to_tile(subbands, cfg):
    """Place {(level, band): array} (arbor-dwt's dwt53_forward_2d layout) in
    the H x W in-place physical image."""
    tile = np.zeros((cfg.height, cfg.width), dtype=np.int64)
    for (level, band), array in subbands.items():
        horizontal, vertical = BAND_FLAGS[band]
        step = 1 << (level - 1)
        tile[vertical * step :: 2 * step, horizontal * step :: 2 * step] = array
    return tile


def tile_to_subbands(tile, cfg):
    """The inverse of subbands_to_tile: {(level, band): array}."""
    tile = np.asarray(tile, dtype=np.int64)
    subbands = {}
    for level in range(1, cfg.levels + 1):
        step = 1 << (level - 1)
        bands = (BAND_HL, BAND_LH, BAND_HH) + ((BAND_LL,) if level == cfg.levels else ())
        for band in bands:
            horizontal, vertical = BAND_FLAGS[band]
            subbands[(level, band)] = tile[vertical * step :: 2 * step, horizontal * step :: 2 * step].copy()
    return subbands


# ---------------------------------------------------------------------------
# Output path
# ---------------------------------------------------------------------------


def inverse_rct(y, cb, cr):
    """Inverse RCT of JPEG 2000 Part 1, annex G: G = Y - ((Cb + Cr) >> 2),
    R = Cr + G, B = Cb + G. Returns (R, G, B)."""
    y = np.asarray(y, dtype=np.int64)
    cb = np.asarray(cb, dtype=np.int64)
    cr = np.asarray(cr, dtype=np.int64)
    green = y - ((cb + cr) >> 2)
    return cr + green, green, cb + green


def output_stage(lanes, cfg, params):
    """Engine samples of the three lanes (equal-shape arrays) to raw pixel codes.

    RCT: inverse RCT; bypass: lanes 0, 1, 2 as R, G, B; GRAY: lane 0, and
    lanes 1, 2 of pix_data zero. Each used lane is clamped to the signed
    PIX_W range; SIGNED = 0 adds 2^(PIX_W-1) (inverts the MSB), SIGNED = 1
    keeps the two's-complement code. Returns (codes, clamped): codes of shape
    lanes[0].shape + (3,), clamped a bool array of the same shape (never set
    for GRAY's lanes 1 and 2)."""
    lanes = [np.asarray(lane, dtype=np.int64) for lane in lanes]
    if cfg.gray:
        rgb = [lanes[0]]
    elif cfg.rct:
        rgb = list(inverse_rct(lanes[0], lanes[1], lanes[2]))
    else:
        rgb = lanes
    half = 1 << (params.pix_w - 1)
    mask = (1 << params.pix_w) - 1
    codes = np.zeros(lanes[0].shape + (LANE_COUNT,), dtype=np.int64)
    clamped = np.zeros(lanes[0].shape + (LANE_COUNT,), dtype=bool)
    for index, values in enumerate(rgb):
        limited = np.clip(values, -half, half - 1)
        clamped[..., index] = limited != values
        codes[..., index] = limited + half if not cfg.signed else limited & mask
    return codes, clamped


def output_pair(even_lanes, odd_lanes, cfg, params):
    """The output unit on one engine pair: two pixels (even first) as
    ((codes0, codes1), clamped) with codes tuples of three raw lane codes and
    clamped True when any used lane of either pixel was clamped."""
    lanes = [np.array([even_lanes[lane], odd_lanes[lane]], dtype=np.int64) for lane in range(LANE_COUNT)]
    codes, clamped = output_stage(lanes, cfg, params)
    pixels = tuple(tuple(int(value) for value in codes[index]) for index in range(2))
    return pixels, bool(clamped.any())


Pixel = namedtuple("Pixel", "data last abort")
"""One pixel-port transfer: data a tuple of three raw lane codes (R, G, B),
last and abort 0 or 1. A marker is Pixel((0, 0, 0), 1, 1)."""

PIXEL_MARKER = Pixel((0, 0, 0), 1, 1)


def pixel_word(pixel, pix_w):
    """pix_data of a Pixel: lane i at [i*PIX_W +: PIX_W]."""
    return pack_pixel(pixel.data, pix_w)


def raster_stream(codes):
    """Pixels of an (H, W, 3) code array in raster order, pix_last on (H-1, W-1)."""
    height, width, _ = codes.shape
    stream = []
    for row in range(height):
        for col in range(width):
            last = 1 if (row == height - 1 and col == width - 1) else 0
            stream.append(Pixel(tuple(int(value) for value in codes[row, col]), last, 0))
    return stream


# ---------------------------------------------------------------------------
# Load: beat checks, writes, verdict
# ---------------------------------------------------------------------------


def tag_ok(beat, cfg):
    """The TAG check: 1 <= k <= L, LL only at k = L, n < H >> k, m < W >> k."""
    level = beat.level
    if level < 1 or level > cfg.levels:
        return False
    if beat.band == BAND_LL and level != cfg.levels:
        return False
    if beat.band not in BAND_FLAGS:
        return False
    rows, cols = subband_shape(cfg, level)
    return 0 <= beat.row < rows and 0 <= beat.col < cols


def check_beat(beat, number, cfg, written):
    """The first failing check of one beat of a tile, in priority order, or None.

    number: the beat's 1-based number b in its tile; written: the set of
    physical (r, c) the tile's good beats have written so far."""
    if beat.abort:
        return CAUSE_MARK
    if not tag_ok(beat, cfg):
        return CAUSE_TAG
    if beat.lanes != lane_mask(cfg):
        return CAUSE_LANE
    if physical_position(beat.level, beat.band, beat.row, beat.col) in written:
        return CAUSE_DUP
    total = cfg.width * cfg.height
    if beat.last and number < total:
        return CAUSE_SHORT
    if not beat.last and number == total:
        return CAUSE_LONG
    return None


def is_end_beat(beat):
    """The tile's end: a beat with coef_last or coef_abort."""
    return bool(beat.last or beat.abort)


BeatWrite = namedtuple("BeatWrite", "index bank word r c data")
"""One good beat's tile-memory write: beat index in the tile, bank par(c),
word addr(r, c), physical (r, c) and the three lanes written (lanes 1, 2
zero in GRAY)."""


@dataclass
class LoadResult:
    """The load's handling of one tile's beats (no timing).

    beats: the beats taken for the tile, through its end beat (all of the
    given beats when no end came). writes: one BeatWrite per good beat before
    the first error, in beat order. cause / error_index: the first error and
    its beat index, or None. ended: an end beat was taken. done: every
    position written, the last beat good with coef_last."""

    beats: list
    writes: list
    cause: object = None
    error_index: object = None
    ended: bool = False

    @property
    def done(self):
        return self.ended and self.cause is None


def load_tile(beats, cfg, params):
    """Take one tile from the front of `beats` (any order of positions).

    Returns (LoadResult, rest): rest are the beats after the tile's end
    (they start the next tile). The load checks each beat until the first
    error, then drops every beat without a check through the next end beat
    (the failing beat itself when it is one)."""
    if not is_legal(cfg, params):
        raise ValueError(f"the load runs only on a legal active set, not {cfg}")
    beats = list(beats)
    written = set()
    writes = []
    cause = None
    error_index = None
    for index, beat in enumerate(beats):
        if cause is None:
            verdict = check_beat(beat, index + 1, cfg, written)
            if verdict is None:
                r, c = physical_position(beat.level, beat.band, beat.row, beat.col)
                written.add((r, c))
                data = tuple(0 if (cfg.gray and lane > 0) else int(beat.data[lane]) for lane in range(LANE_COUNT))
                for value in data:
                    if not params.coef_min <= value <= params.coef_max:
                        raise ValueError(f"coefficient {value} does not fit COEF_W = {params.coef_w}")
                writes.append(BeatWrite(index, bank_of_column(c), word_address(r, c, params), r, c, data))
            else:
                cause = verdict
                error_index = index
        if is_end_beat(beat):
            return LoadResult(beats[: index + 1], writes, cause, error_index, True), beats[index + 1 :]
    return LoadResult(beats, writes, cause, error_index, False), []


def tile_memory(writes, cfg):
    """Per-lane H x W physical images from a tile's writes (lanes list of arrays).
    Positions never written are zero (a complete tile writes them all)."""
    lanes = [np.zeros((cfg.height, cfg.width), dtype=np.int64) for _ in range(LANE_COUNT)]
    for write in writes:
        for lane in range(LANE_COUNT):
            lanes[lane][write.r, write.c] = write.data[lane]
    return lanes


def bank_images(writes, params):
    """{(lane, bank): {word: value}} of a tile's writes, the six banks' view."""
    banks = {(lane, bank): {} for lane in range(LANE_COUNT) for bank in range(BANK_COUNT)}
    for write in writes:
        for lane in range(LANE_COUNT):
            banks[(lane, write.bank)][write.word] = write.data[lane]
    return banks


# ---------------------------------------------------------------------------
# Tiles and streams
# ---------------------------------------------------------------------------


@dataclass
class TileOutcome:
    """One tile as the block handles it.

    status: "done" (pixels out, pix_last on the final one), "discarded" (a
    beat error: no pixel, one marker), "aborted" (ABORT during LOAD: no
    pixel, one marker) or "open" (the stream ended before the tile's end
    beat: nothing out yet). stream: the expected pixel-port
    transfers of this tile (a discarded tile: the marker only). sticky: the
    STICKY bits the tile sets (TILE_DONE and CLIP, or its cause and
    ABORT_DONE). codes: (H, W, 3) raw output codes of a done tile.
    lanes: the three lanes after the inverse transform (before the output
    stage). clamped: output samples clamped; saturated: lifting results
    saturated."""

    cfg: TileConfig
    load: LoadResult
    status: str
    stream: list = field(default_factory=list)
    sticky: int = 0
    codes: object = None
    lanes: object = None
    clamped: int = 0
    saturated: int = 0

    @property
    def cause(self):
        return self.load.cause

    @property
    def clip(self):
        return bool((self.sticky >> STICKY_CLIP) & 1)


def decode_tile(beats, cfg, params):
    """The first tile of `beats` under the active set cfg: (TileOutcome, rest)."""
    load, rest = load_tile(beats, cfg, params)
    if not load.ended:
        return TileOutcome(cfg, load, "open"), rest
    if load.cause is not None:
        sticky = (1 << CAUSE_STICKY[load.cause]) | (1 << STICKY_ABORT_DONE)
        return TileOutcome(cfg, load, "discarded", [PIXEL_MARKER], sticky), rest
    memory = tile_memory(load.writes, cfg)
    lanes = []
    saturated = 0
    for lane in range(LANE_COUNT):
        samples, count = inverse_2d(memory[lane], cfg.levels, params.coef_w)
        lanes.append(samples)
        saturated += count
    codes, clamped = output_stage(lanes, cfg, params)
    clamped_count = int(clamped.sum())
    sticky = 1 << STICKY_TILE_DONE
    if saturated or clamped_count:
        sticky |= 1 << STICKY_CLIP
    outcome = TileOutcome(cfg, load, "done", raster_stream(codes), sticky, codes, lanes, clamped_count, saturated)
    return outcome, rest


def aborted_in_load(beats, cfg, params):
    """The first tile of `beats` dropped by an ABORT command during LOAD (after
    its first beat was accepted, before its verdict): (TileOutcome, rest).
    Status "aborted": no pixel, one marker, ABORT_DONE only (no cause bit);
    the load drops the tile's beats through its end."""
    load, rest = load_tile(beats, cfg, params)
    outcome = TileOutcome(cfg, load, "aborted", [PIXEL_MARKER], 1 << STICKY_ABORT_DONE)
    return outcome, rest


def decode_stream(beats, cfgs, params, aborted=()):
    """Every tile of a beat stream: (outcomes, pixels).

    cfgs: the active set of each tile in load order (a list, one per tile;
    a single TileConfig applies to every tile). The stream is cut into tiles
    at end beats; each tile is decoded with its set. aborted: indices of the
    tiles an ABORT command drops during LOAD (see aborted_in_load; an ABORT
    in the passes depends on its cycle, see aborted_stream_ok). pixels is the
    whole expected pixel-port stream, tile after tile (markers included); an
    "open" last tile contributes nothing."""
    beats = list(beats)
    outcomes = []
    pixels = []
    while beats:
        if isinstance(cfgs, TileConfig):
            cfg = cfgs
        else:
            if len(outcomes) >= len(cfgs):
                raise ValueError("more tiles in the stream than configurations")
            cfg = cfgs[len(outcomes)]
        if len(outcomes) in aborted:
            outcome, beats = aborted_in_load(beats, cfg, params)
        else:
            outcome, beats = decode_tile(beats, cfg, params)
        outcomes.append(outcome)
        pixels.extend(outcome.stream)
    return outcomes, pixels


def sticky_of(outcomes):
    """OR of the sticky bits a list of tile outcomes sets."""
    bits = 0
    for outcome in outcomes:
        bits |= outcome.sticky
    return bits


def aborted_stream_ok(observed, full_stream):
    """True when `observed` is what one aborted tile may send (section Errors):
    a prefix of whole pairs of its raster stream without pix_last and then one
    marker, or (an ABORT after the last flush token of COL(1) is issued, before
    the final token is handed over) the whole stream with pix_last and then
    one marker. full_stream: the tile's stream had it completed (the marker
    only, for a tile aborted before ROW(1) or in its first two rows, is the
    empty prefix). aborted_prefix_range() bounds the prefix by phase."""
    observed = list(observed)
    if not observed or observed[-1] != PIXEL_MARKER:
        return False
    body = observed[:-1]
    if len(body) == len(full_stream):
        return body == list(full_stream)
    if len(body) % 2 or len(body) > len(full_stream):
        return False
    expected = [Pixel(pixel.data, 0, 0) for pixel in full_stream[: len(body)]]
    return body == expected


# STATUS.PHASE codes of the passes (specification, register map).
PHASE_ROW = 4
PHASE_COL = 5
PHASE_DRAIN = 6


def aborted_prefix_range(cfg, phase, level):
    """(fewest, most) pixels an aborted tile sends before its marker when the
    ABORT pulses in pass phase (ROW, COL or DRAIN) of `level`; the pass
    order is ROW(L), COL(L), .., ROW(2), COL(2), ROW(1), COL(1), DRAIN.

    From sections Errors ("What the pixel stream shows"), Credits and Level
    1: every pixel of a read or flush token issued before the ABORT leaves,
    nothing after. Before ROW(1) no read creates a pixel: the marker alone.
    In ROW(1) the reads of rows 0 and 1 create none and the read of row
    i >= 2 creates pixels of output row i - 2, so at most (H - 2) W pixels
    (none in the first two rows). COL(1) comes after every ROW(1) read and
    its W tokens create rows H - 2 and H - 1: from (H - 2) W up to the whole
    tile (an ABORT on the cycle of the last token). DRAIN after COL(1)
    (level 1; no DRAIN follows ROW(1)) finds every token issued: the whole
    tile, pix_last included, then the marker, if the ABORT comes before the
    final token is handed over."""
    width, height = cfg.width, cfg.height
    if phase not in (PHASE_ROW, PHASE_COL, PHASE_DRAIN) or not 1 <= level <= cfg.levels:
        raise ValueError(f"phase {phase} level {level} is not a pass of a {cfg.levels}-level tile")
    if level >= 2:
        return 0, 0
    if phase == PHASE_ROW:
        return 0, (height - 2) * width
    if phase == PHASE_COL:
        return (height - 2) * width, height * width
    return height * width, height * width


# ---------------------------------------------------------------------------
# Beat orders and beat builders
# ---------------------------------------------------------------------------


def emission_order(cfg):
    """arbor-dwt's emission order (its specification, section Emission
    order): level 1 first; inside level k, the rows i of the level array in
    order, and in row i the subband columns n in order, with m = i >> 1:
    an even row gives [LL(m, n) at k = L], HL(m, n); an odd row LH(m, n),
    HH(m, n). A list of (level, band, row, col)."""
    order = []
    for level in range(1, cfg.levels + 1):
        level_width = cfg.width >> (level - 1)
        level_height = cfg.height >> (level - 1)
        for level_row in range(level_height):
            row = level_row >> 1
            for col in range(level_width // 2):
                if level_row % 2 == 0:
                    if level == cfg.levels:
                        order.append((level, BAND_LL, row, col))
                    order.append((level, BAND_HL, row, col))
                else:
                    order.append((level, BAND_LH, row, col))
                    order.append((level, BAND_HH, row, col))
    return order


def resolution_order(cfg):
    """LL of level L, then HL, LH, HH of level L, down to level 1, raster in
    each subband: a list of (level, band, row, col)."""
    order = []
    for level in range(cfg.levels, 0, -1):
        bands = ((BAND_LL,) if level == cfg.levels else ()) + (BAND_HL, BAND_LH, BAND_HH)
        rows, cols = subband_shape(cfg, level)
        for band in bands:
            order.extend((level, band, row, col) for row in range(rows) for col in range(cols))
    return order


def random_order(cfg, seed=ORDER_SEED):
    """A random permutation of the tile's positions, numpy default_rng(seed)."""
    base = resolution_order(cfg)
    permutation = np.random.default_rng(seed).permutation(len(base))
    return [base[index] for index in permutation]


def beat_order(cfg, order, seed=ORDER_SEED):
    """Positions in one of ORDERS ("emission", "resolution", "random" at seed)."""
    if order == ORDER_EMISSION:
        return emission_order(cfg)
    if order == ORDER_RESOLUTION:
        return resolution_order(cfg)
    if order == ORDER_RANDOM:
        return random_order(cfg, seed)
    raise ValueError(f"unknown beat order {order!r}")


def beats_from_tiles(lanes, cfg, order=ORDER_EMISSION, seed=ORDER_SEED):
    """Beats of a tile from three H x W in-place coefficient images (one per
    lane; in GRAY only lane 0 is sent, lanes 1 and 2 carry zeros), in the
    given order, coef_last on the final beat."""
    mask = lane_mask(cfg)
    positions = beat_order(cfg, order, seed)
    beats = []
    for index, (level, band, row, col) in enumerate(positions):
        r, c = physical_position(level, band, row, col)
        data = tuple(int(lanes[lane][r, c]) if (mask >> lane) & 1 else 0 for lane in range(LANE_COUNT))
        last = 1 if index == len(positions) - 1 else 0
        beats.append(Beat(data, mask, level, band, row, col, last, 0))
    return beats


def forward_tiles(pixels, cfg, params):
    """arbor-dwt's transform of raw pixels: its input stage (level shift, RCT
    or bypass, GRAY), then forward_2d; three H x W in-place images (lanes 1
    and 2 zero in GRAY)."""
    lanes = []
    for index, lane in enumerate(dwt_model.components(pixels, cfg, params.dwt_params())):
        if cfg.gray and index > 0:
            lanes.append(np.zeros((cfg.height, cfg.width), dtype=np.int64))
        else:
            lanes.append(forward_2d(lane, cfg.levels))
    return lanes


def tile_beats(pixels, cfg, params, order=ORDER_EMISSION, seed=ORDER_SEED):
    """The beats arbor-dwt makes of raw pixels (forward_tiles), in one of
    ORDERS; in the emission order they are the beats arbor-dwt sends, in
    the other orders the same tags and data rearranged."""
    if not is_legal(cfg, params):
        raise ValueError(f"illegal set {cfg} at {params}")
    return beats_from_tiles(forward_tiles(pixels, cfg, params), cfg, order, seed)


def reorder_beats(beats, cfg, order, seed=ORDER_SEED):
    """A complete tile's beats rearranged into one of ORDERS, coef_last moved
    to the new final beat."""
    by_tag = {(beat.level, beat.band, beat.row, beat.col): beat for beat in beats}
    positions = beat_order(cfg, order, seed)
    if set(by_tag) != set(positions) or len(beats) != len(positions):
        raise ValueError("reorder_beats takes exactly one beat per position of the tile")
    result = []
    for index, key in enumerate(positions):
        last = 1 if index == len(positions) - 1 else 0
        result.append(by_tag[key]._replace(last=last))
    return result


def expected_pixels(pixels, cfg):
    """What a round trip must give back: the raw input codes, with lanes 1 and
    2 zero in GRAY."""
    codes = np.array(pixels, dtype=np.int64)
    if cfg.gray:
        codes[:, :, 1:] = 0
    return codes


def random_coefficient_tiles(cfg, params, seed, magnitude=None):
    """Three H x W images of uniform random coefficients in [-magnitude,
    magnitude] (default: the whole COEF_W range), for clamp and saturation
    cases. Lanes 1 and 2 are zero in GRAY."""
    rng = np.random.default_rng(seed)
    if magnitude is None:
        low, high = params.coef_min, params.coef_max
    else:
        low, high = max(-magnitude, params.coef_min), min(magnitude, params.coef_max)
    lanes = [rng.integers(low, high + 1, size=(cfg.height, cfg.width), dtype=np.int64) for _ in range(LANE_COUNT)]
    if cfg.gray:
        lanes[1][:] = 0
        lanes[2][:] = 0
    return lanes


def offset_ll(lanes, cfg, params, delta):
    """Copies of in-place images with `delta` added to every LL coefficient of
    level L (saturated to COEF_W): the inverse shifts every sample of the lane
    by delta (each 1-D inverse passes a constant low-pass offset through
    exactly), so a forward tile plus an offset needs clamping at the output."""
    step = 1 << cfg.levels
    result = []
    for lane in lanes:
        lane = np.array(lane, dtype=np.int64)
        lane[::step, ::step] = sat(lane[::step, ::step] + delta, params.coef_w)
        result.append(lane)
    return result


# ---------------------------------------------------------------------------
# Port encodings
# ---------------------------------------------------------------------------


def pack_coef_data(values, coef_w):
    """Three signed lane values to the coef_data word (lane i at [i*COEF_W +: COEF_W])."""
    word = 0
    for lane, value in enumerate(values):
        word |= to_twos(int(value), coef_w) << (lane * coef_w)
    return word


def unpack_lanes(word, width):
    """A bus of three width-bit two's-complement lanes to signed values."""
    return tuple(from_twos(int(word) >> (lane * width), width) for lane in range(LANE_COUNT))
