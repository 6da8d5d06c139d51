"""pytest wrapper of the ASAP7 build of the top level: the tile-memory wrapper
mapped to the fakeram7_2048x39 macro (ARBOR_ASAP7) and the project's model of
the macro, whose read data is unknown after a write or an idle cycle (random
under Verilator's --x-assign unique). The existing top-level cocotb tests run
on it: the cycle budget, one tile per component mode, the register reset
values and a reset in the passes, at PIX_W 8 and 12, each from a random
initial state with a seed of its own. The macro holds 2048 words, so the build
keeps MAX_TILE at its default of 64.
"""

import re
import zlib

import pytest

from arbor_dwt.top.test_top import MODULE_OF
from cases import top_cases
from common import sim

TOPLEVEL = "arbor_dwt"
MACRO_MODEL = sim.RTL / "common" / "asap7" / "fakeram7_2048x39.v"
ASAP7_DEFINES = ["-DARBOR_ASAP7"]
PIX_WIDTHS = (8, 12)
# One tile memory per component lane.
LANE_MEMORIES = 3

# Testcases of the top-level modules that take no case name, at both widths.
DIRECTED = [
    "test_cycle_budget",
    "test_registers_after_reset",
    "test_reset_in_passes",
]

# One tile per component mode (RCT, bypass, grayscale, each unsigned and
# signed) at each width, from the case list.
MODE_CASES = [case for case in top_cases.MODE_CASES if case.pix_w in PIX_WIDTHS]


def asap7_build(pix_w):
    sources = [*sim.design_sources(), MACRO_MODEL]
    return sim.build("top_asap7", TOPLEVEL, sources, parameters={"PIX_W": pix_w}, extra_args=ASAP7_DEFINES)


def run_asap7(testcase, pix_w, plusargs=()):
    build_dir = asap7_build(pix_w)
    plusargs = [f"+pix_w={pix_w}", *plusargs]
    # The seed of the run and of its random initial state, from what the run is.
    seed = (zlib.crc32(" ".join(["asap7", testcase, *plusargs]).encode()) & 0x7FFFFFFF) or 1
    plusargs += [sim.RANDOM_INIT_PLUSARG, f"{sim.SEED_PLUSARG}{seed}"]
    sim.run(
        build_dir,
        TOPLEVEL,
        MODULE_OF[testcase],
        testcase,
        seed=seed,
        plusargs=plusargs,
        run_name=f"{testcase}.{seed:08x}",
    )


@pytest.mark.parametrize("pix_w", PIX_WIDTHS)
@pytest.mark.parametrize("testcase", DIRECTED)
def test_asap7_directed(testcase, pix_w):
    run_asap7(testcase, pix_w)


@pytest.mark.parametrize("case", MODE_CASES, ids=lambda case: case.name)
def test_asap7_mode(case):
    run_asap7("test_case", case.pix_w, [f"+case={case.name}"])


def test_asap7_wrapper_maps_to_macro():
    """The build really instantiates the macro model, once per lane memory:
    the Verilated model of both widths holds three instances of the
    wrapper's macro branch (a wrapper that kept its behavioral array would
    leave these tests meaningless)."""
    for pix_w in PIX_WIDTHS:
        build_dir = asap7_build(pix_w)
        generated = " ".join(path.read_text(errors="replace") for path in build_dir.glob("Vtop*.h"))
        # Hierarchical names of the instances, below the top level.
        paths = re.findall(r"(\w+?)__DOT__g_macro__DOT__u_macro__DOT__", generated)
        instances = {path.split(f"{TOPLEVEL}__DOT__", 1)[-1] for path in paths}
        assert len(instances) == LANE_MEMORIES, (
            f"PIX_W={pix_w}: {len(instances)} macro instances in the Verilated model, expected "
            f"{LANE_MEMORIES} ({build_dir})"
        )
