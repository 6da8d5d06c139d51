"""The model's own tier-1 decoder: annex C MQ decoder, raw bit reader and the
annex D decoding passes, plus the parser and checker of a block's output words.

It rebuilds a block's samples from its codeword and record alone, so it
checks the encoder model (and later the RTL's words) without trusting them.
The passes are written anew here; only the context tables (typed in from
the standard) are shared with the encoder model.
"""

from collections import namedtuple

import numpy as np

from arbor_t1enc.model import t1_model as tm

# ---------------------------------------------------------------------------
# Annex C decoder and the raw reader
# ---------------------------------------------------------------------------


class MQDecoder:
    """The annex C decoder (software conventions: C compared through its high half).

    Bytes past the end of the segment read as 0xFF, so a truncated or
    terminated segment decodes as the standard's decoder does.
    """

    def __init__(self, data, contexts):
        self.data = bytes(data)
        self.contexts = contexts  # [index list, MPS list], shared across segments
        self.bp = 0
        self.c = self._byte(0) << 16
        self.ct = 0
        self.bytein()
        self.c <<= 7
        self.ct -= 7
        self.a = 0x8000

    def _byte(self, position):
        return self.data[position] if position < len(self.data) else 0xFF

    def bytein(self):
        if self._byte(self.bp) == 0xFF:
            if self._byte(self.bp + 1) > 0x8F:
                self.c += 0xFF00
                self.ct = 8
            else:
                self.bp += 1
                self.c += self._byte(self.bp) << 9
                self.ct = 7
        else:
            self.bp += 1
            self.c += self._byte(self.bp) << 8
            self.ct = 8
        self.c &= 0xFFFFFFFF

    def renormd(self):
        while True:
            if self.ct == 0:
                self.bytein()
            self.a <<= 1
            self.c = (self.c << 1) & 0xFFFFFFFF
            self.ct -= 1
            if self.a & 0x8000:
                break

    def decode(self, cx):
        index, mps = self.contexts
        i = index[cx]
        qe = tm.QE[i]
        self.a -= qe
        if (self.c >> 16) < qe:
            # LPS exchange
            if self.a < qe:
                self.a = qe
                d = mps[cx]
                index[cx] = tm.NMPS[i]
            else:
                self.a = qe
                d = 1 - mps[cx]
                if tm.SWITCH[i]:
                    mps[cx] = 1 - mps[cx]
                index[cx] = tm.NLPS[i]
            self.renormd()
        else:
            self.c -= qe << 16
            if self.a & 0x8000 == 0:
                # MPS exchange
                if self.a < qe:
                    d = 1 - mps[cx]
                    if tm.SWITCH[i]:
                        mps[cx] = 1 - mps[cx]
                    index[cx] = tm.NLPS[i]
                else:
                    d = mps[cx]
                    index[cx] = tm.NMPS[i]
                self.renormd()
            else:
                d = mps[cx]
        return d


class RawReader:
    """Bits of a bypass segment, MSB first; the byte after 0xFF carries 7 bits."""

    def __init__(self, data):
        self.data = bytes(data)
        self.pos = 0
        self.byte = 0
        self.left = 0
        self.previous = 0

    def bit(self):
        if self.left == 0:
            byte = self.data[self.pos] if self.pos < len(self.data) else 0xFF
            self.pos += 1
            self.left = 7 if self.previous == 0xFF else 8
            self.byte = byte & ((1 << self.left) - 1)
            self.previous = byte
        self.left -= 1
        return (self.byte >> self.left) & 1


def decode_mq_sequence(data, contexts_used):
    """Decode len(contexts_used) decisions of one MQ segment from data."""
    contexts = list(tm.initial_context_states())
    decoder = MQDecoder(data, contexts)
    return [decoder.decode(cx) for cx in contexts_used]


# ---------------------------------------------------------------------------
# Decoding passes (annex D)
# ---------------------------------------------------------------------------

PassMeta = namedtuple("PassMeta", "k ptype raw terminated length")


class _SymbolSource:
    """Hands out decisions from the current segment, MQ or raw."""

    def __init__(self, style):
        self.style = style
        self.contexts = list(tm.initial_context_states())
        self.mq = None
        self.raw = None
        self.log = []

    def open(self, data, raw):
        if raw:
            self.raw = RawReader(data)
            self.mq = None
        else:
            self.mq = MQDecoder(data, self.contexts)
            self.raw = None

    def decision(self, cx):
        bit = self.mq.decode(cx)
        self.log.append((tm.OP_MQ, cx, bit))
        return bit

    def raw_bit(self):
        bit = self.raw.bit()
        self.log.append((tm.OP_RAW, None, bit))
        return bit

    def end_pass(self):
        if self.style & tm.STYLE_RESET:
            self.contexts[0][:], self.contexts[1][:] = tm.initial_context_states()
        log, self.log = self.log, []
        return log


class _BlockDecoder:
    def __init__(self, height, width, orient, style):
        self.height = height
        self.width = width
        self.orient = orient
        self.vcausal = bool(style & tm.STYLE_VCAUSAL)
        self.segmark = bool(style & tm.STYLE_SEGMARK)
        # Padded 2-D state: row and column 0 and the last ones are outside the block.
        shape = (height + 2, width + 2)
        self.sig = np.zeros(shape, dtype=np.int8).tolist()
        self.neg = np.zeros(shape, dtype=np.int8).tolist()
        self.visited = np.zeros(shape, dtype=np.int8).tolist()
        self.refined = np.zeros(shape, dtype=np.int8).tolist()
        self.mag = np.zeros(shape, dtype=np.int64).tolist()

    def _scan(self):
        """(stripe-column rows) in scan order: one list of padded rows per column visit."""
        for top in range(0, self.height, 4):
            rows = list(range(top + 1, min(top + 4, self.height) + 1))
            for col in range(1, self.width + 1):
                yield rows, col

    def _causal(self, row):
        # Padded row index: block row r is row r + 1; VCAUSAL hides the next stripe.
        return not (self.vcausal and (row - 1) % 4 == 3)

    def _neighbours(self, row, col):
        s = self.sig
        up, mid, down = s[row - 1], s[row], s[row + 1]
        h = mid[col - 1] + mid[col + 1]
        v = up[col]
        d = up[col - 1] + up[col + 1]
        if self._causal(row):
            v += down[col]
            d += down[col - 1] + down[col + 1]
        return h, v, d

    def _signed(self, row, col):
        if not self.sig[row][col]:
            return 0
        return -1 if self.neg[row][col] else 1

    def _sign(self, source, row, col, raw):
        if raw:
            negative = source.raw_bit()
        else:
            hsum = self._signed(row, col - 1) + self._signed(row, col + 1)
            vsum = self._signed(row - 1, col)
            if self._causal(row):
                vsum += self._signed(row + 1, col)
            hc = max(-1, min(1, hsum))
            vc = max(-1, min(1, vsum))
            cx, xorbit = tm.sc_context(hc, vc)
            negative = source.decision(cx) ^ xorbit
        self.sig[row][col] = 1
        self.neg[row][col] = negative

    def significance(self, source, plane, raw):
        for rows, col in self._scan():
            for row in rows:
                if self.sig[row][col]:
                    continue
                h, v, d = self._neighbours(row, col)
                if h == 0 and v == 0 and d == 0:
                    continue
                if raw:
                    bit = source.raw_bit()
                else:
                    bit = source.decision(tm.zc_context(self.orient, h, v, d))
                self.visited[row][col] = 1
                if bit:
                    self.mag[row][col] |= 1 << plane
                    self._sign(source, row, col, raw)

    def refinement(self, source, plane, raw):
        for rows, col in self._scan():
            for row in rows:
                if not self.sig[row][col] or self.visited[row][col]:
                    continue
                if raw:
                    bit = source.raw_bit()
                else:
                    h, v, d = self._neighbours(row, col)
                    bit = source.decision(tm.mr_context(self.refined[row][col], h + v + d))
                self.refined[row][col] = 1
                self.mag[row][col] |= bit << plane

    def cleanup(self, source, plane):
        for rows, col in self._scan():
            first = 0
            if len(rows) == 4 and all(
                not self.sig[row][col] and not self.visited[row][col] and self._neighbours(row, col) == (0, 0, 0)
                for row in rows
            ):
                if not source.decision(tm.CX_RL):
                    continue
                first = source.decision(tm.CX_UNI) << 1
                first |= source.decision(tm.CX_UNI)
                row = rows[first]
                self.mag[row][col] |= 1 << plane
                self._sign(source, row, col, False)
                first += 1
            for row in rows[first:]:
                if self.sig[row][col] or self.visited[row][col]:
                    continue
                h, v, d = self._neighbours(row, col)
                if source.decision(tm.zc_context(self.orient, h, v, d)):
                    self.mag[row][col] |= 1 << plane
                    self._sign(source, row, col, False)
        for rows, col in self._scan():
            for row in rows:
                self.visited[row][col] = 0
        if self.segmark:
            symbol = [source.decision(tm.CX_UNI) for _ in range(4)]
            if symbol != [1, 0, 1, 0]:
                raise AssertionError(f"segmentation symbol {symbol}, expected 1010")

    def values(self):
        out = np.zeros((self.height, self.width), dtype=np.int64)
        for r in range(self.height):
            for c in range(self.width):
                mag = self.mag[r + 1][c + 1]
                out[r, c] = -mag if self.neg[r + 1][c + 1] else mag
        return out


def standard_schedule(planes, style):
    """(k, ptype, plane, raw, terminated) by the standard's rules, written anew.

    Raw: BYPASS and an SPP or MRP pass from the fifth coded bit-plane on (pass
    10 and later). Terminated: every pass with TERMALL; with BYPASS the end
    of every codeword segment (first segment passes 0..9, then SPP+MRP raw,
    CUP MQ, ...); always the last pass.
    """
    out = []
    if planes <= 0:
        return out
    ptypes = [tm.PASS_CUP] + [t for _ in range(planes - 1) for t in (tm.PASS_SPP, tm.PASS_MRP, tm.PASS_CUP)]
    last = len(ptypes) - 1
    for k, ptype in enumerate(ptypes):
        plane = planes - 1 - (k + 2) // 3
        raw = bool(style & tm.STYLE_BYPASS) and k >= 10 and ptype != tm.PASS_CUP
        if style & tm.STYLE_TERMALL or k == last:
            terminated = True
        elif style & tm.STYLE_BYPASS:
            terminated = k == 9 or (k > 9 and ptype != tm.PASS_SPP)
        else:
            terminated = False
        out.append((k, ptype, plane, raw, terminated))
    return out


def decode_block(codeword, planes, height, width, orient, style, lengths, upto=None, cut=None):
    """Decode a block from its codeword and the per-pass lengths L_k.

    Segments end at the terminated passes of the standard's schedule, and
    segment bytes run from the previous terminated length to this one. With
    upto, only passes 0..upto are decoded from the first cut bytes (a
    truncated codeword, padded with 0xFF by the decoders).
    Returns (values, decisions per pass).
    """
    schedule = standard_schedule(planes, style)
    if len(lengths) != len(schedule):
        raise AssertionError(f"{len(lengths)} pass lengths for {len(schedule)} passes")
    codeword = bytes(codeword)
    if cut is not None:
        codeword = codeword[:cut]
    decoder = _BlockDecoder(height, width, orient, style)
    source = _SymbolSource(style)
    decisions = []
    segment_start = 0
    new_segment = True
    for k, ptype, plane, raw, terminated in schedule:
        if upto is not None and k > upto:
            break
        if new_segment:
            end = lengths[_segment_end(schedule, k)]
            source.open(codeword[segment_start:end], raw)
        if ptype == tm.PASS_SPP:
            decoder.significance(source, plane, raw)
        elif ptype == tm.PASS_MRP:
            decoder.refinement(source, plane, raw)
        else:
            decoder.cleanup(source, plane)
        decisions.append(source.end_pass())
        new_segment = terminated
        if terminated:
            segment_start = lengths[k]
    return decoder.values(), decisions


def _segment_end(schedule, k):
    for entry in schedule[k:]:
        if entry[4]:
            return entry[0]
    raise AssertionError("the last pass is not terminated")


# ---------------------------------------------------------------------------
# Output words: parse, check, decode
# ---------------------------------------------------------------------------

ParsedBlock = namedtuple(
    "ParsedBlock",
    "seq planes passes cause rtype length orient style fmt codeword pass_words words",
)
ParsedPass = namedtuple("ParsedPass", "length k ptype raw terminated")


def split_records(words):
    """Split an output word stream into per-block word lists (each ends with cw_last)."""
    blocks = []
    current = []
    for word in words:
        current.append(word)
        if word.last:
            blocks.append(current)
            current = []
    if current:
        raise AssertionError(f"{len(current)} words after the last cw_last")
    return blocks


def parse_block_words(words):
    """Check the word format of one block's words and return its ParsedBlock."""
    words = [tm.Word(*w) for w in words]
    codeword = bytearray()
    index = 0
    while index < len(words) and not words[index].rec:
        word = words[index]
        if word.last:
            raise AssertionError("cw_last on a codeword word")
        nbytes = word.nbytes
        following = index + 1 < len(words) and not words[index + 1].rec
        if following and nbytes != 4:
            raise AssertionError(f"codeword word {index} carries {nbytes} bytes before the last one")
        if not 1 <= nbytes <= 4:
            raise AssertionError(f"codeword word {index}: cw_bytes {nbytes}")
        if word.data >> (8 * nbytes):
            raise AssertionError(f"codeword word {index}: unused high bytes not zero ({word.data:#010x})")
        for position in range(nbytes):
            codeword.append((word.data >> (8 * position)) & 0xFF)
        index += 1
    record = words[index:]
    if len(record) < 2:
        raise AssertionError(f"record of {len(record)} words")
    for position, word in enumerate(record):
        if not word.rec or word.nbytes != 0:
            raise AssertionError(f"record word {position}: cw_rec {word.rec}, cw_bytes {word.nbytes}")
        if word.last != (position == len(record) - 1):
            raise AssertionError(f"record word {position}: cw_last {word.last}")
    r0, r1 = record[0].data, record[1].data
    seq = r0 & 0xFF
    planes = (r0 >> 8) & 0xFF
    passes = (r0 >> 16) & 0xFF
    cause = (r0 >> 24) & 0x7
    rtype = (r0 >> 28) & 0xF
    if r0 & 0x08000000:
        raise AssertionError(f"R0 reserved bits set: {r0:#010x}")
    if r1 & ~0x1FFFFFFF & 0xFFFFFFFF:
        raise AssertionError(f"R1 reserved bits set: {r1:#010x}")
    length = r1 & 0xFFFFF
    orient = (r1 >> 20) & 0x3
    style = (r1 >> 22) & 0x3F
    fmt = (r1 >> 28) & 0x1
    if len(record) != 2 + passes:
        raise AssertionError(f"record of {len(record)} words for {passes} passes")
    if length != len(codeword):
        raise AssertionError(f"R1 length {length}, {len(codeword)} codeword bytes")
    pass_words = []
    for position, word in enumerate(record[2:]):
        data = word.data
        if data >> 30:
            raise AssertionError(f"pass word reserved bits set: {data:#010x}")
        entry = ParsedPass(data & 0xFFFFF, (data >> 20) & 0x3F, (data >> 26) & 0x3, (data >> 28) & 1, (data >> 29) & 1)
        if entry.k != passes - 1 - position:
            raise AssertionError(f"pass word {position} names pass {entry.k}, expected {passes - 1 - position}")
        pass_words.append(entry)
    pass_words.reverse()
    return ParsedBlock(seq, planes, passes, cause, rtype, length, orient, style, fmt, bytes(codeword), pass_words, words)


def check_record(parsed):
    """The record's own consistency with the standard's pass schedule."""
    if parsed.rtype == tm.REC_MARKER:
        if parsed.planes or parsed.passes or parsed.length or parsed.codeword or not parsed.cause:
            raise AssertionError(f"malformed marker record {parsed}")
        return
    if parsed.rtype != tm.REC_BLOCK or parsed.cause:
        raise AssertionError(f"record type {parsed.rtype}, cause {parsed.cause}")
    expected_passes = 3 * parsed.planes - 2 if parsed.planes else 0
    if parsed.passes != expected_passes:
        raise AssertionError(f"{parsed.passes} passes for {parsed.planes} planes")
    schedule = standard_schedule(parsed.planes, parsed.style)
    previous = 0
    for entry, (k, ptype, _plane, raw, terminated) in zip(parsed.pass_words, schedule):
        if (entry.ptype, bool(entry.raw), bool(entry.terminated)) != (ptype, raw, terminated):
            raise AssertionError(
                f"pass {k}: record says type {entry.ptype} raw {entry.raw} terminated {entry.terminated}, "
                f"the standard's schedule type {ptype} raw {int(raw)} terminated {int(terminated)}"
            )
        if entry.length < previous:
            raise AssertionError(f"pass {k}: length {entry.length} below the previous {previous}")
        previous = entry.length
    if schedule and parsed.pass_words[-1].length != parsed.length:
        raise AssertionError("the last pass length is not the codeword length")


def decode_parsed(parsed, height, width):
    """Samples rebuilt from a parsed block record (codeword and pass lengths)."""
    lengths = [entry.length for entry in parsed.pass_words]
    if not lengths:
        return np.zeros((height, width), dtype=np.int64)
    values, _ = decode_block(parsed.codeword, parsed.planes, height, width, parsed.orient, parsed.style, lengths)
    return values


def check_block_words(words, values, orient=None, style=None, fmt=None, seq=None, negative_zero_ok=True):
    """Assert that one block's output words decode to exactly these samples.

    The check the top-level tests make on every block they send: the word
    format, the record's schedule, the descriptor fields when given, then
    the samples rebuilt by the model's decoder. Returns the ParsedBlock.
    """
    values = np.asarray(values, dtype=np.int64)
    parsed = parse_block_words(words)
    check_record(parsed)
    if parsed.rtype != tm.REC_BLOCK:
        raise AssertionError(f"a marker record where a block was expected (cause {parsed.cause})")
    for name, want, got in (
        ("orient", orient, parsed.orient),
        ("style", style, parsed.style),
        ("fmt", fmt, parsed.fmt),
        ("seq", seq, parsed.seq),
    ):
        if want is not None and want != got:
            raise AssertionError(f"record {name} {got}, expected {want}")
    expected_planes = int(np.bitwise_or.reduce(np.abs(values).reshape(-1))).bit_length()
    if parsed.planes != expected_planes:
        raise AssertionError(f"record planes {parsed.planes}, the samples need {expected_planes}")
    height, width = values.shape
    rebuilt = decode_parsed(parsed, height, width)
    if not np.array_equal(rebuilt, values):
        bad = np.argwhere(rebuilt != values)
        r, c = bad[0]
        raise AssertionError(
            f"{len(bad)} samples differ after decoding; first at ({r}, {c}): {rebuilt[r, c]} != {values[r, c]}"
        )
    return parsed


def check_result(result, values):
    """check_block_words on a model BlockResult, plus the decisions per pass."""
    parsed = check_block_words(result.words, values, result.desc.orient, result.desc.style, result.desc.fmt, result.seq)
    lengths = [entry.length for entry in parsed.pass_words]
    if lengths:
        height, width = np.asarray(values).shape
        _, decisions = decode_block(parsed.codeword, parsed.planes, height, width, parsed.orient, parsed.style, lengths)
        for p, decoded in zip(result.passes, decisions):
            if list(p["symbols"]) != decoded:
                raise AssertionError(f"pass {p['k']}: decoded decisions differ from the coded ones")
    return parsed
