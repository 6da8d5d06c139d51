"""Bit-exact model of arbor_t1enc, the JPEG 2000 tier-1 block encoder.

Written from the block's specification and JPEG 2000 Part 1 (ISO/IEC
15444-1): annex D (coefficient bit modelling) and annex C (MQ coder). It
models the units' streams as the specification defines them: the
modeller's item stream, the MQ coder's output items, the output words and
the record, plus the load's format conversion and error rules and the
cycle model. Plain Python integers; NumPy only to take sample arrays.
"""

from collections import namedtuple
from dataclasses import dataclass

import numpy as np

MAG_W_DEFAULT = 17
MAG_W_MIN, MAG_W_MAX = 8, 18
QUEUE_DEPTH = 4
SIDE_MAX = 64
LEN_W = 20

ORIENT_LL, ORIENT_HL, ORIENT_LH, ORIENT_HH = 0, 1, 2, 3
ORIENT_NAMES = {ORIENT_LL: "LL", ORIENT_HL: "HL", ORIENT_LH: "LH", ORIENT_HH: "HH"}

# Code-block style: bit i of the COD marker's code-block style byte.
STYLE_BYPASS = 0x01
STYLE_RESET = 0x02
STYLE_TERMALL = 0x04
STYLE_VCAUSAL = 0x08
STYLE_PTERM = 0x10
STYLE_SEGMARK = 0x20
STYLE_BUILT = STYLE_BYPASS | STYLE_RESET | STYLE_TERMALL | STYLE_VCAUSAL | STYLE_SEGMARK
STYLE_NAMES = {
    STYLE_BYPASS: "BYPASS",
    STYLE_RESET: "RESET",
    STYLE_TERMALL: "TERMALL",
    STYLE_VCAUSAL: "VCAUSAL",
    STYLE_PTERM: "PTERM",
    STYLE_SEGMARK: "SEGMARK",
}

FMT_SIGN_MAG, FMT_TWOS = 0, 1

PASS_CUP, PASS_SPP, PASS_MRP = 0, 1, 2
PASS_NAMES = {PASS_CUP: "CUP", PASS_SPP: "SPP", PASS_MRP: "MRP"}

CAUSE_SHORT, CAUSE_LONG, CAUSE_RANGE = 0x1, 0x2, 0x4

REC_BLOCK, REC_MARKER = 1, 2

# Contexts: zero coding 0..8, sign 9..13, refinement 14..16, run length, uniform.
CX_RL = 17
CX_UNI = 18
NUM_CONTEXTS = 19

# Cycle model constants.
PASS_OVH = 8
MQ_TERM_CYC = 4
BLOCK_OVH = 16

# The first pass that BYPASS codes raw (SPP and MRP from here on).
BYPASS_FIRST_RAW = 10

# ---------------------------------------------------------------------------
# Annex C, table C.2: (Qe, NMPS, NLPS, SWITCH) by index.
# ---------------------------------------------------------------------------

QE_TABLE = (
    (0x5601, 1, 1, 1),
    (0x3401, 2, 6, 0),
    (0x1801, 3, 9, 0),
    (0x0AC1, 4, 12, 0),
    (0x0521, 5, 29, 0),
    (0x0221, 38, 33, 0),
    (0x5601, 7, 6, 1),
    (0x5401, 8, 14, 0),
    (0x4801, 9, 14, 0),
    (0x3801, 10, 14, 0),
    (0x3001, 11, 17, 0),
    (0x2401, 12, 18, 0),
    (0x1C01, 13, 20, 0),
    (0x1601, 29, 21, 0),
    (0x5601, 15, 14, 1),
    (0x5401, 16, 14, 0),
    (0x5101, 17, 15, 0),
    (0x4801, 18, 16, 0),
    (0x3801, 19, 17, 0),
    (0x3401, 20, 18, 0),
    (0x3001, 21, 19, 0),
    (0x2801, 22, 19, 0),
    (0x2401, 23, 20, 0),
    (0x2201, 24, 21, 0),
    (0x1C01, 25, 22, 0),
    (0x1801, 26, 23, 0),
    (0x1601, 27, 24, 0),
    (0x1401, 28, 25, 0),
    (0x1201, 29, 26, 0),
    (0x1101, 30, 27, 0),
    (0x0AC1, 31, 28, 0),
    (0x09C1, 32, 29, 0),
    (0x08A1, 33, 30, 0),
    (0x0521, 34, 31, 0),
    (0x0441, 35, 32, 0),
    (0x02A1, 36, 33, 0),
    (0x0221, 37, 34, 0),
    (0x0141, 38, 35, 0),
    (0x0111, 39, 36, 0),
    (0x0085, 40, 37, 0),
    (0x0049, 41, 38, 0),
    (0x0025, 42, 39, 0),
    (0x0015, 43, 40, 0),
    (0x0009, 44, 41, 0),
    (0x0005, 45, 42, 0),
    (0x0001, 45, 43, 0),
    (0x5601, 46, 46, 0),
)
QE = tuple(row[0] for row in QE_TABLE)
NMPS = tuple(row[1] for row in QE_TABLE)
NLPS = tuple(row[2] for row in QE_TABLE)
SWITCH = tuple(row[3] for row in QE_TABLE)


def initial_context_states():
    """Annex D, table D.7: (index list, MPS list) of the 19 contexts."""
    index = [0] * NUM_CONTEXTS
    index[0] = 4
    index[CX_RL] = 3
    index[CX_UNI] = 46
    return index, [0] * NUM_CONTEXTS


# ---------------------------------------------------------------------------
# Annex D context tables
# ---------------------------------------------------------------------------


def zc_context(orient, h, v, d):
    """Zero-coding context (table D.1) from the significant neighbour counts."""
    if orient == ORIENT_HH:
        hv = h + v
        if d >= 3:
            return 8
        if d == 2:
            return 7 if hv >= 1 else 6
        if d == 1:
            return 5 if hv >= 2 else (4 if hv == 1 else 3)
        return 2 if hv >= 2 else hv
    if orient == ORIENT_HL:
        h, v = v, h
    if h == 2:
        return 8
    if h == 1:
        if v >= 1:
            return 7
        return 6 if d >= 1 else 5
    if v == 2:
        return 4
    if v == 1:
        return 3
    return 2 if d >= 2 else d


# ZC_LUT[orient][h][v][d]
ZC_LUT = tuple(
    tuple(tuple(tuple(zc_context(o, h, v, d) for d in range(5)) for v in range(3)) for h in range(3))
    for o in range(4)
)

# Tables D.2 and D.3: (H, V) contributions -> (context, xorbit).
SC_TABLE = {
    (1, 1): (13, 0),
    (1, 0): (12, 0),
    (1, -1): (11, 0),
    (0, 1): (10, 0),
    (0, 0): (9, 0),
    (0, -1): (10, 1),
    (-1, 1): (11, 1),
    (-1, 0): (12, 1),
    (-1, -1): (13, 1),
}


def sc_context(hc, vc):
    """Sign context and xorbit from the clamped contributions H, V in -1..1."""
    return SC_TABLE[(hc, vc)]


def mr_context(refined, neighbours):
    """Refinement context (table D.4): refined before, or any significant neighbour."""
    if refined:
        return 16
    return 15 if neighbours else 14


def _clamp1(value):
    return 1 if value > 0 else (-1 if value < 0 else 0)


# ---------------------------------------------------------------------------
# Descriptors, samples and the load
# ---------------------------------------------------------------------------


@dataclass(frozen=True)
class Descriptor:
    """One DESC register write."""

    width: int
    height: int
    orient: int = ORIENT_LL
    style: int = 0
    fmt: int = FMT_SIGN_MAG

    def word(self):
        return (
            (self.width & 0x7F)
            | (self.height & 0x7F) << 8
            | (self.orient & 0x3) << 16
            | (self.style & 0x3F) << 18
            | (self.fmt & 0x1) << 24
        )

    @classmethod
    def from_word(cls, word):
        return cls(
            width=word & 0x7F,
            height=(word >> 8) & 0x7F,
            orient=(word >> 16) & 0x3,
            style=(word >> 18) & 0x3F,
            fmt=(word >> 24) & 0x1,
        )

    @property
    def samples(self):
        return self.width * self.height


DESC_RESERVED_MASK = 0xFFFFFFFF & ~(0x7F | 0x7F << 8 | 0x3 << 16 | 0x3F << 18 | 0x1 << 24)


def descriptor_error(word, pstrb=0xF):
    """None for a legal DESC write, else the reason it is rejected (DESC_ERR)."""
    if pstrb != 0xF:
        return "pstrb"
    if word & DESC_RESERVED_MASK:
        return "reserved"
    desc = Descriptor.from_word(word)
    if not 1 <= desc.width <= SIDE_MAX:
        return "width"
    if not 1 <= desc.height <= SIDE_MAX:
        return "height"
    if desc.style & STYLE_PTERM:
        return "pterm"
    return None


def param_word(mag_w=MAG_W_DEFAULT):
    """PARAM register: MAG_W, QUEUE_DEPTH, largest side, PASS_MAX."""
    return mag_w | QUEUE_DEPTH << 8 | SIDE_MAX << 16 | pass_max(mag_w) << 24


def pass_max(mag_w=MAG_W_DEFAULT):
    return 3 * mag_w - 2


def encode_sample(value, fmt=FMT_SIGN_MAG, mag_w=MAG_W_DEFAULT, negative_zero=False):
    """A signed sample value to its cb_data code (MAG_W + 1 bits)."""
    value = int(value)
    if fmt == FMT_TWOS:
        if not -(1 << mag_w) <= value < (1 << mag_w):
            raise ValueError(f"{value} does not fit {mag_w + 1} bits two's complement")
        return value & ((1 << (mag_w + 1)) - 1)
    if abs(value) >= 1 << mag_w:
        raise ValueError(f"|{value}| does not fit {mag_w} magnitude bits")
    sign = 1 if value < 0 or (value == 0 and negative_zero) else 0
    return sign << mag_w | abs(value)


def convert_sample(code, fmt=FMT_SIGN_MAG, mag_w=MAG_W_DEFAULT):
    """The load's format conversion: cb_data code to (sign, magnitude, range_error)."""
    code = int(code) & ((1 << (mag_w + 1)) - 1)
    if fmt == FMT_SIGN_MAG:
        return code >> mag_w, code & ((1 << mag_w) - 1), False
    value = code - (1 << (mag_w + 1)) if code >> mag_w else code
    if value == -(1 << mag_w):
        return 1, 0, True
    return (1 if value < 0 else 0), abs(value), False


def split_signed(values):
    """A 2-D array of signed values to (magnitudes, signs) as lists of lists."""
    values = np.asarray(values, dtype=np.int64)
    if values.ndim != 2:
        raise ValueError("a code block is a 2-D array")
    mags = np.abs(values).tolist()
    signs = (values < 0).astype(np.int64).tolist()
    return mags, signs


def planes_of(mags):
    """Bit-planes of a block: the bit length of the OR of its magnitudes."""
    acc = 0
    for row in mags:
        for mag in row:
            acc |= int(mag)
    return acc.bit_length()


Beat = namedtuple("Beat", "data last")

# A block as the load hands it to the modeller (the block token), or a
# discarded block (cause != 0, mags None).
BlockToken = namedtuple("BlockToken", "seq desc mags signs cause")


def load_stream(descs, beats, mag_w=MAG_W_DEFAULT):
    """The load's rules over a descriptor list and a sample beat list.

    Returns (tokens, consumed): one BlockToken per descriptor that found
    samples to its end, and the number of beats taken (beats left over wait
    for a descriptor). Sequence numbers count popped descriptors from 0.
    """
    tokens = []
    pos = 0
    for seq, desc in enumerate(descs):
        if pos >= len(beats):
            break
        total = desc.samples
        mags = [[0] * desc.width for _ in range(desc.height)]
        signs = [[0] * desc.width for _ in range(desc.height)]
        cause = 0
        count = 0
        ended = False
        while pos < len(beats):
            beat = beats[pos]
            pos += 1
            sign, mag, range_err = convert_sample(beat.data, desc.fmt, mag_w)
            if range_err:
                cause |= CAUSE_RANGE
            row, col = divmod(count, desc.width)
            mags[row][col] = mag
            signs[row][col] = sign
            count += 1
            if beat.last and count < total:
                cause |= CAUSE_SHORT
                ended = True
                break
            if count == total:
                if not beat.last:
                    cause |= CAUSE_LONG
                    # Drop samples through the next cb_last.
                    while pos < len(beats):
                        dropped = beats[pos]
                        pos += 1
                        if dropped.last:
                            break
                ended = True
                break
        if not ended:
            break
        if cause:
            tokens.append(BlockToken(seq & 0xFF, desc, None, None, cause))
        else:
            tokens.append(BlockToken(seq & 0xFF, desc, mags, signs, 0))
    return tokens, pos


def block_beats(values, fmt=FMT_SIGN_MAG, mag_w=MAG_W_DEFAULT):
    """The sample beats of one well-formed block (raster order, cb_last on the last)."""
    values = np.asarray(values, dtype=np.int64)
    flat = values.reshape(-1).tolist()
    return [Beat(encode_sample(v, fmt, mag_w), 1 if i == len(flat) - 1 else 0) for i, v in enumerate(flat)]


# ---------------------------------------------------------------------------
# Item streams between the units
# ---------------------------------------------------------------------------

# Modeller -> MQ coder.
OP_BLOCK_START = "BLOCK_START"
OP_MQ = "MQ"
OP_RAW = "RAW"
OP_MQ_TERM = "MQ_TERM"
OP_RAW_TERM = "RAW_TERM"
OP_PASS_END = "PASS_END"
OP_BLOCK_END = "BLOCK_END"

Item = namedtuple("Item", "op cx bit info")
StartInfo = namedtuple("StartInfo", "orient style fmt")
PassInfo = namedtuple("PassInfo", "k ptype plane raw terminated reset")
EndInfo = namedtuple("EndInfo", "seq planes passes cause marker")

# MQ coder -> output unit.
KIND_BYTE = "BYTE"
KIND_PASS = "PASS"
KIND_BLOCK_START = "BLOCK_START"
KIND_BLOCK_END = "BLOCK_END"

OutItem = namedtuple("OutItem", "kind byte info extra")

# Output words.
Word = namedtuple("Word", "data rec nbytes last")


def pass_schedule(planes, style):
    """[(k, ptype, plane, raw, terminated)] of a block with this many bit-planes."""
    if planes == 0:
        return []
    total = 3 * planes - 2
    schedule = []
    k = 0
    for plane in range(planes - 1, -1, -1):
        types = (PASS_CUP,) if plane == planes - 1 else (PASS_SPP, PASS_MRP, PASS_CUP)
        for ptype in types:
            raw = bool(style & STYLE_BYPASS) and k >= BYPASS_FIRST_RAW and ptype != PASS_CUP
            terminated = bool(style & STYLE_TERMALL) or k == total - 1
            if style & STYLE_BYPASS:
                if k == BYPASS_FIRST_RAW - 1:
                    terminated = True
                if k >= BYPASS_FIRST_RAW and ptype in (PASS_MRP, PASS_CUP):
                    terminated = True
            schedule.append((k, ptype, plane, raw, terminated))
            k += 1
    return schedule


# ---------------------------------------------------------------------------
# Context modeller (annex D)
# ---------------------------------------------------------------------------


class ContextModeller:
    """Codes one block's passes into symbols, annex D, with the style flags.

    State lives in flat lists padded by one sample on every side, so the
    neighbours of any in-block sample exist and the padding is always
    insignificant.
    """

    def __init__(self, mags, signs, orient, style):
        self.height = len(mags)
        self.width = len(mags[0])
        self.orient = orient
        self.style = style
        self.vcausal = bool(style & STYLE_VCAUSAL)
        self.stride = self.width + 2
        size = (self.height + 2) * self.stride
        self.sig = [0] * size
        self.neg = [0] * size
        self.vis = [0] * size
        self.ref = [0] * size
        self.mag = [0] * size
        self.sign = [0] * size
        for r in range(self.height):
            for c in range(self.width):
                i = self.index(r, c)
                self.mag[i] = int(mags[r][c])
                self.sign[i] = int(signs[r][c])
        self.symbols = []  # (op, cx, bit) of the current pass
        self.column_symbols = 0
        self.empty_visits = 0

    def index(self, r, c):
        return (r + 1) * self.stride + c + 1

    def stripes(self):
        return (self.height + 3) // 4

    def below_counts(self, r):
        """False when the row below is taken as insignificant (VCAUSAL, last row of a stripe)."""
        return not (self.vcausal and r % 4 == 3)

    def counts(self, i, below):
        """(h, v, d): significant horizontal, vertical and diagonal neighbours."""
        s = self.sig
        w = self.stride
        h = s[i - 1] + s[i + 1]
        v = s[i - w]
        d = s[i - w - 1] + s[i - w + 1]
        if below:
            v += s[i + w]
            d += s[i + w - 1] + s[i + w + 1]
        return h, v, d

    def contribution(self, j):
        if not self.sig[j]:
            return 0
        return -1 if self.neg[j] else 1

    def sign_context(self, i, below):
        w = self.stride
        hc = _clamp1(self.contribution(i - 1) + self.contribution(i + 1))
        vsum = self.contribution(i - w)
        if below:
            vsum += self.contribution(i + w)
        return sc_context(hc, _clamp1(vsum))

    def emit(self, op, cx, bit):
        self.symbols.append((op, cx, bit))
        self.column_symbols += 1

    def code_sign(self, i, below, raw):
        if raw:
            self.emit(OP_RAW, None, self.sign[i])
        else:
            cx, xorbit = self.sign_context(i, below)
            self.emit(OP_MQ, cx, self.sign[i] ^ xorbit)
        self.sig[i] = 1
        self.neg[i] = self.sign[i]

    def column_rows(self, s):
        return range(4 * s, min(4 * s + 4, self.height))

    def end_column(self):
        if self.column_symbols == 0:
            self.empty_visits += 1
        self.column_symbols = 0

    def spp(self, plane, raw):
        op = OP_RAW if raw else OP_MQ
        for s in range(self.stripes()):
            for c in range(self.width):
                for r in self.column_rows(s):
                    i = self.index(r, c)
                    if self.sig[i]:
                        continue
                    below = self.below_counts(r)
                    h, v, d = self.counts(i, below)
                    if h + v + d == 0:
                        continue
                    bit = (self.mag[i] >> plane) & 1
                    self.emit(op, None if raw else ZC_LUT[self.orient][h][v][d], bit)
                    self.vis[i] = 1
                    if bit:
                        self.code_sign(i, below, raw)
                self.end_column()

    def mrp(self, plane, raw):
        op = OP_RAW if raw else OP_MQ
        for s in range(self.stripes()):
            for c in range(self.width):
                for r in self.column_rows(s):
                    i = self.index(r, c)
                    if not self.sig[i] or self.vis[i]:
                        continue
                    h, v, d = self.counts(i, self.below_counts(r))
                    bit = (self.mag[i] >> plane) & 1
                    self.emit(op, None if raw else mr_context(self.ref[i], h + v + d), bit)
                    self.ref[i] = 1
                self.end_column()

    def run_length_eligible(self, s, c):
        rows = self.column_rows(s)
        if len(rows) != 4:
            return False
        for r in rows:
            i = self.index(r, c)
            if self.sig[i] or self.vis[i]:
                return False
            if sum(self.counts(i, self.below_counts(r))) != 0:
                return False
        return True

    def cup(self, plane):
        for s in range(self.stripes()):
            for c in range(self.width):
                rows = list(self.column_rows(s))
                start = 0
                if self.run_length_eligible(s, c):
                    bits = [(self.mag[self.index(r, c)] >> plane) & 1 for r in rows]
                    if not any(bits):
                        self.emit(OP_MQ, CX_RL, 0)
                        self.end_column()
                        continue
                    j = bits.index(1)
                    self.emit(OP_MQ, CX_RL, 1)
                    self.emit(OP_MQ, CX_UNI, j >> 1)
                    self.emit(OP_MQ, CX_UNI, j & 1)
                    r = rows[j]
                    self.code_sign(self.index(r, c), self.below_counts(r), False)
                    start = j + 1
                for r in rows[start:]:
                    i = self.index(r, c)
                    if self.sig[i] or self.vis[i]:
                        continue
                    below = self.below_counts(r)
                    h, v, d = self.counts(i, below)
                    bit = (self.mag[i] >> plane) & 1
                    self.emit(OP_MQ, ZC_LUT[self.orient][h][v][d], bit)
                    if bit:
                        self.code_sign(i, below, False)
                for r in rows:
                    self.vis[self.index(r, c)] = 0
                self.end_column()
        if self.style & STYLE_SEGMARK:
            for bit in (1, 0, 1, 0):
                self.symbols.append((OP_MQ, CX_UNI, bit))

    def code_pass(self, ptype, plane, raw):
        """The symbols of one pass: [(op, cx, bit)], cx None for raw bits."""
        self.symbols = []
        if ptype == PASS_SPP:
            self.spp(plane, raw)
        elif ptype == PASS_MRP:
            self.mrp(plane, raw)
        else:
            self.cup(plane)
        return self.symbols


def modeller_items(mags, signs, desc, seq=0, cause=0):
    """The modeller's item stream for one block token, and the per-pass detail.

    Returns (items, passes, empty_visits) with passes a list of
    PassRecord-like dicts: k, ptype, plane, raw, terminated, symbols.
    """
    style = desc.style
    items = [Item(OP_BLOCK_START, None, None, StartInfo(desc.orient, style, desc.fmt))]
    if cause:
        items.append(Item(OP_BLOCK_END, None, None, EndInfo(seq, 0, 0, cause, 1)))
        return items, [], 0
    planes = planes_of(mags)
    schedule = pass_schedule(planes, style)
    modeller = ContextModeller(mags, signs, desc.orient, style) if planes else None
    passes = []
    for k, ptype, plane, raw, terminated in schedule:
        symbols = modeller.code_pass(ptype, plane, raw)
        for op, cx, bit in symbols:
            items.append(Item(op, cx, bit, None))
        if terminated:
            items.append(Item(OP_RAW_TERM if raw else OP_MQ_TERM, None, None, None))
        info = PassInfo(k, ptype, plane, raw, terminated, bool(style & STYLE_RESET))
        items.append(Item(OP_PASS_END, None, None, info))
        passes.append(dict(k=k, ptype=ptype, plane=plane, raw=raw, terminated=terminated, symbols=symbols))
    items.append(Item(OP_BLOCK_END, None, None, EndInfo(seq, planes, len(schedule), 0, 0)))
    empty = modeller.empty_visits if modeller else 0
    return items, passes, empty


# ---------------------------------------------------------------------------
# MQ encoder (annex C) and raw packer
# ---------------------------------------------------------------------------


class MQEncoder:
    """Annex C encoder: A, C, CT, B and the per-context index and MPS.

    Bytes released by BYTEOUT go to self.emit(byte). B is None for the
    dummy byte of INITENC, which is never output.
    """

    def __init__(self, emit):
        self.emit = emit
        self.reset_contexts()
        self.initenc()
        self.byteouts = 0
        self.stats = dict(carry=0, carry_to_ff=0, stuff=0, bytes=0, max_byteouts=0, flush_ff=0)
        self.qe_seen = set()

    def reset_contexts(self):
        self.index, self.mps = initial_context_states()

    def initenc(self):
        self.a = 0x8000
        self.c = 0
        self.ct = 12
        self.b = None

    def _output(self, byte):
        if byte is not None:
            self.emit(byte)
            self.stats["bytes"] += 1

    def byteout(self):
        self.byteouts += 1
        if self.b == 0xFF:
            self.stats["stuff"] += 1
            self._output(self.b)
            self.b = self.c >> 20
            self.c &= 0xFFFFF
            self.ct = 7
        elif self.c < 0x8000000:
            self._output(self.b)
            self.b = self.c >> 19
            self.c &= 0x7FFFF
            self.ct = 8
        else:
            if self.b is None:
                raise AssertionError("carry into the dummy byte")
            self.stats["carry"] += 1
            self.b += 1
            if self.b == 0xFF:
                self.stats["carry_to_ff"] += 1
                self.c &= 0x7FFFFFF
                self._output(self.b)
                self.b = self.c >> 20
                self.c &= 0xFFFFF
                self.ct = 7
            else:
                self._output(self.b)
                self.b = (self.c >> 19) & 0xFF
                self.c &= 0x7FFFF
                self.ct = 8

    def renorme(self):
        while True:
            self.a <<= 1
            self.c <<= 1
            self.ct -= 1
            if self.ct == 0:
                self.byteout()
            if self.a & 0x8000:
                break
        self._check()

    def _check(self):
        if not 0x8000 <= self.a <= 0xFFFF:
            raise AssertionError(f"A = {self.a:#x} outside 0x8000..0xFFFF")
        if not 0 <= self.c < 1 << 28:
            raise AssertionError(f"C = {self.c:#x} does not fit 28 bits")
        if not 1 <= self.ct <= 12:
            raise AssertionError(f"CT = {self.ct} outside 1..12")

    def encode(self, cx, d):
        """Code decision d in context cx; returns the number of byte-outs it caused."""
        self.byteouts = 0
        i = self.index[cx]
        self.qe_seen.add(i)
        qe = QE[i]
        self.a -= qe
        if d == self.mps[cx]:
            if self.a & 0x8000 == 0:
                if self.a < qe:
                    self.a = qe
                else:
                    self.c += qe
                self.index[cx] = NMPS[i]
                self.renorme()
            else:
                self.c += qe
        else:
            if self.a < qe:
                self.c += qe
            else:
                self.a = qe
            if SWITCH[i]:
                self.mps[cx] = 1 - self.mps[cx]
            self.index[cx] = NLPS[i]
            self.renorme()
        self.stats["max_byteouts"] = max(self.stats["max_byteouts"], self.byteouts)
        return self.byteouts

    def flush(self):
        """FLUSH with SETBITS; the segment's last byte is never 0xFF."""
        t = self.c + self.a
        self.c |= 0xFFFF
        if self.c >= t:
            self.c -= 0x8000
        for _ in range(2):
            self.c <<= self.ct
            if self.c >= 1 << 28:
                raise AssertionError(f"C = {self.c:#x} does not fit 28 bits in FLUSH")
            self.byteout()
        if self.b != 0xFF:
            self._output(self.b)
        else:
            self.stats["flush_ff"] += 1
        self.b = None


class RawPacker:
    """Raw bits of a bypass segment into bytes, with stuffing after 0xFF."""

    def __init__(self, emit):
        self.emit = emit
        self.start()
        self.stats = dict(held_ff=0, dropped_ff=0)

    def start(self):
        self.acc = 0
        self.nbits = 0
        self.capacity = 8
        self.held_ff = False

    def put(self, bit):
        self.acc = self.acc << 1 | (bit & 1)
        self.nbits += 1
        if self.nbits == self.capacity:
            byte = self.acc
            if self.held_ff:
                self.emit(0xFF)
                self.held_ff = False
            if byte == 0xFF:
                self.held_ff = True
                self.stats["held_ff"] += 1
                self.capacity = 7
            else:
                self.emit(byte)
                self.capacity = 8
            self.acc = 0
            self.nbits = 0

    def extra(self):
        return (1 if self.held_ff else 0) + (1 if self.nbits else 0)

    def terminate(self):
        if self.nbits:
            if self.held_ff:
                self.emit(0xFF)
            pad = 0
            while self.nbits < self.capacity:
                self.acc = self.acc << 1 | pad
                self.nbits += 1
                pad ^= 1
            self.emit(self.acc)
        elif self.held_ff:
            self.stats["dropped_ff"] += 1
        self.start()


SEG_NONE, SEG_MQ, SEG_RAW = "none", "mq", "raw"
MQ_OPEN_EXTRA = 5


class MQUnit:
    """The MQ coder unit: items in, KIND_* output items out."""

    def __init__(self):
        self.out = []
        self.bytes_out = 0
        self.mq = MQEncoder(self._byte)
        self.raw = RawPacker(self._byte)
        self.segment = SEG_NONE
        self.decision_byteouts = []  # byte-outs of every MQ decision (cycle model X)
        self.terminations = 0

    def _byte(self, byte):
        if not 0 <= byte <= 0xFF:
            raise AssertionError(f"byte {byte:#x}")
        self.out.append(OutItem(KIND_BYTE, byte, None, None))
        self.bytes_out += 1

    def _open(self, kind):
        """Open a segment of this kind unless one is open; the other kind must be closed."""
        if self.segment == kind:
            return
        if self.segment != SEG_NONE:
            raise AssertionError(f"a {kind} item while a {self.segment} segment is open")
        if kind == SEG_MQ:
            self.mq.initenc()
        else:
            self.raw.start()
        self.segment = kind

    def extra(self):
        if self.segment == SEG_MQ:
            return MQ_OPEN_EXTRA
        if self.segment == SEG_RAW:
            return self.raw.extra()
        return 0

    def process(self, item):
        op = item.op
        if op == OP_BLOCK_START:
            self.mq.reset_contexts()
            self.mq.initenc()
            self.raw.start()
            self.segment = SEG_NONE
            self.out.append(OutItem(KIND_BLOCK_START, None, item.info, None))
        elif op == OP_MQ:
            self._open(SEG_MQ)
            self.decision_byteouts.append(self.mq.encode(item.cx, item.bit))
        elif op == OP_RAW:
            self._open(SEG_RAW)
            self.raw.put(item.bit)
        elif op == OP_MQ_TERM:
            self._open(SEG_MQ)
            self.mq.flush()
            self.segment = SEG_NONE
            self.terminations += 1
        elif op == OP_RAW_TERM:
            if self.segment == SEG_MQ:
                raise AssertionError("a raw termination while an MQ segment is open")
            self.raw.terminate()
            self.segment = SEG_NONE
            self.terminations += 1
        elif op == OP_PASS_END:
            self.out.append(OutItem(KIND_PASS, None, item.info, self.extra()))
            if item.info.reset:
                self.mq.reset_contexts()
        elif op == OP_BLOCK_END:
            self.out.append(OutItem(KIND_BLOCK_END, None, item.info, None))
        else:
            raise ValueError(f"unknown op {op}")


def mq_unit(items):
    """The MQ coder's output items for an item stream (any number of blocks)."""
    unit = MQUnit()
    for item in items:
        unit.process(item)
    return unit.out


# ---------------------------------------------------------------------------
# Output unit: words, pass table, record
# ---------------------------------------------------------------------------

PassEntry = namedtuple("PassEntry", "k ptype raw terminated n extra v length")


def truncation_lengths(values):
    """L_last = V_last; L_k = min(V_k, L_(k+1))."""
    lengths = list(values)
    for k in range(len(lengths) - 2, -1, -1):
        lengths[k] = min(lengths[k], lengths[k + 1])
    return lengths


def record_r0(seq, planes, passes, cause, marker):
    rtype = REC_MARKER if marker else REC_BLOCK
    return (seq & 0xFF) | (planes & 0xFF) << 8 | (passes & 0xFF) << 16 | (cause & 0x7) << 24 | rtype << 28


def record_r1(length, orient, style, fmt):
    return (length & 0xFFFFF) | (orient & 0x3) << 20 | (style & 0x3F) << 22 | (fmt & 0x1) << 28


def record_pass(length, k, ptype, raw, terminated):
    return (length & 0xFFFFF) | (k & 0x3F) << 20 | (ptype & 0x3) << 26 | int(raw) << 28 | int(terminated) << 29


def out_unit(out_items):
    """Output words (and the pass tables) of a KIND_* item stream.

    Returns (words, blocks) where blocks is one dict per KIND_BLOCK_END with
    keys start, end, codeword, passes (PassEntry list).
    """
    words = []
    blocks = []
    codeword = bytearray()
    pending = []
    table = []
    start = None
    for item in out_items:
        if item.kind == KIND_BLOCK_START:
            codeword = bytearray()
            pending = []
            table = []
            start = item.info
        elif item.kind == KIND_BYTE:
            codeword.append(item.byte)
            pending.append(item.byte)
            if len(pending) == 4:
                words.append(Word(_pack(pending), 0, 4, 0))
                pending = []
        elif item.kind == KIND_PASS:
            n = len(codeword)
            table.append((item.info, n, item.extra, n + item.extra))
        elif item.kind == KIND_BLOCK_END:
            end = item.info
            if pending:
                words.append(Word(_pack(pending), 0, len(pending), 0))
                pending = []
            lengths = truncation_lengths([entry[3] for entry in table])
            passes = [
                PassEntry(info.k, info.ptype, info.raw, info.terminated, n, extra, v, length)
                for (info, n, extra, v), length in zip(table, lengths)
            ]
            length = 0 if end.marker else len(codeword)
            if passes and passes[-1].length != length:
                raise AssertionError("the last pass length is not the codeword length")
            record = [
                record_r0(end.seq, end.planes, end.passes, end.cause, end.marker),
                record_r1(length, start.orient, start.style, start.fmt),
            ]
            for entry in reversed(passes):
                record.append(record_pass(entry.length, entry.k, entry.ptype, entry.raw, entry.terminated))
            for index, data in enumerate(record):
                words.append(Word(data, 1, 0, 1 if index == len(record) - 1 else 0))
            blocks.append(dict(start=start, end=end, codeword=bytes(codeword), passes=passes))
    return words, blocks


def _pack(byte_list):
    word = 0
    for position, byte in enumerate(byte_list):
        word |= byte << (8 * position)
    return word


# ---------------------------------------------------------------------------
# One block, end to end
# ---------------------------------------------------------------------------

Cycles = namedtuple("Cycles", "decisions empty passes terminations extra_byteouts bound")


@dataclass
class BlockResult:
    """Everything the model says about one block token."""

    seq: int
    desc: Descriptor
    cause: int
    planes: int
    items: list
    mq_out: list
    words: list
    codeword: bytes
    passes: list  # dicts: k, ptype, plane, raw, terminated, symbols, n, extra, v, length
    cycles: Cycles
    mq_stats: dict
    raw_stats: dict
    qe_seen: set

    @property
    def marker(self):
        return self.cause != 0

    @property
    def lengths(self):
        return [p["length"] for p in self.passes]


def cycle_model(passes, empty_visits, decision_byteouts, terminations):
    """The specification's bound: D + E + PASS_OVH P + MQ_TERM_CYC T + X + BLOCK_OVH."""
    decisions = sum(len(p["symbols"]) for p in passes)
    extra = sum(max(0, n - 1) for n in decision_byteouts)
    npass = len(passes)
    bound = decisions + empty_visits + PASS_OVH * npass + MQ_TERM_CYC * terminations + extra + BLOCK_OVH
    return Cycles(decisions, empty_visits, npass, terminations, extra, bound)


def code_token(token):
    """Model one block token (well-formed or discarded) through ctx, mq and out."""
    desc = token.desc
    items, passes, empty = modeller_items(token.mags, token.signs, desc, token.seq, token.cause)
    unit = MQUnit()
    for item in items:
        unit.process(item)
    words, blocks = out_unit(unit.out)
    block = blocks[0]
    for detail, entry in zip(passes, block["passes"]):
        detail.update(n=entry.n, extra=entry.extra, v=entry.v, length=entry.length)
    planes = 0 if token.cause else planes_of(token.mags)
    return BlockResult(
        seq=token.seq,
        desc=desc,
        cause=token.cause,
        planes=planes,
        items=items,
        mq_out=unit.out,
        words=words,
        codeword=block["codeword"],
        passes=passes,
        cycles=cycle_model(passes, empty, unit.decision_byteouts, unit.terminations),
        mq_stats=dict(unit.mq.stats),
        raw_stats=dict(unit.raw.stats),
        qe_seen=set(unit.mq.qe_seen),
    )


def code_block(values, orient=ORIENT_LL, style=0, fmt=FMT_SIGN_MAG, seq=0, mag_w=MAG_W_DEFAULT):
    """Model one well-formed block given as a 2-D array of signed values."""
    values = np.asarray(values, dtype=np.int64)
    if values.ndim != 2 or not (1 <= values.shape[0] <= SIDE_MAX and 1 <= values.shape[1] <= SIDE_MAX):
        raise ValueError(f"block of shape {values.shape}")
    if np.any(np.abs(values) >= 1 << mag_w):
        raise ValueError(f"a magnitude does not fit MAG_W = {mag_w} bits")
    if style & ~STYLE_BUILT:
        raise ValueError(f"style {style:#x} has a flag that is not built")
    height, width = values.shape
    desc = Descriptor(width, height, orient, style, fmt)
    mags, signs = split_signed(values)
    return code_token(BlockToken(seq & 0xFF, desc, mags, signs, 0))


def marker_words(seq, desc, cause):
    """The two words of a marker record for a discarded block."""
    return [
        Word(record_r0(seq, 0, 0, cause, 1), 1, 0, 0),
        Word(record_r1(0, desc.orient, desc.style, desc.fmt), 1, 0, 1),
    ]


def expected_stream(descs, beats, mag_w=MAG_W_DEFAULT):
    """Model a whole input: (results, words) for every block the load ends, in order."""
    tokens, _ = load_stream(descs, beats, mag_w)
    results = [code_token(token) for token in tokens]
    words = [word for result in results for word in result.words]
    return results, words


def decision_trace(result):
    """[(k, ptype, [(op, cx, bit)])] of a block: the modeller's decisions per pass."""
    return [(p["k"], p["ptype"], list(p["symbols"])) for p in result.passes]
