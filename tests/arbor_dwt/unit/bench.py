"""Shared pieces of the unit testbenches: clock, reset, cycle watchdog,
parameter passing between pytest and the simulator, derived widths, port
encodings, and the pytest side that builds a unit and runs one cocotb testcase.
"""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from arbor_dwt.model.dwt_model import Params, clog2, pack_pixel, to_twos
from common import sim

CLOCK_NS = 4
RESET_CYCLES = 4
# Every unit test is built with the default set and, where widths matter,
# with the widest pixel.
DEFAULT_PARAMETERS = {"PIX_W": 8, "MAX_TILE": 64, "LEVELS_MAX": 3}
WIDE_PARAMETERS = {"PIX_W": 12, "MAX_TILE": 64, "LEVELS_MAX": 3}


class Widths(Params):
    """Parameters of one build and the widths the model derives from them, plus
    the unit-port widths and pass-input bounds only the unit benches need."""

    @property
    def log2w_w(self):
        return clog2(self.log2_tile + 1)

    def level_input_bound(self, level):
        """Integer bound on the magnitude of a sample entering the column pass
        of `level`, its first pass: M_1 = 2^PIX_W - 1, M_(k+1) <= 2.25 M_k + 1.875."""
        bound = 2**self.pix_w - 1
        for _ in range(level - 1):
            bound = (18 * bound + 15) // 8
        return bound


# Typed from the specification on purpose (section Coefficient width), for
# independence from the model: the closed form and its table cross-check it.
def spec_coef_bound_and_width(pix_w, levels_max):
    bound = 9 ** (levels_max - 1) * (2 ** (pix_w + 2) + 2) // 4 ** (levels_max - 1) - 6
    return bound, bound.bit_length() + 1


SPEC_COEF_TABLE = {(8, 1): (1020, 11), (8, 3): (5188, 14), (12, 1): (16380, 15), (12, 3): (82948, 18), (12, 4): (186640, 19)}


def check_coef_width_against_spec():
    for (pix_w, levels_max), expected in SPEC_COEF_TABLE.items():
        assert spec_coef_bound_and_width(pix_w, levels_max) == expected, (pix_w, levels_max)
    for pix_w in range(8, 13):
        for levels_max in range(1, 7):
            widths = Widths(pix_w, 256, levels_max)
            derived = (widths.coef_bound, widths.coef_w)
            assert spec_coef_bound_and_width(pix_w, levels_max) == derived, (pix_w, levels_max)


check_coef_width_against_spec()


def unit_widths():
    """Widths of the build the simulator runs, handed over by run_unit_case()."""
    return Widths(
        int(os.environ["ARBOR_PIX_W"]),
        int(os.environ["ARBOR_MAX_TILE"]),
        int(os.environ["ARBOR_LEVELS_MAX"]),
    )


def pack_signed(values, width):
    """Signed values into width-bit two's-complement fields, field 0 lowest: the
    lanes of a coefficient port, or the two samples of a tile-memory word."""
    return pack_pixel([to_twos(int(value), width) for value in values], width)


def unit_test(max_cycles):
    """cocotb test with a cycle watchdog: the test fails after max_cycles clocks."""
    return cocotb.test(timeout_time=max_cycles * CLOCK_NS, timeout_unit="ns")


async def start_clock_and_reset(dut, idle_inputs):
    """Drive every input to its idle value, start the clock and pulse rst_n.

    Returns at a falling edge, one full cycle after reset release."""
    # Written at once, before the simulator's first evaluation: the random
    # initial state also covers clk and rst_n, and a random rising clk with
    # rst_n high at time 0 would let flops and checkers see a clock edge.
    dut.rst_n.value = Immediate(0)
    dut.clk.value = Immediate(0)
    for name, value in idle_inputs.items():
        getattr(dut, name).value = Immediate(value)
    await Timer(CLOCK_NS, unit="ns")
    Clock(dut.clk, CLOCK_NS, unit="ns").start()
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)


def check_unique_suffixes(names):
    """The runner selects a testcase by name suffix: no name may end another."""
    for name in names:
        for other in names:
            assert name == other or not other.endswith(name), (name, other)


def run_unit_case(build_name, toplevel, sources, parameters, test_module, testcase, seed):
    """Build the unit (once per parameter set) and run one cocotb testcase on it,
    with a random initial state of every unreset flop."""
    build_dir = sim.build(build_name, toplevel, sources, parameters)
    extra_env = {
        "ARBOR_PIX_W": str(parameters["PIX_W"]),
        "ARBOR_MAX_TILE": str(parameters["MAX_TILE"]),
        "ARBOR_LEVELS_MAX": str(parameters["LEVELS_MAX"]),
    }
    sim.run(
        build_dir,
        toplevel,
        test_module,
        testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=extra_env,
    )


def rtl_sources(*names):
    return [sim.RTL / name for name in names]
