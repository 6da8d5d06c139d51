"""pytest wrapper of the top-level cocotb tests: one pytest test per cocotb
testcase and parameter set, each run in its own simulator process on the
Verilator build of its PIX_W; random initial state chosen by plusargs.
"""

import zlib

import pytest

from cases import top_cases
from tb import sim

TOPLEVEL = "arbor_dwt"
TEST_MODULE = "top.top_tests"

DIRECTED_8 = [
    "test_registers_after_reset",
    "test_update_back_to_back",
    "test_update_on_last_pixel",
    "test_shadow_write_on_last_pixel",
    "test_illegal_set_at_boundary",
    "test_illegal_set_at_start",
    "test_backpressure_rows",
    "test_backpressure_random",
    "test_cycle_budget",
    "test_short_tile",
    "test_long_tile",
    "test_abort_in_load",
    "test_abort_in_passes",
    "test_start_while_busy",
    "test_start_with_update",
    "test_apb_errors",
    "test_counters_and_irq",
    "test_reset_in_load",
    "test_reset_in_passes",
    "test_abort_on_load_done",
    "test_abort_after_last_read",
    "test_update_as_pending_consumed",
]

DIRECTED_12 = [
    "test_registers_after_reset",
    "test_update_back_to_back",
    "test_backpressure_random",
]

# Runs repeated from a random initial state of every unreset flop and memory.
RANDOM_INIT = [
    ("test_registers_after_reset", 8, ()),
    ("test_reset_in_passes", 8, ()),
    ("test_case", 8, ("+case=tile_8x8_l2",)),
    ("test_case", 8, ("+case=sweep_32x32_l3",)),
    ("test_case", 12, ("+case=mode_gray_signed_pix12",)),
]
RANDOM_INIT_SEEDS = (1, 2)


def run(testcase, pix_w, plusargs=()):
    build_dir = sim.build("top", TOPLEVEL, sim.design_sources(), parameters={"PIX_W": pix_w})
    plusargs = [f"+pix_w={pix_w}", *plusargs]
    # Runs of one testcase differ by plusargs: each gets its own folder and a
    # seed derived from them.
    run_key = " ".join([testcase, *plusargs])
    seed = zlib.crc32(run_key.encode()) & 0x7FFFFFFF
    run_name = f"{testcase}.{seed:08x}"
    sim.run(build_dir, TOPLEVEL, TEST_MODULE, testcase, seed=seed, plusargs=plusargs, run_name=run_name)


@pytest.mark.parametrize("testcase", DIRECTED_8)
def test_directed_pix8(testcase):
    run(testcase, 8)


@pytest.mark.parametrize("testcase", DIRECTED_12)
def test_directed_pix12(testcase):
    run(testcase, 12)


@pytest.mark.parametrize("case", top_cases.cases(), ids=lambda case: case.name)
def test_case(case):
    run("test_case", case.pix_w, [f"+case={case.name}"])


@pytest.mark.parametrize("seed", RANDOM_INIT_SEEDS)
@pytest.mark.parametrize(
    "testcase, pix_w, plusargs",
    RANDOM_INIT,
    ids=[f"{name}{''.join(args)}" for name, _, args in RANDOM_INIT],
)
def test_random_initial_state(testcase, pix_w, plusargs, seed):
    run(testcase, pix_w, [*plusargs, "+verilator+rand+reset+2", f"+verilator+seed+{seed}"])
