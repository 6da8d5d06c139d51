#!/usr/bin/env bash
# How the mutated lines of tests/arbor_dwt/mutants/mutants.tsv were drawn: list the
# candidate statement lines of every unit, shuffle them once with shuf from a
# fixed random source, and take the first lines of each unit and kind up to
# its quota. Prints the drawn lines; run on the tree the table was made from.
set -euo pipefail
cd "$(dirname "$0")/../../.."

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT

# One line per candidate: unit, kind, file:line, text. A candidate is a
# statement line of a unit (not a comment, a bare declaration, a block
# keyword or punctuation), unique in its file, outside the layout-only macro
# branch of the SRAM wrapper (never simulated). Net declarations with an
# initializer are continuous assignments and count as statements. The kind
# is datapath when the first signal on the line carries samples,
# coefficients, register contents or beat payload, else control.
python3 - >"$candidates" <<'PY'
import re
from pathlib import Path

UNITS = ["lift", "cfg", "regs", "ingest", "seq", "out", "sram_sp"]
# Datapath signals of each unit; a statement is classified by the first
# signal it names (its target, or its condition for an if).
DATAPATH = {
    "lift": r"lift_(even|odd|hprev)_q|lift_in_(even|odd)_prev|lift_(right|centre|psum|hfull|usum|lfull|hleft)_d"
    r"|lift_(phalf|odd|even)_s0|lift_(h|even)_s1|lift_(uquarter|h|even)_s2|lift_lo|lift_hi|seq_lift_data",
    "cfg": r"cfg_(enable|signed|rct|gray|levels|log2w|log2h)_s0|cfg_act_\w+|side_log2|position",
    "regs": r"regs_shd_\w+|regs_\w+_word|apb_prdata",
    "ingest": r"ing_(red|green|blue)_(s0|ext)|ing_lane[0-2]_s[12]|ing_green_s1|ing_luma\w*|ing_even[0-2]_q"
    r"|ing_mem_wdata|ing_shift_mask",
    "seq": r"seq_rd_data_s2|seq_lift_data|seq_wr_data|seq_wr_hi_data|seq_(lo|hi)_hold_q|seq_wbuf_data_q"
    r"|seq_wq_data_q|seq_mem_wdata",
    "out": r"out_(lo|hi)_masked|out_(first|second)_beat_(d|s0)|out_fifo_q|out_head|coef_(data|lanes|level|band|row|col|last|abort)",
    "sram_sp": r"sram_array|sram_rdata_q|mem_rdata",
}
DECLARATION = re.compile(r"^(input|output|inout|reg|wire|integer|genvar)\b")
CONSTANT = re.compile(r"^(localparam|parameter)\b")
BLOCK = re.compile(r"^(module|endmodule|function|endfunction|generate|endgenerate|always|begin|end|endcase|else|case|default:\s*begin|`)")
KEYWORDS = {"assign", "wire", "reg", "if", "else", "begin", "end", "case", "for", "default", "signed"}


def first_signal(code):
    bare = re.sub(r"\d+'[bdhBDH][0-9a-fA-FxzXZ_]+", " ", code)
    bare = re.sub(r"\[[^\]]*\]", " ", bare)
    names = [name for name in re.findall(r"[A-Za-z_]\w*", bare) if name not in KEYWORDS]
    # Upper-case names are constants and case labels, not signals.
    signals = [name for name in names if not name.isupper()]
    return names, (signals[0] if signals else None)


for unit in UNITS:
    path = Path("rtl/common/arbor_sram_sp.v") if unit == "sram_sp" else Path("rtl/arbor_dwt") / f"arbor_dwt_{unit}.v"
    text = path.read_text()
    in_macro = False  # the layout-only macro branch of the SRAM wrapper
    in_header = False  # the port list of the module header
    in_constant = False  # a localparam or parameter over several lines
    statement = None  # first signal of a statement that continues on the next line
    for number, line in enumerate(text.splitlines(), 1):
        code = line.strip()
        live = code.split("//")[0].rstrip()
        if code.startswith("module "):
            in_header = True
        if in_header:
            in_header = code != ");"
            continue
        if "MAP_TO_MACRO" in code:
            in_macro = True
        if ": g_model" in code:
            in_macro = False
            continue
        if in_macro or not live or code.startswith(("/*", "*")):
            continue
        if CONSTANT.match(code) or in_constant:
            in_constant = not live.endswith(";")
            continue
        names, first = first_signal(live)
        owner = statement or first
        opener = BLOCK.match(code) or re.match(r"^(if|for)\b|^end else|^\w+(, \w+)*:\s*begin", code)
        if statement is None and not opener and not live.endswith((";", "begin", "end")):
            statement = first
        elif statement is not None and live.endswith(";"):
            statement = None
        if DECLARATION.match(code) and "=" not in live:
            continue
        if (BLOCK.match(code) and not code.startswith("end else if")) or live in (");", ")"):
            continue
        if not names or text.count(code) != 1:
            continue
        kind = "datapath" if owner and re.fullmatch(DATAPATH[unit], owner) else "control"
        print(f"{unit}\t{kind}\t{path}:{number}\t{code}")
PY

# Lines per unit and kind, weighted by the size of each unit: 15 control
# and 15 datapath lines in all.
declare -A quota=(
    [lift.control]=1 [lift.datapath]=3
    [cfg.control]=2 [cfg.datapath]=1
    [regs.control]=2 [regs.datapath]=2
    [ingest.control]=3 [ingest.datapath]=3
    [seq.control]=4 [seq.datapath]=3
    [out.control]=2 [out.datapath]=2
    [sram_sp.control]=1 [sram_sp.datapath]=1
)

shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:arbor-dwt-mutants -nosalt </dev/zero 2>/dev/null) \
    "$candidates" | while IFS=$'\t' read -r unit kind where code; do
    key="$unit.$kind"
    if (( ${quota[$key]:-0} > 0 )); then
        quota[$key]=$(( quota[$key] - 1 ))
        printf '%s\t%s\t%s\t%s\n' "$unit" "$kind" "$where" "$code"
    fi
done
