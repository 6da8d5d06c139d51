"""A short test-side tier-2 writer: one tile, coded blocks in, a JPEG 2000 codestream out.

JPEG 2000 Part 1 (ISO/IEC 15444-1), annex A (markers SOC, SIZ, COD, QCD,
SOT, SOD, EOC) and annex B (packets): one tile, reversible 5/3, one quality
layer, LRCP progression, default precincts (one per resolution), 64 x 64
code blocks so that every subband of a tile of at most 64 x 64 is one code
block. The coded blocks come from block records (the model's or the RTL's
words), so the same writer serves both.
"""

from dataclasses import dataclass

import numpy as np

from arbor_dwt.model import dwt_model
from arbor_t1enc.model import t1_decode as td
from arbor_t1enc.model import t1_model as tm

BAND_LL, BAND_HL, BAND_LH, BAND_HH = 0, 1, 2, 3
CBLK_EXP = 6  # 64 x 64 code blocks
GAIN_LOG2 = {BAND_LL: 0, BAND_HL: 1, BAND_LH: 1, BAND_HH: 2}


@dataclass(frozen=True)
class CodedBlock:
    """One code block's contribution: bit-planes, codeword and its segments.

    segments: [(passes, bytes)] in coding order; their bytes add up to the
    codeword. A block with zero planes is not included in the packet.
    """

    planes: int
    codeword: bytes
    segments: tuple

    @property
    def passes(self):
        return sum(count for count, _ in self.segments)

    @classmethod
    def from_parsed(cls, parsed):
        """Segments end at the terminated passes of the record (td.ParsedBlock)."""
        segments = []
        count = 0
        start = 0
        for entry in parsed.pass_words:
            count += 1
            if entry.terminated:
                segments.append((count, entry.length - start))
                start = entry.length
                count = 0
        if count:
            raise AssertionError("the record's last pass is not terminated")
        if start != len(parsed.codeword):
            raise AssertionError("segments do not add up to the codeword")
        return cls(parsed.planes, parsed.codeword, tuple(segments))

    @classmethod
    def from_words(cls, words):
        parsed = td.parse_block_words(words)
        td.check_record(parsed)
        return cls.from_parsed(parsed)


class _HeaderBits:
    """Packet-header bit writer: MSB first, a 0 bit stuffed after every 0xFF byte."""

    def __init__(self):
        self.out = bytearray()
        self.acc = 0
        self.nbits = 0
        self.capacity = 8

    def put(self, bit):
        self.acc = self.acc << 1 | (bit & 1)
        self.nbits += 1
        if self.nbits == self.capacity:
            self._emit()

    def put_bits(self, value, count):
        for shift in range(count - 1, -1, -1):
            self.put((value >> shift) & 1)

    def _emit(self):
        self.out.append(self.acc)
        self.capacity = 7 if self.acc == 0xFF else 8
        self.acc = 0
        self.nbits = 0

    def finish(self):
        if self.nbits:
            self.acc <<= self.capacity - self.nbits
            self._emit()
        if self.out and self.out[-1] == 0xFF:
            self.out.append(0x00)
        return bytes(self.out)


def _put_passes(bits, count):
    """Number of coding passes, table B.4."""
    if count == 1:
        bits.put_bits(0b0, 1)
    elif count == 2:
        bits.put_bits(0b10, 2)
    elif count <= 5:
        bits.put_bits(0b1100 | (count - 3), 4)
    elif count <= 36:
        bits.put_bits(0b111100000 | (count - 6), 9)
    elif count <= 164:
        bits.put_bits(0b1111111110000000 | (count - 37), 16)
    else:
        raise ValueError(f"{count} passes")


def _floor_log2(value):
    return value.bit_length() - 1


def packet(blocks, zero_planes):
    """One packet of the first (only) layer: header and body.

    blocks: one CodedBlock per subband of the resolution, in band order;
    zero_planes: Mb - planes for each. With one code block per precinct
    band, each tag tree is a single node: inclusion is one bit (value 0:
    included in layer 0), the zero bit-plane count a unary code.
    """
    bits = _HeaderBits()
    included = [block.planes > 0 for block in blocks]
    if not any(included):
        bits.put(0)
        return bits.finish()
    bits.put(1)
    body = bytearray()
    for block, zero, inc in zip(blocks, zero_planes, included):
        bits.put(1 if inc else 0)
        if not inc:
            continue
        if zero < 0:
            raise ValueError("more bit-planes than Mb")
        for _ in range(zero):
            bits.put(0)
        bits.put(1)
        _put_passes(bits, block.passes)
        # Lblock starts at 3; each segment's length takes Lblock + floor(log2(passes)) bits.
        lblock = 3
        for count, length in block.segments:
            lblock = max(lblock, length.bit_length() - _floor_log2(count))
        for _ in range(lblock - 3):
            bits.put(1)
        bits.put(0)
        for count, length in block.segments:
            bits.put_bits(length, lblock + _floor_log2(count))
        body += block.codeword
    return bits.finish() + bytes(body)


def _u8(value):
    return bytes([value & 0xFF])


def _u16(value):
    return value.to_bytes(2, "big")


def _u32(value):
    return value.to_bytes(4, "big")


def _marker(code, payload):
    return _u16(code) + _u16(len(payload) + 2) + payload


def band_order(levels):
    """(level, band) in the order of QCD and of the resolutions: LL, then HL LH HH from level L down."""
    order = [(levels, BAND_LL)]
    for level in range(levels, 0, -1):
        order += [(level, BAND_HL), (level, BAND_LH), (level, BAND_HH)]
    return order


def codestream(components, width, height, levels, precision, rct, style):
    """A codestream of one tile from coded blocks.

    components: one dict per component {(level, band): CodedBlock}; unsigned
    samples of `precision` bits (the decoder adds the DC level shift), RCT
    signalled when rct is set (three components). Exponents follow the
    reversible path: eps_b = RI + log2(gain_b), RI = precision (+1 with RCT
    for the chroma growth); the guard bits are the fewest that make
    Mb = G + eps_b - 1 cover every block's planes.
    """
    if rct and len(components) != 3:
        raise ValueError("RCT needs three components")
    if width > 1 << CBLK_EXP or height > 1 << CBLK_EXP:
        raise ValueError("one code block per subband needs a tile of at most 64 x 64")
    order = band_order(levels)
    ri = precision + (1 if rct else 0)
    eps = {key: ri + GAIN_LOG2[key[1]] for key in order}
    guard = 1
    for blocks in components:
        for key in order:
            guard = max(guard, blocks[key].planes - eps[key] + 1)
    if guard > 7:
        raise ValueError(f"{guard} guard bits needed")
    mb = {key: guard + eps[key] - 1 for key in order}

    count = len(components)
    siz = _u16(0) + _u32(width) + _u32(height) + _u32(0) + _u32(0)
    siz += _u32(width) + _u32(height) + _u32(0) + _u32(0) + _u16(count)
    for _ in range(count):
        siz += _u8(precision - 1) + _u8(1) + _u8(1)
    cod = _u8(0)  # Scod: default precincts, no SOP, no EPH
    cod += _u8(0) + _u16(1) + _u8(1 if rct else 0)  # LRCP, one layer, MCT
    cod += _u8(levels) + _u8(CBLK_EXP - 2) + _u8(CBLK_EXP - 2) + _u8(style) + _u8(1)  # 5/3 reversible
    qcd = _u8(guard << 5)  # no quantisation
    for key in order:
        qcd += _u8(eps[key] << 3)
    main = _u16(0xFF4F) + _marker(0xFF51, siz) + _marker(0xFF52, cod) + _marker(0xFF5C, qcd)

    data = bytearray()
    resolutions = [[order[0]]] + [order[1 + 3 * i : 4 + 3 * i] for i in range(levels)]
    for keys in resolutions:  # LRCP, one layer: resolution, then component
        for blocks in components:
            data += packet([blocks[key] for key in keys], [mb[key] - blocks[key].planes for key in keys])
    tile_length = 12 + 2 + len(data)
    sot = _u16(0) + _u32(tile_length) + _u8(0) + _u8(1)
    return main + _marker(0xFF90, sot) + _u16(0xFF93) + bytes(data) + _u16(0xFFD9)


def openjpeg_decode(stream, precision):
    """Decode a codestream with OpenJPEG through Pillow: samples as int64.

    Returns (height, width) for one component, (height, width, 3) for three.
    Pillow gives 8-bit components as they are and one component of up to 16
    bits left-aligned in 16 (mode I;16), which is undone here; three
    components above 8 bits it reduces to 8, so those are refused.
    """
    import io

    import numpy as np
    from PIL import Image

    image = Image.open(io.BytesIO(stream))
    image.load()
    samples = np.asarray(image).astype(np.int64)
    if image.mode in ("L", "RGB"):
        if precision != 8:
            raise ValueError(f"Pillow gave mode {image.mode} for {precision}-bit samples")
        return samples
    if image.mode == "I;16":
        shift = 16 - precision
        if np.any(samples & ((1 << shift) - 1)):
            raise AssertionError("I;16 samples are not left-aligned precision-bit values")
        return samples >> shift
    raise ValueError(f"Pillow mode {image.mode} is not handled")


def standard_inverse_2d(subbands, levels):
    """The standard's inverse (annex F: rows, then columns) of any subband set."""
    current = subbands[(levels, dwt_model.BAND_LL)]
    for level in range(levels, 0, -1):
        top = dwt_model.lift53_inverse_1d(current, subbands[(level, dwt_model.BAND_HL)], axis=1)
        bottom = dwt_model.lift53_inverse_1d(subbands[(level, dwt_model.BAND_LH)], subbands[(level, dwt_model.BAND_HH)], axis=1)
        current = dwt_model.lift53_inverse_1d(top, bottom, axis=0)
    return current


def standard_image(case, subband_sets, levels):
    """What a decoder following the standard makes of a tile case's subband sets at levels:
    the inverse transform, inverse RCT, DC level shift, clipped to the precision."""
    lanes = [standard_inverse_2d(subbands, levels) for subbands in subband_sets]
    if case.rct:
        lanes = list(dwt_model.rct_inverse(*lanes))
    top = (1 << case.pix_w) - 1
    want = np.stack([np.clip(lane + (1 << (case.pix_w - 1)), 0, top) for lane in lanes], axis=-1)
    return want[:, :, 0] if case.gray else want
