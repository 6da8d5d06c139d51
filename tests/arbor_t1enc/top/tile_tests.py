"""End-to-end cocotb test: arbor-dwt's model coefficients of a 64 x 64 tile at
three levels, every subband's block coded by arbor_t1enc (two's complement
samples, as arbor-dwt sends them), the RTL's words assembled by the
test-side tier-2 writer into a JPEG 2000 codestream and decoded by
OpenJPEG, which must give the standard inverse of those coefficients.
"""

import cocotb

from arbor_t1enc.model import tier2
from arbor_t1enc.model import t1_model as tm
from arbor_t1enc.tb.apb_regs import STICKY_BLOCK_DONE
from arbor_t1enc.top.common import block_cycles, start_env
from cases import t1enc_cases as cases


@cocotb.test()
async def test_tile_openjpeg(dut):
    """+tile=<tile case> +style=<code-block style>."""
    case = next(c for c in cases.TILE_CASES if c.name == cocotb.plusargs["tile"])
    style = int(cocotb.plusargs.get("style", 0))
    env = await start_env(dut, 10_000_000)
    subband_sets = cases.tile_subbands(case)
    blocks = []
    keys = []
    for component, subbands in enumerate(subband_sets):
        for (level, band), array in subbands.items():
            label = f"c{component} L{level} {tm.ORIENT_NAMES[band]}"
            blocks.append(env.block(array, band, style, tm.FMT_TWOS, label))
            keys.append((component, (level, band)))
    env.start_watchdog(block_cycles(blocks, 1.5))
    await env.run(blocks)
    env.report_cycles()
    await env.check_sticky(STICKY_BLOCK_DONE, case.name)
    await env.check_counts(len(blocks), 0, case.name)
    components = [{} for _ in subband_sets]
    for (component, key), expected in zip(keys, env.scoreboard.blocks):
        components[component][key] = tier2.CodedBlock.from_words(expected.received)
    stream = tier2.codestream(components, cases.TILE, cases.TILE, cases.TILE_LEVELS, case.pix_w, case.rct, style)
    try:
        decoded = tier2.openjpeg_decode(stream, case.pix_w)
    except ImportError as error:  # a check that cannot run fails
        raise AssertionError(f"OpenJPEG through Pillow is not available: {error}") from error
    want = tier2.standard_image(case, subband_sets, cases.TILE_LEVELS)
    bad = int((decoded != want).sum())
    env.log.info(f"{case.name}: {len(blocks)} blocks, codestream {len(stream)} bytes; OpenJPEG differs in {bad} samples")
    assert bad == 0, f"OpenJPEG's image of the RTL's codestream differs from the coefficients' inverse in {bad} samples"
