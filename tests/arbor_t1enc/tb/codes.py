"""Port encodings of arbor_t1enc as its specification defines them: the item
stream between the modeller and the MQ coder, the MQ coder's output items,
the info words of both, the code-block memory address of a sample and the
output words. The model's named items are turned into port values here and
port values back into comparable tuples, so every bench compares in one form.
"""

from arbor_t1enc.model import t1_model as tm

# Item operations, modeller to MQ coder (ctx_mq_op).
OP_MQ = 0
OP_RAW = 1
OP_MQ_TERM = 2
OP_RAW_TERM = 3
OP_PASS_END = 4
OP_BLOCK_START = 5
OP_BLOCK_END = 6
OP_CODE = {
    tm.OP_MQ: OP_MQ,
    tm.OP_RAW: OP_RAW,
    tm.OP_MQ_TERM: OP_MQ_TERM,
    tm.OP_RAW_TERM: OP_RAW_TERM,
    tm.OP_PASS_END: OP_PASS_END,
    tm.OP_BLOCK_START: OP_BLOCK_START,
    tm.OP_BLOCK_END: OP_BLOCK_END,
}
OP_NAME = {code: name for name, code in OP_CODE.items()}

# Output item kinds, MQ coder to out (mq_out_kind).
KIND_BYTE = 0
KIND_PASS = 1
KIND_BLOCK_START = 2
KIND_BLOCK_END = 3
KIND_CODE = {tm.KIND_BYTE: KIND_BYTE, tm.KIND_PASS: KIND_PASS, tm.KIND_BLOCK_START: KIND_BLOCK_START, tm.KIND_BLOCK_END: KIND_BLOCK_END}
KIND_NAME = {code: name for name, code in KIND_CODE.items()}

# Defined bits of each info word; other bits are not compared.
PASS_INFO_MASK = 0x1F  # [1:0] type, [2] raw, [3] terminated, [4] reset
PASS_EXTRA_LSB = 8  # [10:8] EXTRA, added by the MQ coder
PASS_OUT_MASK = PASS_INFO_MASK | 0x7 << PASS_EXTRA_LSB
START_INFO_MASK = 0x1FF  # [1:0] orient, [7:2] style, [8] format
END_INFO_MASK = 0x0FFFFFFF  # [7:0] seq, [15:8] planes, [23:16] passes, [26:24] cause, [27] marker

SLOT_READ = 0
SLOT_WRITE = 1


def pass_info(info):
    return (info.ptype & 0x3) | int(info.raw) << 2 | int(info.terminated) << 3 | int(info.reset) << 4


def start_info(info):
    return (info.orient & 0x3) | (info.style & 0x3F) << 2 | (info.fmt & 0x1) << 8


def end_info(info):
    return (
        (info.seq & 0xFF)
        | (info.planes & 0xFF) << 8
        | (info.passes & 0xFF) << 16
        | (info.cause & 0x7) << 24
        | int(info.marker) << 27
    )


def item_signals(item):
    """(op, cx, bit, info) port values of a model Item."""
    op = OP_CODE[item.op]
    cx = item.cx if item.cx is not None else 0
    bit = item.bit if item.bit is not None else 0
    if item.op == tm.OP_PASS_END:
        info = pass_info(item.info)
    elif item.op == tm.OP_BLOCK_START:
        info = start_info(item.info)
    elif item.op == tm.OP_BLOCK_END:
        info = end_info(item.info)
    else:
        info = 0
    return op, cx, bit, info


def item_key(op, cx, bit, info):
    """The compared part of an item on ctx_mq_*: what the specification defines for its op."""
    if op == OP_MQ:
        return ("MQ", cx, bit)
    if op == OP_RAW:
        return ("RAW", bit)
    if op in (OP_MQ_TERM, OP_RAW_TERM):
        return (OP_NAME[op],)
    if op == OP_PASS_END:
        return ("PASS_END", info & PASS_INFO_MASK)
    if op == OP_BLOCK_START:
        return ("BLOCK_START", info & START_INFO_MASK)
    if op == OP_BLOCK_END:
        return ("BLOCK_END", info & END_INFO_MASK)
    return ("ILLEGAL_OP", op)


def model_item_key(item):
    return item_key(*item_signals(item))


def out_key(kind, byte, info):
    """The compared part of an item on mq_out_*."""
    if kind == KIND_BYTE:
        return ("BYTE", byte)
    if kind == KIND_PASS:
        return ("PASS", info & PASS_OUT_MASK)
    if kind == KIND_BLOCK_START:
        return ("BLOCK_START", info & START_INFO_MASK)
    if kind == KIND_BLOCK_END:
        return ("BLOCK_END", info & END_INFO_MASK)
    return ("ILLEGAL_KIND", kind)


def model_out_key(out_item):
    if out_item.kind == tm.KIND_BYTE:
        return ("BYTE", out_item.byte)
    if out_item.kind == tm.KIND_PASS:
        return ("PASS", pass_info(out_item.info) | out_item.extra << PASS_EXTRA_LSB)
    if out_item.kind == tm.KIND_BLOCK_START:
        return ("BLOCK_START", start_info(out_item.info))
    return ("BLOCK_END", end_info(out_item.info))


def out_item_signals(out_item):
    """(kind, byte, info) port values of a model OutItem (the MQ coder's output)."""
    if out_item.kind == tm.KIND_BYTE:
        return KIND_BYTE, out_item.byte, 0
    if out_item.kind == tm.KIND_PASS:
        return KIND_PASS, 0, pass_info(out_item.info) | out_item.extra << PASS_EXTRA_LSB
    if out_item.kind == tm.KIND_BLOCK_START:
        return KIND_BLOCK_START, 0, start_info(out_item.info)
    return KIND_BLOCK_END, 0, end_info(out_item.info)


def describe_key(key):
    name = key[0]
    if name == "PASS_END" or name == "PASS":
        info = key[1]
        extra = f" extra {info >> PASS_EXTRA_LSB & 7}" if name == "PASS" else ""
        return (
            f"{name}({tm.PASS_NAMES.get(info & 3, info & 3)} raw {info >> 2 & 1} term {info >> 3 & 1} "
            f"reset {info >> 4 & 1}{extra})"
        )
    if name == "BLOCK_END":
        info = key[1]
        return (
            f"BLOCK_END(seq {info & 0xFF} planes {info >> 8 & 0xFF} passes {info >> 16 & 0xFF} "
            f"cause {info >> 24 & 7} marker {info >> 27 & 1})"
        )
    if name == "BYTE":
        return f"BYTE({key[1]:#04x})"
    return "(" + ", ".join(str(part) for part in key) + ")"


# ---------------------------------------------------------------------------
# Code-block memory (the specification, section Code-block memory)
# ---------------------------------------------------------------------------


def cbm_location(buf, row, col):
    """(bank, address, half) of sample (row, col) of buffer buf."""
    return row & 3, (buf & 1) << 9 | (row >> 2) << 5 | (col >> 1), col & 1


def stored_sample(sign, mag, mag_w):
    """A stored sample {sign, magnitude}: MAG_W + 1 bits, the sign on top."""
    return (sign & 1) << mag_w | mag


def cbm_words(values_or_pairs, buf, mag_w, odd_half=None):
    """{(bank, address): word} the load writes for a block.

    values_or_pairs: (mags, signs) lists of lists. For odd W the odd half of
    a row's last word is zero, or odd_half(row) when given (a bench that
    fills it with something else to test masking).
    """
    mags, signs = values_or_pairs
    height, width = len(mags), len(mags[0])
    smp_w = mag_w + 1
    words = {}
    for row in range(height):
        for pair in range((width + 1) // 2):
            word = 0
            for half in range(2):
                col = 2 * pair + half
                if col < width:
                    word |= stored_sample(signs[row][col], mags[row][col], mag_w) << (smp_w * half)
                elif odd_half is not None:
                    word |= odd_half(row) << (smp_w * half)
            bank, addr, _ = cbm_location(buf, row, 2 * pair)
            words[(bank, addr)] = word
    return words


# ---------------------------------------------------------------------------
# Output words
# ---------------------------------------------------------------------------


def word_of(data, rec, nbytes, last):
    return tm.Word(int(data), int(rec), int(nbytes), int(last))


def describe_word(word):
    if word.rec:
        return f"rec {word.data:#010x}{' last' if word.last else ''}"
    return f"cw {word.data:#010x} bytes {word.nbytes}{' LAST?' if word.last else ''}"
