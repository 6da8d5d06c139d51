"""pytest wrapper of arbor_t1enc's top-level cocotb tests: one pytest test per
cocotb testcase and plusarg set, each run in its own simulator process on
the Verilator build of its MAG_W, every run from a random initial state of
the unreset flops and memories chosen by a seed of its own (and a few runs
again at fixed initial-state seeds). ARBOR_FULL_SWEEP=1 adds the widest and
narrowest MAG_W builds.
"""

import os
import zlib

import pytest

from arbor_t1enc.top.common import GROUPS
from cases import t1enc_cases as cases
from common import sim

TOPLEVEL = "arbor_t1enc"
DEFAULT_MAG_W = 17

TEST_MODULES = {
    "arbor_t1enc.top.block_tests": ["test_group", "test_cycle_target"],
    "arbor_t1enc.top.flow_tests": [
        "test_back_to_back",
        "test_backpressure_long",
        "test_backpressure_random",
        "test_no_descriptor_wait",
        "test_no_input_to_output_path",
    ],
    "arbor_t1enc.top.error_tests": [
        "test_sample_errors",
        "test_descriptor_errors",
        "test_apb_errors",
    ],
    "arbor_t1enc.top.register_tests": [
        "test_registers_after_reset",
        "test_status_and_irq",
    ],
    "arbor_t1enc.top.reset_tests": ["test_reset_in_operation"],
    "arbor_t1enc.top.tile_tests": ["test_tile_openjpeg"],
}
MODULE_OF = {testcase: module for module, testcases in TEST_MODULES.items() for testcase in testcases}

DIRECTED = [
    "test_cycle_target",
    "test_back_to_back",
    "test_backpressure_long",
    "test_backpressure_random",
    "test_no_descriptor_wait",
    "test_no_input_to_output_path",
    "test_sample_errors",
    "test_descriptor_errors",
    "test_apb_errors",
    "test_registers_after_reset",
    "test_status_and_irq",
]
RESET_PHASES = ["load", "code", "record", "queue"]
# Tiles of arbor-dwt's model coded end to end: (tile case, code-block style).
TILES = [("rct_noise_p8", 0), ("gray_noise_p12", cases.STYLE_ALL), ("gray_checker_p8", cases.STYLE_SETS[6])]

# Runs repeated at fixed initial-state seeds, beside the seed every run draws.
RANDOM_INIT = [
    ("test_registers_after_reset", ()),
    ("test_reset_in_operation", ("+phase=code",)),
    ("test_group", ("+group=trunc",)),
]
RANDOM_INIT_SEEDS = (1, 2)
RANDOM_INIT_PLUSARG = "+verilator+rand+reset+2"
SEED_PLUSARG = "+verilator+seed+"

FULL_SWEEP = os.environ.get("ARBOR_FULL_SWEEP") == "1"
SWEEP_MAG_W = [8, 18] if FULL_SWEEP else []


def run(testcase, mag_w=DEFAULT_MAG_W, plusargs=(), init_seed=None):
    """One run; its initial state is random, from init_seed or from the run's own seed."""
    build_dir = sim.build("t1_top", TOPLEVEL, sim.design_sources(block="arbor_t1enc"), parameters={"MAG_W": mag_w})
    plusargs = [f"+mag_w={mag_w}", *plusargs]
    run_key = " ".join([testcase, *plusargs])
    seed = zlib.crc32(run_key.encode()) & 0x7FFFFFFF
    state_seed = init_seed if init_seed is not None else (seed or 1)
    run_name = f"{testcase}.{seed:08x}.s{state_seed}"
    plusargs += [RANDOM_INIT_PLUSARG, f"{SEED_PLUSARG}{state_seed}"]
    sim.run(build_dir, TOPLEVEL, MODULE_OF[testcase], testcase, seed=seed, plusargs=plusargs, run_name=run_name)


@pytest.mark.parametrize("group", GROUPS)
def test_group(group):
    run("test_group", plusargs=[f"+group={group}"])


@pytest.mark.parametrize("testcase", DIRECTED)
def test_directed(testcase):
    run(testcase)


@pytest.mark.parametrize("phase", RESET_PHASES)
def test_reset_in_operation(phase):
    run("test_reset_in_operation", plusargs=[f"+phase={phase}"])


@pytest.mark.parametrize("tile, style", TILES, ids=[f"{name}-{cases.style_name(style)}" for name, style in TILES])
def test_tile_openjpeg(tile, style):
    run("test_tile_openjpeg", plusargs=[f"+tile={tile}", f"+style={style}"])


@pytest.mark.parametrize("seed", RANDOM_INIT_SEEDS)
@pytest.mark.parametrize("testcase, plusargs", RANDOM_INIT, ids=[f"{name}{''.join(args)}" for name, args in RANDOM_INIT])
def test_random_initial_state(testcase, plusargs, seed):
    run(testcase, plusargs=plusargs, init_seed=seed)


if FULL_SWEEP:

    @pytest.mark.parametrize("mag_w", SWEEP_MAG_W)
    @pytest.mark.parametrize("group", ["full_scale", "kinds", "trunc"])
    def test_group_mag_w(group, mag_w):
        run("test_group", mag_w, [f"+group={group}"])
