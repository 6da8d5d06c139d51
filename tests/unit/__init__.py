"""Shared pieces of the unit testbenches: clock, reset, cycle watchdog,
parameter passing between pytest and the simulator, derived widths, and
the pytest side that builds a unit and runs one cocotb testcase.
"""

import os
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from tb import sim

CLOCK_NS = 4
RESET_CYCLES = 4
# Every unit test is built with the default set and, where widths matter,
# with the widest pixel.
DEFAULT_PARAMETERS = {"PIX_W": 8, "MAX_TILE": 64, "LEVELS_MAX": 3}
WIDE_PARAMETERS = {"PIX_W": 12, "MAX_TILE": 64, "LEVELS_MAX": 3}


def clog2(value):
    """Verilog $clog2: bits needed to count 0 .. value - 1."""
    return (value - 1).bit_length() if value > 1 else 0


@dataclass(frozen=True)
class Widths:
    """Parameters of one build and the widths the specification derives from them
    (section "Coefficient width" and the derived-width table)."""

    pix_w: int
    max_tile: int
    levels_max: int

    @property
    def log2_tile(self):
        return clog2(self.max_tile)

    @property
    def coef_bound(self):
        levels = self.levels_max
        return (9 ** (levels - 1)) * (2 ** (self.pix_w + 2) + 2) // (4 ** (levels - 1)) - 6

    @property
    def coef_w(self):
        return clog2(self.coef_bound + 1) + 1

    @property
    def word_w(self):
        return 2 * self.coef_w

    @property
    def level_w(self):
        return clog2(self.levels_max + 1)

    @property
    def pos_w(self):
        return self.log2_tile - 1

    @property
    def log2w_w(self):
        return clog2(self.log2_tile + 1)

    @property
    def mem_addr_w(self):
        return 2 * self.log2_tile - 1

    def level_input_bound(self, level):
        """Integer bound on the magnitude of a sample entering the row pass of
        `level`: M_1 = 2^PIX_W - 1, M_(k+1) <= 2.25 M_k + 1.875."""
        bound = 2**self.pix_w - 1
        for _ in range(level - 1):
            bound = (18 * bound + 15) // 8
        return bound


# The specification's COEF_BOUND and COEF_W table, against the closed form above.
SPEC_COEF_TABLE = {(8, 1): (1020, 11), (8, 3): (5188, 14), (12, 1): (16380, 15), (12, 3): (82948, 18), (12, 4): (186640, 19)}
for (pix_w, levels_max), (coef_bound, coef_w) in SPEC_COEF_TABLE.items():
    assert Widths(pix_w, 64, levels_max).coef_bound == coef_bound, (pix_w, levels_max)
    assert Widths(pix_w, 64, levels_max).coef_w == coef_w, (pix_w, levels_max)


def unit_widths():
    """Widths of the build the simulator runs, handed over by run_unit_case()."""
    return Widths(
        int(os.environ["ARBOR_PIX_W"]),
        int(os.environ["ARBOR_MAX_TILE"]),
        int(os.environ["ARBOR_LEVELS_MAX"]),
    )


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


def signed(value, width):
    """Two's-complement reading of a width-bit field."""
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def pack(values, width):
    """Pack signed or unsigned values into lanes of `width` bits, lane 0 lowest."""
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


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
