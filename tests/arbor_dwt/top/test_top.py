"""pytest wrapper of the top-level cocotb tests: one pytest test per cocotb
testcase and parameter set, each run in its own simulator process on the
Verilator build of its PIX_W, every run from a random initial state of the
unreset flops and memories chosen by a seed of its own.
"""


import pytest

from cases import top_cases
from common import sim

TOPLEVEL = "arbor_dwt"

# The cocotb module of every testcase.
TEST_MODULES = {
    "arbor_dwt.top.register_tests": [
        "test_registers_after_reset",
        "test_version_release",
        "test_apb_errors",
        "test_counters_and_irq",
    ],
    "arbor_dwt.top.tile_tests": [
        "test_case",
        "test_spec_smallest_example",
        "test_backpressure_rows",
        "test_backpressure_random",
        "test_cycle_budget",
    ],
    "arbor_dwt.top.config_tests": [
        "test_update_back_to_back",
        "test_update_on_last_pixel",
        "test_shadow_write_on_last_pixel",
        "test_illegal_set_at_boundary",
        "test_illegal_set_at_start",
        "test_start_while_busy",
        "test_start_with_update",
        "test_update_as_pending_consumed",
    ],
    "arbor_dwt.top.error_tests": [
        "test_short_tile",
        "test_long_tile",
        "test_marker_abort_fifo_full",
        "test_marker_short_fifo_full",
    ],
    "arbor_dwt.top.abort_tests": [
        "test_abort_in_load",
        "test_abort_in_passes",
        "test_abort_on_load_done",
        "test_abort_after_last_read",
        "test_abort_on_last_column_read",
    ],
    "arbor_dwt.top.reset_tests": [
        "test_reset_in_load",
        "test_reset_in_passes",
        "test_reset_in_mark",
        "test_reset_in_discard",
        "test_reset_in_bound",
        "test_reset_in_drain",
    ],
    # Run by test_soak.py, one run per seed.
    "arbor_dwt.top.soak_tests": [
        "test_soak",
    ],
}
MODULE_OF = {testcase: module for module, testcases in TEST_MODULES.items() for testcase in testcases}

DIRECTED_8 = [
    "test_registers_after_reset",
    "test_version_release",
    "test_spec_smallest_example",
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
    "test_abort_on_last_column_read",
    "test_update_as_pending_consumed",
    "test_marker_abort_fifo_full",
    "test_marker_short_fifo_full",
    "test_reset_in_mark",
    "test_reset_in_discard",
    "test_reset_in_bound",
    "test_reset_in_drain",
]

# The 12-bit build: registers, the specification's smallest example, run-time
# changes and backpressure, bad input, reset in operation and configuration
# writes on a tile's last pixel.
DIRECTED_12 = [
    "test_registers_after_reset",
    "test_version_release",
    "test_spec_smallest_example",
    "test_update_back_to_back",
    "test_backpressure_random",
    "test_short_tile",
    "test_long_tile",
    "test_reset_in_load",
    "test_reset_in_passes",
    "test_reset_in_mark",
    "test_reset_in_discard",
    "test_reset_in_bound",
    "test_reset_in_drain",
    "test_update_on_last_pixel",
    "test_shadow_write_on_last_pixel",
]

# Runs repeated with fixed initial-state seeds, beside the seed every run
# derives for itself.
RANDOM_INIT = [
    ("test_registers_after_reset", 8, ()),
    ("test_reset_in_passes", 8, ()),
    ("test_case", 8, ("+case=tile_8x8_l2",)),
    ("test_case", 8, ("+case=sweep_32x32_l3",)),
    ("test_case", 12, ("+case=mode_gray_signed_pix12",)),
]
RANDOM_INIT_SEEDS = (1, 2)


def run(testcase, pix_w, plusargs=(), init_seed=None):
    """One run; its initial state is random, from init_seed or, by default,
    from the run's own seed."""
    build_dir = sim.build("top", TOPLEVEL, sim.design_sources(), parameters={"PIX_W": pix_w})
    sim.run_random_init(build_dir, TOPLEVEL, MODULE_OF[testcase], testcase, [f"+pix_w={pix_w}", *plusargs], init_seed)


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
    run(testcase, pix_w, plusargs, init_seed=seed)
