"""pytest wrapper of arbor_idwt's top-level cocotb tests: one pytest test per
cocotb testcase and parameter set, each run in its own simulator process on
the Verilator build of its PIX_W (one build per PIX_W, with every bound
checker), every run from a random initial state of the unreset flops and
memories chosen by a seed of its own.
"""


import pytest

from cases import idwt_cases
from common import sim

TOPLEVEL = "arbor_idwt"
BUILD_NAME = "idwt_top"

# The cocotb module of every testcase.
TEST_MODULES = {
    "arbor_idwt.top.register_tests": [
        "test_registers_after_reset",
        "test_apb_errors",
        "test_counters_and_irq",
    ],
    "arbor_idwt.top.tile_tests": [
        "test_cases",
        "test_smallest_example",
        "test_backpressure_rows",
        "test_backpressure_random",
        "test_cycle_budget",
    ],
    "arbor_idwt.top.error_tests": [
        "test_duplicate",
        "test_tag_error",
        "test_lane_error",
        "test_short_tile",
        "test_long_tile",
        "test_incoming_marker",
        "test_error_priority",
    ],
    "arbor_idwt.top.abort_tests": [
        "test_abort_ignored",
        "test_abort_in_load",
        "test_abort_in_passes",
        "test_abort_on_load_done",
        "test_abort_after_last_read",
    ],
    "arbor_idwt.top.config_tests": [
        "test_update_back_to_back",
        "test_config_write_on_last_beat",
        "test_illegal_set_at_boundary",
        "test_illegal_set_at_start",
        "test_start_while_busy",
        "test_start_with_update",
        "test_enable_cleared",
        "test_update_as_pending_consumed",
    ],
    "arbor_idwt.top.reset_tests": [
        "test_reset_in_load",
        "test_reset_in_passes",
        "test_reset_in_discard_mark_bound",
    ],
}
MODULE_OF = {testcase: module for module, testcases in TEST_MODULES.items() for testcase in testcases}

# Every directed test on the 8-bit build.
DIRECTED_8 = [testcase for testcases in TEST_MODULES.values() for testcase in testcases if testcase != "test_cases"]

# The 12-bit build: registers, the cycle budget, backpressure, run-time
# changes and writes on the last beat, errors, aborts and reset in operation.
DIRECTED_12 = [
    "test_registers_after_reset",
    "test_smallest_example",
    "test_cycle_budget",
    "test_backpressure_random",
    "test_update_back_to_back",
    "test_config_write_on_last_beat",
    "test_duplicate",
    "test_long_tile",
    "test_incoming_marker",
    "test_abort_in_passes",
    "test_reset_in_passes",
]

# Runs repeated with fixed initial-state seeds, beside the seed every run
# derives for itself.
RANDOM_INIT = [
    ("test_registers_after_reset", 8, ()),
    ("test_cases", 8, ("+group=sweep_1",)),
]
RANDOM_INIT_SEEDS = (1, 2)


def build(pix_w):
    return sim.build(BUILD_NAME, TOPLEVEL, sim.design_sources(block="arbor_idwt"), parameters={"PIX_W": pix_w})


def run(testcase, pix_w, plusargs=(), init_seed=None):
    """One run; its initial state is random, from init_seed or, by default,
    from the run's own seed."""
    build_dir = build(pix_w)
    sim.run_random_init(build_dir, TOPLEVEL, MODULE_OF[testcase], testcase, [f"+pix_w={pix_w}", *plusargs], init_seed)


@pytest.mark.parametrize("testcase", DIRECTED_8)
def test_directed_pix8(testcase):
    run(testcase, 8)


@pytest.mark.parametrize("testcase", DIRECTED_12)
def test_directed_pix12(testcase):
    run(testcase, 12)


@pytest.mark.parametrize("group, cases", idwt_cases.groups(), ids=[name for name, _ in idwt_cases.groups()])
def test_cases(group, cases):
    run("test_cases", cases[0].pix_w, [f"+group={group}"])


@pytest.mark.parametrize("seed", RANDOM_INIT_SEEDS)
@pytest.mark.parametrize(
    "testcase, pix_w, plusargs",
    RANDOM_INIT,
    ids=[f"{name}{''.join(args)}" for name, _, args in RANDOM_INIT],
)
def test_random_initial_state(testcase, pix_w, plusargs, seed):
    run(testcase, pix_w, plusargs, init_seed=seed)
