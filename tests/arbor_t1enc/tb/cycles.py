"""Cycle figures of every block against the specification's cycle model:
from the cycle the modeller takes the block token to the cycle the MQ coder
takes its OP_BLOCK_END, beside D + E and the bound

    D + E + PASS_OVH P + MQ_TERM_CYC T + X + BLOCK_OVH

with D, E, P, T and X from the model. The specification adds, for an odd
width, up to ceil(H/4) cycles per pass (the read-bound stripe ends of the
context modeller), and from the second block on the words of the previous
block's record beyond what the pipeline hides (at most 2 + PASS_MAX) when
that record was still going out as the token was taken. Both allowances
are printed apart from the model's bound, so a block that needs them shows.
"""

from collections import namedtuple

from arbor_t1enc.model import t1_model as tm

BlockCycles = namedtuple("BlockCycles", "label used decisions empty passes terminations extra bound odd record allowed")


def block_cycles(label, result, taken, ended, previous_record_end, mag_w):
    cyc = result.cycles
    desc = result.desc
    odd = ((desc.height + 3) // 4) * cyc.passes if desc.width % 2 else 0
    record = 2 + tm.pass_max(mag_w) if previous_record_end is not None and previous_record_end > taken else 0
    return BlockCycles(
        label,
        ended - taken,
        cyc.decisions,
        cyc.empty,
        cyc.passes,
        cyc.terminations,
        cyc.extra_byteouts,
        cyc.bound,
        odd,
        record,
        cyc.bound + odd + record,
    )


def describe(figure, checked=True):
    extras = []
    if figure.odd:
        extras.append(f"odd-width allowance {figure.odd}")
    if figure.record:
        extras.append(f"previous record {figure.record}")
    allowance = f" + {' + '.join(extras)} = {figure.allowed}" if extras else ""
    if not checked:
        verdict = "not checked (cw_ready not always high)"
    else:
        verdict = "within" if figure.used <= figure.allowed else "MISSED"
    plain = "" if figure.used <= figure.bound else f"; above the model's bound by {figure.used - figure.bound}"
    return (
        f"cycles {figure.label}: {figure.used} (token to OP_BLOCK_END); D {figure.decisions} + E {figure.empty} = "
        f"{figure.decisions + figure.empty}; P {figure.passes}, T {figure.terminations}, X {figure.extra}; "
        f"bound {figure.bound}{allowance}: {verdict}{plain}"
    )
