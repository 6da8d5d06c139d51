"""Shared pieces of the arbor_t1enc unit benches: the MAG_W of the running
build, unit sources with their bound checkers, the pytest side of a unit's
listed testcases, and a valid/ready hold check. Clock, reset, watchdog and
the testcase-name rule are arbor-dwt's unit-bench helpers, reused.
"""

import os
import zlib
from pathlib import Path

import pytest
from cocotb.triggers import FallingEdge, RisingEdge

from arbor_dwt.unit.bench import CLOCK_NS, check_unique_suffixes, start_clock_and_reset, unit_test  # noqa: F401 (re-exported)
from common import sim

DEFAULT_MAG_W = 17
# ARBOR_FULL_SWEEP=1 runs more testcases at the narrowest and widest MAG_W.
FULL_SWEEP = os.environ.get("ARBOR_FULL_SWEEP") == "1"
UNIT_DIR = Path(__file__).resolve().parent
HS_CHECKER = "common/chk/arbor_hs_chk.sv"
RANDOM_INIT_PLUSARG = "+verilator+rand+reset+2"


def unit_mag_w():
    """MAG_W of the build the simulator runs, handed over by run_listed_case()."""
    return int(os.environ.get("ARBOR_MAG_W", DEFAULT_MAG_W))


def unit_sources(unit, with_checker=True, extra=()):
    """A unit's design file, its bound checker and the handshake checker."""
    sources = [sim.RTL / "arbor_t1enc" / f"arbor_t1enc_{unit}.v"]
    if with_checker:
        sources += [sim.RTL / HS_CHECKER, sim.RTL / "arbor_t1enc" / "chk" / f"arbor_t1enc_{unit}_chk.sv"]
    return sources + list(extra)


def run_listed_case(unit, toplevel, sources, cases, testcase, mag_w, init_seed=None):
    """Build the unit for MAG_W (once) and run one cocotb testcase of
    arbor_t1enc.unit.test_<unit>, from a random initial state of every
    unreset flop and memory word (seeded by the case, or by init_seed)."""
    build_dir = sim.build(f"t1_{unit}", toplevel, sources, {"MAG_W": mag_w})
    seed = 1 + cases.index(testcase)
    state_seed = init_seed if init_seed is not None else zlib.crc32(f"{testcase}{mag_w}".encode()) & 0x7FFFFFFF or 1
    sim.run(
        build_dir,
        toplevel,
        f"arbor_t1enc.unit.test_{unit}",
        testcase,
        seed=seed,
        plusargs=[RANDOM_INIT_PLUSARG, f"+verilator+seed+{state_seed}"],
        extra_env={"ARBOR_MAG_W": str(mag_w)},
        run_name=f"{testcase}.m{mag_w}.s{state_seed}",
    )


def pytest_entry(unit, toplevel, sources, cases, mag_ws=(DEFAULT_MAG_W,), only=None):
    """The pytest test of a unit: every listed cocotb testcase (or those in
    `only`) on every MAG_W, each a simulator run of its own."""
    check_unique_suffixes(cases)
    selected = [case for case in cases if only is None or case in only]

    @pytest.mark.parametrize("mag_w", mag_ws, ids=[f"mag{m}" for m in mag_ws])
    @pytest.mark.parametrize("testcase", selected)
    def entry(testcase, mag_w):
        run_listed_case(unit, toplevel, sources, cases, testcase, mag_w)

    entry.__name__ = f"test_{unit}"
    return entry


class HoldCheck:
    """The valid/ready rule on one stream, sampled once per cycle: once valid
    is high it stays high with the payload unchanged until the transfer."""

    def __init__(self, name, errors):
        self.name = name
        self.errors = errors
        self.stalled = None

    def sample(self, cycle, valid, ready, payload):
        if self.stalled is not None:
            if not valid:
                self.errors.append(f"cycle {cycle}: {self.name} valid dropped before the transfer")
            elif payload != self.stalled:
                self.errors.append(f"cycle {cycle}: {self.name} payload changed while stalled: {self.stalled} -> {payload}")
        self.stalled = payload if valid and not ready else None


class ItemSource:
    """A valid/ready source of a list of items (tuples of field values in the
    order of `fields`), with random idle cycles before an item: sample() at the
    falling edge, drive() just after the rising edge."""

    def __init__(self, dut, valid, fields, items, gap=0.0, rng=None):
        self.dut = dut
        self.valid = getattr(dut, valid)
        self.fields = [getattr(dut, name) for name in fields]
        self.items = items
        self.gap = gap
        self.rng = rng
        self.index = 0
        self.presenting = False

    @property
    def done(self):
        return self.index >= len(self.items)

    def sample(self, ready):
        """Returns the item that transfers at the coming edge, or None; True in
        `stalled` when one is presented and not taken."""
        if self.presenting and ready:
            item = self.items[self.index]
            self.index += 1
            self.presenting = False
            return item
        return None

    @property
    def stalled(self):
        return self.presenting

    def drive(self):
        if self.presenting:
            return
        if self.done or (self.gap and self.rng.random() < self.gap):
            self.valid.value = 0
            return
        for handle, value in zip(self.fields, self.items[self.index]):
            handle.value = value
        self.valid.value = 1
        self.presenting = True


async def reset_in_test(dut, idle_inputs, outputs_low):
    """rst_n low (asserted at a falling edge) for three edges with the inputs idle;
    the named outputs must read low before it is released at a falling edge."""
    dut.rst_n.value = 0
    for name, value in idle_inputs.items():
        getattr(dut, name).value = value
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    for name in outputs_low:
        assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
    dut.rst_n.value = 1
