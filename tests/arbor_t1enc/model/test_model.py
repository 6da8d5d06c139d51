"""Tests of the arbor_t1enc model: the specification's worked examples, round
trips through the model's own decoder, the record and load rules, the MQ
coder on long sequences, and an independent check against OpenJPEG.
"""

import numpy as np
import pytest

from arbor_dwt.model import dwt_model
from arbor_t1enc.model import t1_decode as td
from arbor_t1enc.model import t1_model as tm
from arbor_t1enc.model import tier2
from cases import t1enc_cases as cases


def _symbols(result):
    return [[(cx, bit) for _op, cx, bit in p["symbols"]] for p in result.passes]


def _roundtrip(values, orient=tm.ORIENT_LL, style=0, fmt=tm.FMT_SIGN_MAG, seq=0):
    values = np.asarray(values, dtype=np.int64)
    result = tm.code_block(values, orient, style, fmt, seq)
    td.check_result(result, values)
    return result


# ---------------------------------------------------------------------------
# Worked examples of the specification, byte for byte
# ---------------------------------------------------------------------------

EXAMPLE_2X2 = [[5, -3], [0, 1]]


def test_example_2x2_ll():
    result = _roundtrip(EXAMPLE_2X2, tm.ORIENT_LL)
    assert result.planes == 3
    assert [(p["ptype"], p["plane"]) for p in result.passes] == [
        (tm.PASS_CUP, 2),
        (tm.PASS_SPP, 1),
        (tm.PASS_MRP, 1),
        (tm.PASS_CUP, 1),
        (tm.PASS_SPP, 0),
        (tm.PASS_MRP, 0),
        (tm.PASS_CUP, 0),
    ]
    assert _symbols(result) == [
        [(0, 1), (9, 0), (3, 0), (5, 0), (1, 0)],
        [(3, 0), (5, 1), (12, 1), (3, 0)],
        [(15, 0)],
        [],
        [(3, 0), (3, 1), (10, 1)],
        [(16, 1), (15, 1)],
        [],
    ]
    assert result.codeword == bytes([0x04, 0xEA, 0x4F])
    assert result.lengths == [3] * 7
    words = result.words
    assert words[0] == tm.Word(0x004FEA04, 0, 3, 0)
    assert words[1] == tm.Word(0x10070300, 1, 0, 0)
    assert words[2] == tm.Word(0x00000003, 1, 0, 0)
    assert len(words) == 3 + 7 and words[-1].last == 1
    # P_6 .. P_0: length 3, pass index, type; only the last pass is terminated.
    ptypes = [0, 2, 1, 0, 2, 1, 0]
    for offset, k in enumerate(range(6, -1, -1)):
        want = 3 | k << 20 | ptypes[offset] << 26 | (1 << 29 if k == 6 else 0)
        assert words[3 + offset].data == want, f"P_{k}"


def test_example_2x2_hh():
    result = _roundtrip(EXAMPLE_2X2, tm.ORIENT_HH)
    assert _symbols(result) == [
        [(0, 1), (9, 0), (1, 0), (1, 0), (3, 0)],
        [(1, 0), (1, 1), (12, 1), (4, 0)],
        [(15, 0)],
        [],
        [(4, 0), (4, 1), (10, 1)],
        [(16, 1), (15, 1)],
        [],
    ]
    assert result.codeword == bytes([0x04, 0x6D, 0xD3])


EXAMPLE_1X4 = [[0], [0], [-2], [0]]
EXAMPLE_1X4_SYMBOLS = [
    [(17, 1), (18, 1), (18, 0), (9, 1), (3, 0)],
    [(3, 0), (3, 0)],
    [(14, 0)],
    [(0, 0)],
]


@pytest.mark.parametrize(
    "style, codeword, lengths",
    [
        (0, [0x07], [1, 1, 1, 1]),
        (tm.STYLE_SEGMARK, [0x07, 0x32], [2, 2, 2, 2]),
        (tm.STYLE_TERMALL, [0x07, 0xFF, 0x7F, 0x7F, 0xFF, 0x7F], [1, 3, 4, 6]),
    ],
    ids=["plain", "segmark", "termall"],
)
def test_example_1x4(style, codeword, lengths):
    result = _roundtrip(EXAMPLE_1X4, tm.ORIENT_LL, style)
    assert result.planes == 2
    symbols = [list(s) for s in EXAMPLE_1X4_SYMBOLS]
    if style & tm.STYLE_SEGMARK:
        for k in (0, 3):
            symbols[k] += [(18, 1), (18, 0), (18, 1), (18, 0)]
    assert _symbols(result) == symbols
    assert result.codeword == bytes(codeword)
    assert result.lengths == lengths


# ---------------------------------------------------------------------------
# Tables typed in from the standard
# ---------------------------------------------------------------------------


def test_qe_table_structure():
    assert len(tm.QE_TABLE) == 47
    assert [i for i, row in enumerate(tm.QE_TABLE) if row[3]] == [0, 6, 14]
    for qe, nmps, nlps, _switch in tm.QE_TABLE:
        assert 0 < qe < 0x8000 and 0 <= nmps < 47 and 0 <= nlps < 47
    # Three adaptation chains start at 0, 6 and 14 with Qe = 0x5601; 46 is the fixed uniform state.
    assert tm.QE[0] == tm.QE[6] == tm.QE[14] == tm.QE[46] == 0x5601
    assert tm.NMPS[46] == tm.NLPS[46] == 46


def test_context_tables_cover_every_neighbourhood():
    seen = {orient: set() for orient in cases.ORIENTS}
    for orient in cases.ORIENTS:
        for h in range(3):
            for v in range(3):
                for d in range(5):
                    cx = tm.zc_context(orient, h, v, d)
                    assert (cx == 0) == (h + v + d == 0)
                    seen[orient].add(cx)
        assert seen[orient] == set(range(9))
    # HL is LL with h and v exchanged; LH equals LL.
    for h in range(3):
        for v in range(3):
            for d in range(5):
                assert tm.zc_context(tm.ORIENT_HL, h, v, d) == tm.zc_context(tm.ORIENT_LL, v, h, d)
                assert tm.zc_context(tm.ORIENT_LH, h, v, d) == tm.zc_context(tm.ORIENT_LL, h, v, d)
    # Sign table: symmetric in sign with the xorbit flipped.
    for (hc, vc), (cx, xorbit) in tm.SC_TABLE.items():
        if (hc, vc) != (0, 0):
            assert tm.SC_TABLE[(-hc, -vc)] == (cx, 1 - xorbit)


# ---------------------------------------------------------------------------
# Round trips through the model's decoder
# ---------------------------------------------------------------------------

ROUND_TRIP_CASES = cases.size_cases() + cases.orient_cases() + cases.kind_cases() + cases.style_cases()


@pytest.mark.parametrize("case", ROUND_TRIP_CASES, ids=[c.name for c in ROUND_TRIP_CASES])
def test_round_trip(case):
    values = cases.make_values(case)
    result = _roundtrip(values, case.orient, case.style, case.fmt, seq=case.seed & 0xFF)
    if not values.any():
        assert result.planes == 0 and result.passes == [] and result.codeword == b""
    cyc = result.cycles
    print(
        f"{case.name}: planes {result.planes} passes {len(result.passes)} bytes {len(result.codeword)} "
        f"D+E {cyc.decisions + cyc.empty} bound {cyc.bound}"
    )


@pytest.mark.parametrize("orient", cases.ORIENTS, ids=[tm.ORIENT_NAMES[o] for o in cases.ORIENTS])
@pytest.mark.parametrize("size", cases.SIZES, ids=[f"{w}x{h}" for w, h in cases.SIZES])
def test_every_size_and_orientation(size, orient):
    width, height = size
    case = cases.BlockCase("grid", width, height, orient, 0, "random", 5, cases.SEED_BASE + 97 * width + height)
    _roundtrip(cases.make_values(case), orient)


def test_every_magnitude_bit_alone():
    """One sample of each single-bit magnitude 2^b, b = 0 .. MAG_W-1, both signs."""
    for bit in range(tm.MAG_W_DEFAULT):
        for sign in (1, -1):
            values = np.zeros((5, 3), dtype=np.int64)
            values[2, 1] = sign * (1 << bit)
            result = _roundtrip(values, tm.ORIENT_LH)
            assert result.planes == bit + 1
            assert len(result.passes) == 3 * (bit + 1) - 2


@pytest.mark.parametrize("case", cases.truncation_cases(), ids=[c.name for c in cases.truncation_cases()])
def test_truncation_lengths_decode_every_pass(case):
    """Each L_k (one byte more where it ends on 0xFF) decodes passes 0..k exactly."""
    values = cases.make_values(case)
    result = _roundtrip(values, case.orient, case.style)
    lengths = result.lengths
    assert lengths[-1] == len(result.codeword)
    for k, p in enumerate(result.passes):
        if p["terminated"]:
            assert p["extra"] == 0 and lengths[k] == p["n"], f"pass {k}: terminated length not exact"
        assert lengths[k] <= p["v"]
        cut = lengths[k]
        if cut and result.codeword[cut - 1] == 0xFF:
            cut += 1
        _, decisions = td.decode_block(
            result.codeword[:cut], result.planes, case.height, case.width, case.orient, case.style, lengths, k, cut
        )
        want = [list(q["symbols"]) for q in result.passes[: k + 1]]
        assert decisions == want, f"pass {k}: the prefix of {cut} bytes does not decode passes 0..{k}"


# ---------------------------------------------------------------------------
# Style flags
# ---------------------------------------------------------------------------

STYLE_PROBE = cases.BlockCase("probe", 16, 13, tm.ORIENT_HL, 0, "random", 10, 0xB10C)


def _probe(style):
    values = cases.make_values(STYLE_PROBE)
    return _roundtrip(values, STYLE_PROBE.orient, style)


def test_bypass_schedule():
    result = _probe(tm.STYLE_BYPASS)
    assert result.planes == 10
    for p in result.passes:
        k = p["k"]
        raw = k >= 10 and p["ptype"] != tm.PASS_CUP
        assert p["raw"] == raw
        assert all((op == tm.OP_RAW) == raw for op, _cx, _bit in p["symbols"])
        assert p["terminated"] == (k == 9 or (k > 9 and p["ptype"] != tm.PASS_SPP))
    plain = _probe(0)
    # The same samples are selected: each pass codes as many symbols raw as MQ coded.
    for bypass_pass, plain_pass in zip(result.passes, plain.passes):
        assert len(bypass_pass["symbols"]) == len(plain_pass["symbols"])


def test_segmark_symbols_end_every_cup():
    result = _probe(tm.STYLE_SEGMARK)
    for p in result.passes:
        tail = [(cx, bit) for _op, cx, bit in p["symbols"][-4:]]
        if p["ptype"] == tm.PASS_CUP:
            assert tail == [(18, 1), (18, 0), (18, 1), (18, 0)]
    assert sum(len(p["symbols"]) for p in result.passes) == sum(len(p["symbols"]) for p in _probe(0).passes) + 4 * (
        result.planes
    )


def test_termall_segments_decode_alone():
    """With TERMALL every pass is its own segment: each decodes from its own
    bytes with a new decoder (context states carried over, no RESET)."""
    result = _probe(tm.STYLE_TERMALL)
    assert all(p["terminated"] and p["extra"] == 0 for p in result.passes)
    contexts = list(tm.initial_context_states())
    start = 0
    for p in result.passes:
        segment = result.codeword[start : p["length"]]
        start = p["length"]
        assert segment[-1:] != b"\xff", f"pass {p['k']} ends with 0xFF"
        decoder = td.MQDecoder(segment, contexts)
        decoded = [decoder.decode(cx) for _op, cx, _bit in p["symbols"]]
        assert decoded == [bit for _op, _cx, bit in p["symbols"]], f"pass {p['k']}"


def test_vcausal_changes_contexts_only_across_stripes():
    plain = _probe(0)
    causal = _probe(tm.STYLE_VCAUSAL)
    assert _symbols(plain) != _symbols(causal)
    # A block of one stripe has no row below any stripe: VCAUSAL changes nothing.
    values = cases.make_values(cases.BlockCase("one_stripe", 16, 4, tm.ORIENT_LL, 0, "random", 6, 5))
    assert _roundtrip(values).codeword == _roundtrip(values, style=tm.STYLE_VCAUSAL).codeword


def test_reset_restores_contexts_after_every_pass():
    plain = _probe(0)
    reset = _probe(tm.STYLE_RESET)
    assert _symbols(reset) == _symbols(plain)
    assert reset.codeword != plain.codeword
    # With TERMALL as well, every MQ pass is a segment that decodes from the
    # initial context states alone; without RESET the later ones do not.
    for style, fresh_ok in ((tm.STYLE_TERMALL | tm.STYLE_RESET, True), (tm.STYLE_TERMALL, False)):
        result = _probe(style)
        start = 0
        decodes = []
        for p in result.passes:
            segment = result.codeword[start : p["length"]]
            start = p["length"]
            symbols = p["symbols"]
            decoded = td.decode_mq_sequence(segment, [cx for _op, cx, _bit in symbols])
            decodes.append(decoded == [bit for _op, _cx, bit in symbols])
        if fresh_ok:
            assert all(decodes)
        else:
            assert not all(decodes)


def test_pterm_is_refused():
    assert tm.descriptor_error(tm.Descriptor(4, 4, style=tm.STYLE_PTERM).word()) == "pterm"
    with pytest.raises(ValueError):
        tm.code_block(np.ones((2, 2), dtype=np.int64), style=tm.STYLE_PTERM)


# ---------------------------------------------------------------------------
# Records, load rules, formats
# ---------------------------------------------------------------------------


def test_all_zero_block_record():
    desc = tm.Descriptor(7, 3, tm.ORIENT_HH, tm.STYLE_SEGMARK | tm.STYLE_RESET, tm.FMT_TWOS)
    results, words = tm.expected_stream([desc], tm.block_beats(np.zeros((3, 7)), tm.FMT_TWOS))
    assert len(results) == 1 and results[0].planes == 0
    assert [tm.Word(*w) for w in words] == [
        tm.Word(0x10000000, 1, 0, 0),
        tm.Word(tm.ORIENT_HH << 20 | desc.style << 22 | 1 << 28, 1, 0, 1),
    ]
    assert [item.op for item in results[0].items] == [tm.OP_BLOCK_START, tm.OP_BLOCK_END]
    assert results[0].cycles.bound == tm.BLOCK_OVH


def test_marker_records_and_stream_resumes():
    """SHORT, LONG, RANGE and SHORT+RANGE discards, each followed by a good block."""
    mag_w = tm.MAG_W_DEFAULT
    good = np.array([[3, -1], [0, 2]], dtype=np.int64)
    good_beats = tm.block_beats(good)
    desc = tm.Descriptor(2, 2)
    twos = tm.Descriptor(2, 2, fmt=tm.FMT_TWOS)
    most_negative = 1 << mag_w  # -2^MAG_W in MAG_W + 1 bits
    streams = {
        "short": ([desc, desc], [tm.Beat(1, 0), tm.Beat(2, 1)] + good_beats, tm.CAUSE_SHORT),
        "long": ([desc, desc], [tm.Beat(1, 0)] * 5 + [tm.Beat(9, 1)] + good_beats, tm.CAUSE_LONG),
        "range": ([twos, desc], [tm.Beat(most_negative, 0)] + [tm.Beat(0, 0)] * 2 + [tm.Beat(0, 1)] + good_beats, tm.CAUSE_RANGE),
        "short_range": ([twos, desc], [tm.Beat(most_negative, 1)] + good_beats, tm.CAUSE_SHORT | tm.CAUSE_RANGE),
    }
    for name, (descs, beats, cause) in streams.items():
        tokens, consumed = tm.load_stream(descs, beats, mag_w)
        assert consumed == len(beats), name
        results, words = tm.expected_stream(descs, beats, mag_w)
        assert [r.cause for r in results] == [cause, 0], name
        blocks = td.split_records(words)
        marker = td.parse_block_words(blocks[0])
        td.check_record(marker)
        assert (marker.rtype, marker.seq, marker.cause, marker.length, len(blocks[0])) == (tm.REC_MARKER, 0, cause, 0, 2)
        assert [tm.Word(*w) for w in blocks[0]] == tm.marker_words(0, descs[0], cause)
        parsed = td.check_block_words(blocks[1], good, seq=1)
        assert parsed.rtype == tm.REC_BLOCK


def test_samples_wait_for_a_descriptor():
    beats = tm.block_beats(np.ones((2, 2), dtype=np.int64)) * 2
    tokens, consumed = tm.load_stream([tm.Descriptor(2, 2)], beats)
    assert len(tokens) == 1 and consumed == 4


def test_format_conversion():
    mag_w = tm.MAG_W_DEFAULT
    for value in (0, 1, -1, 5, -5, (1 << mag_w) - 1, -((1 << mag_w) - 1)):
        for fmt in (tm.FMT_SIGN_MAG, tm.FMT_TWOS):
            sign, mag, err = tm.convert_sample(tm.encode_sample(value, fmt, mag_w), fmt, mag_w)
            assert (sign, mag, err) == (int(value < 0), abs(value), False)
    assert tm.convert_sample(1 << mag_w, tm.FMT_TWOS, mag_w)[2] is True
    # Negative zero in sign-magnitude: stored, never coded.
    assert tm.convert_sample(tm.encode_sample(0, tm.FMT_SIGN_MAG, mag_w, negative_zero=True), 0, mag_w) == (1, 0, False)
    values = np.array([[0, 7], [-7, 0]], dtype=np.int64)
    beats = [tm.Beat(tm.encode_sample(0, 0, mag_w, negative_zero=True), 0)] + tm.block_beats(values)[1:]
    results, words = tm.expected_stream([tm.Descriptor(2, 2)], beats)
    assert results[0].codeword == tm.code_block(values).codeword
    td.check_block_words(words, values)
    # Two's complement input codes the same block as sign-magnitude (only R1's FORMAT differs).
    sm = tm.code_block(values, fmt=tm.FMT_SIGN_MAG)
    tc = tm.expected_stream([tm.Descriptor(2, 2, fmt=tm.FMT_TWOS)], tm.block_beats(values, tm.FMT_TWOS))[0][0]
    assert sm.codeword == tc.codeword and sm.words[1:] != tc.words[1:]


def test_descriptor_checks():
    assert tm.descriptor_error(tm.Descriptor(64, 64, 3, tm.STYLE_BUILT, 1).word()) is None
    assert tm.descriptor_error(tm.Descriptor(0, 4).word()) == "width"
    assert tm.descriptor_error(tm.Descriptor(65, 4).word()) == "width"
    assert tm.descriptor_error(tm.Descriptor(4, 0).word()) == "height"
    assert tm.descriptor_error(tm.Descriptor(4, 4).word() | 1 << 7) == "reserved"
    assert tm.descriptor_error(tm.Descriptor(4, 4).word() | 1 << 25) == "reserved"
    assert tm.descriptor_error(tm.Descriptor(4, 4).word(), pstrb=0x7) == "pstrb"
    desc = tm.Descriptor(37, 5, 2, 0x2D, 1)
    assert tm.Descriptor.from_word(desc.word()) == desc


def test_full_scale_mag_w_range():
    for mag_w in (tm.MAG_W_MIN, tm.MAG_W_DEFAULT, tm.MAG_W_MAX):
        full = (1 << mag_w) - 1
        values = np.array([[full, -full, 1], [0, -1, full >> 1]], dtype=np.int64)
        result = tm.code_block(values, mag_w=mag_w)
        assert result.planes == mag_w and len(result.passes) == tm.pass_max(mag_w)
        td.check_result(result, values)
    with pytest.raises(ValueError):
        tm.code_block(np.array([[1 << 17]]), mag_w=17)


# ---------------------------------------------------------------------------
# MQ coder and raw packer
# ---------------------------------------------------------------------------


@pytest.mark.parametrize("case", cases.MQ_CASES, ids=[c.name for c in cases.MQ_CASES])
def test_mq_long_sequences(case):
    seq = cases.mq_sequence(case)
    out = bytearray()
    enc = tm.MQEncoder(out.append)
    for cx, d in seq:
        enc.encode(cx, d)
    enc.flush()
    assert out[-1] != 0xFF
    for i in range(len(out) - 1):
        assert not (out[i] == 0xFF and out[i + 1] > 0x8F), f"marker-like pair at byte {i}"
    assert td.decode_mq_sequence(bytes(out), [cx for cx, _ in seq]) == [d for _, d in seq]
    stats = enc.stats
    print(f"{case.name}: {len(seq)} decisions, {len(out)} bytes, {stats}, Qe indices {len(enc.qe_seen)}")
    if case.mode == "uniform":
        assert stats["stuff"] > 0 and stats["carry"] > 0 and stats["carry_to_ff"] > 0
    if case.mode == "runs":
        assert stats["max_byteouts"] >= 2 and stats["carry"] > 0
    if case.mode == "mixed":
        assert stats["stuff"] > 0 and stats["carry"] > 0


def test_mq_cases_reach_every_qe_index():
    seen = set()
    for case in cases.MQ_CASES:
        enc = tm.MQEncoder(bytearray().append)
        for cx, d in cases.mq_sequence(case):
            enc.encode(cx, d)
        seen |= enc.qe_seen
    assert seen == set(range(47))


@pytest.mark.parametrize("case", cases.MQ_CASES, ids=[c.name for c in cases.MQ_CASES])
def test_mq_unit_item_stream(case):
    """The MQ unit on a stream of MQ and raw segments: pass lengths exact, each segment decodes."""
    items = cases.mq_item_stream(case)
    out = tm.mq_unit(items)
    words, blocks = tm.out_unit(out)
    block = blocks[0]
    codeword = block["codeword"]
    contexts = list(tm.initial_context_states())  # carried over the MQ segments of the block
    start = 0
    seg_items = []
    for item in items:
        if item.op in (tm.OP_MQ, tm.OP_RAW):
            seg_items.append(item)
        elif item.op == tm.OP_PASS_END:
            entry = block["passes"][item.info.k]
            assert entry.extra == 0 and entry.length == entry.n
            data = codeword[start : entry.length]
            if item.info.raw:
                reader = td.RawReader(data)
                decoded = [reader.bit() for _ in seg_items]
            else:
                decoder = td.MQDecoder(data, contexts)
                decoded = [decoder.decode(it.cx) for it in seg_items]
            assert decoded == [it.bit for it in seg_items], f"segment of pass {item.info.k}"
            assert data[-1:] != b"\xff"
            start = entry.length
            seg_items = []
    assert start == len(codeword)
    assert words[-1].last == 1


def test_mq_segments_keep_context_states():
    """Two terminated MQ segments: the second decodes only with the first one's final states."""
    case = cases.MQ_CASES[2]
    seq = cases.mq_sequence(case)[:4000]
    first, second = seq[:2000], seq[2000:]
    out = bytearray()
    enc = tm.MQEncoder(out.append)
    for cx, d in first:
        enc.encode(cx, d)
    enc.flush()
    split = len(out)
    enc.initenc()
    for cx, d in second:
        enc.encode(cx, d)
    enc.flush()
    contexts = list(tm.initial_context_states())
    dec = td.MQDecoder(bytes(out[:split]), contexts)
    assert [dec.decode(cx) for cx, _ in first] == [d for _, d in first]
    dec = td.MQDecoder(bytes(out[split:]), contexts)
    assert [dec.decode(cx) for cx, _ in second] == [d for _, d in second]


def test_empty_mq_segment_flush():
    out = bytearray()
    enc = tm.MQEncoder(out.append)
    enc.flush()
    assert bytes(out) == b"\xff\x7f"


@pytest.mark.parametrize(
    "bits, expect",
    [
        ([1] * 8, b""),  # one 0xFF, held, dropped at termination
        ([1] * 8 + [1], b"\xff\x55"),  # 0xFF, then 1 and the pad 010101 in 7 positions
        ([1] * 15, b"\xff\x7f"),  # 0xFF then a full 7-bit 0x7F
        ([1, 0, 1], b"\xaa"),  # 101 then pad 01010
        ([], b""),  # empty segment
    ],
)
def test_raw_packer(bits, expect):
    out = bytearray()
    packer = tm.RawPacker(out.append)
    for bit in bits:
        packer.put(bit)
    packer.terminate()
    assert bytes(out) == expect
    reader = td.RawReader(bytes(out))
    assert [reader.bit() for _ in bits] == bits


def test_raw_packer_random_runs():
    rng = np.random.default_rng(0xF00D)
    for trial in range(40):
        bits = [int(b) for b in (rng.random(int(rng.integers(1, 400))) < rng.choice([0.5, 0.97]))]
        out = bytearray()
        packer = tm.RawPacker(out.append)
        for bit in bits:
            packer.put(bit)
        packer.terminate()
        assert out[-1:] != b"\xff"
        for i in range(len(out) - 1):
            if out[i] == 0xFF:
                assert out[i + 1] < 0x80
        reader = td.RawReader(bytes(out))
        assert [reader.bit() for _ in bits] == bits, f"trial {trial}"


# ---------------------------------------------------------------------------
# Cycle model
# ---------------------------------------------------------------------------


def test_cycle_model_counts():
    for case in cases.size_cases():
        values = cases.make_values(case)
        result = _roundtrip(values, case.orient, case.style)
        cyc = result.cycles
        visits = len(result.passes) * ((case.height + 3) // 4) * case.width
        assert cyc.decisions == sum(1 for item in result.items if item.op in (tm.OP_MQ, tm.OP_RAW))
        assert cyc.terminations == sum(1 for item in result.items if item.op in (tm.OP_MQ_TERM, tm.OP_RAW_TERM))
        busy = visits - cyc.empty
        assert 0 <= busy <= min(visits, cyc.decisions)
        assert cyc.bound == (
            cyc.decisions + cyc.empty + tm.PASS_OVH * cyc.passes + tm.MQ_TERM_CYC * cyc.terminations
            + cyc.extra_byteouts + tm.BLOCK_OVH
        )
        print(f"{case.name}: D {cyc.decisions} E {cyc.empty} P {cyc.passes} T {cyc.terminations} X {cyc.extra_byteouts} bound {cyc.bound}")


# ---------------------------------------------------------------------------
# arbor-dwt subbands
# ---------------------------------------------------------------------------


def _code_tile(subband_sets, style):
    """Code every subband with the model, check each block, return CodedBlocks per component."""
    components = []
    for subbands in subband_sets:
        blocks = {}
        for (level, band), array in subbands.items():
            result = tm.code_block(array, orient=band, style=style)
            parsed = td.check_block_words(result.words, array, orient=band, style=style)
            blocks[(level, band)] = tier2.CodedBlock.from_parsed(parsed)
        components.append(blocks)
    return components


@pytest.mark.parametrize("case", cases.TILE_CASES, ids=[c.name for c in cases.TILE_CASES])
def test_dwt_subbands_round_trip(case):
    for subbands in cases.tile_subbands(case):
        assert len(subbands) == 3 * cases.TILE_LEVELS + 1
        for (level, band), array in subbands.items():
            _roundtrip(array, band, tm.STYLE_SEGMARK if level == 2 else 0)


# ---------------------------------------------------------------------------
# OpenJPEG: an independent decoder
# ---------------------------------------------------------------------------


def _openjpeg(stream, precision):
    try:
        return tier2.openjpeg_decode(stream, precision)
    except ImportError as error:  # a check that cannot run fails
        pytest.fail(f"OpenJPEG through Pillow is not available: {error}")


def _forward_2d_columns_first(lane, levels):
    """The 2-D forward transform in the standard's order (annex F: columns, then rows)."""
    current = np.asarray(lane, dtype=np.int64)
    subbands = {}
    for level in range(1, levels + 1):
        low, high = dwt_model.lift53_forward_1d(current, axis=0)
        ll, hl = dwt_model.lift53_forward_1d(low, axis=1)
        lh, hh = dwt_model.lift53_forward_1d(high, axis=1)
        subbands[(level, dwt_model.BAND_HL)] = hl
        subbands[(level, dwt_model.BAND_LH)] = lh
        subbands[(level, dwt_model.BAND_HH)] = hh
        current = ll
    subbands[(levels, dwt_model.BAND_LL)] = current
    return subbands


def _want_pixels(case):
    pixels = cases.tile_pixels(case)
    return pixels[:, :, 0] if case.gray else pixels


def _tile_stream(case, subband_sets, style=0):
    components = _code_tile(subband_sets, style)
    return tier2.codestream(components, cases.TILE, cases.TILE, cases.TILE_LEVELS, case.pix_w, case.rct, style)


@pytest.mark.parametrize("case", cases.TILE_CASES, ids=[c.name for c in cases.TILE_CASES])
def test_openjpeg_decodes_arbor_dwt_tile_to_input(case):
    """The end-to-end check: arbor-dwt's coefficients, this model, tier 2, OpenJPEG, the input image."""
    stream = _tile_stream(case, cases.tile_subbands(case))
    decoded = _openjpeg(stream, case.pix_w)
    want = _want_pixels(case)
    bad = int(np.count_nonzero(decoded != want))
    assert bad == 0, f"{bad} of {want.size} samples differ from the input image"


@pytest.mark.parametrize("case", cases.TILE_CASES, ids=[c.name for c in cases.TILE_CASES])
def test_openjpeg_decodes_arbor_dwt_coefficients(case):
    """The same streams against the standard's inverse of arbor-dwt's own coefficients:
    OpenJPEG recovers exactly the coefficients this model coded."""
    subband_sets = cases.tile_subbands(case)
    decoded = _openjpeg(_tile_stream(case, subband_sets), case.pix_w)
    assert np.array_equal(decoded, tier2.standard_image(case, subband_sets, cases.TILE_LEVELS))


@pytest.mark.parametrize("style", [tm.STYLE_BYPASS | tm.STYLE_TERMALL, tm.STYLE_BUILT], ids=["bypass+termall", "all"])
def test_openjpeg_sparse_subbands(style):
    """All-zero blocks (not included), a single-sample block and empty raw
    segments (a band significant everywhere from its first plane, so its
    SPPs are empty): OpenJPEG recovers the coefficients."""
    case = cases.TILE_CASES[2]
    subbands = _forward_2d_columns_first(cases.tile_components(case)[0], cases.TILE_LEVELS)
    rng = np.random.default_rng(0x5BA55)
    for (level, band), array in subbands.items():
        if level == 1:
            array[:] = 0
        elif band == dwt_model.BAND_HH and level == 3:
            array[:] = 0
            array[3, 5] = -700
        elif band == dwt_model.BAND_HH:
            array[:] = rng.integers(512, 1024, size=array.shape) * rng.choice([-1, 1], size=array.shape)
    stream = _tile_stream(case, [subbands], style)
    decoded = _openjpeg(stream, case.pix_w)
    assert np.array_equal(decoded, tier2.standard_image(case, [subbands], cases.TILE_LEVELS))
    hh2 = tm.code_block(subbands[(2, dwt_model.BAND_HH)], dwt_model.BAND_HH, style)
    empty_raw = [p for p in hh2.passes if p["raw"] and not p["symbols"]]
    assert empty_raw and all(p["terminated"] for p in empty_raw)


OPENJPEG_STYLES = cases.STYLE_SETS


@pytest.mark.parametrize("style", OPENJPEG_STYLES, ids=[cases.style_name(s) for s in OPENJPEG_STYLES])
def test_openjpeg_standard_order_tile(style):
    """Subbands of the standard's 2-D transform order, every style set: OpenJPEG gives the input exactly."""
    case = cases.TILE_CASES[0] if style != tm.STYLE_BUILT else cases.TILE_CASES[3]
    subband_sets = [_forward_2d_columns_first(lane, cases.TILE_LEVELS) for lane in cases.tile_components(case)]
    decoded = _openjpeg(_tile_stream(case, subband_sets, style), case.pix_w)
    assert np.array_equal(decoded, _want_pixels(case))


def test_openjpeg_detects_a_corrupted_codeword():
    """Negative control: one flipped codeword bit must change OpenJPEG's image."""
    case = cases.TILE_CASES[2]
    subband_sets = [_forward_2d_columns_first(lane, cases.TILE_LEVELS) for lane in cases.tile_components(case)]
    components = _code_tile(subband_sets, 0)
    key = (1, dwt_model.BAND_HH)
    block = components[0][key]
    broken = bytearray(block.codeword)
    broken[len(broken) // 2] ^= 0x10
    components[0][key] = tier2.CodedBlock(block.planes, bytes(broken), block.segments)
    stream = tier2.codestream(components, cases.TILE, cases.TILE, cases.TILE_LEVELS, case.pix_w, case.rct, 0)
    decoded = _openjpeg(stream, case.pix_w)
    assert not np.array_equal(decoded, _want_pixels(case))
