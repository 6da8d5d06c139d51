"""Shared pieces of the arbor_idwt unit benches: the build parameter sets,
the widths of the running build, and the pytest side of a unit's listed
testcases. Clock, reset, watchdog, port
encodings and the run itself are arbor-dwt's unit-bench helpers, reused.
"""

import pytest

from arbor_dwt.model.dwt_model import from_twos, unpack_coef_data  # noqa: F401  (re-exported)
from arbor_dwt.unit.bench import (  # noqa: F401  (re-exported)
    CLOCK_NS,
    check_unique_suffixes,
    pack_signed,
    rtl_sources,
    run_unit_case,
    start_clock_and_reset,
    unit_test,
    unit_widths,
)
from arbor_idwt.model.idwt_model import IdwtParams

DEFAULT_PARAMETERS = {"PIX_W": 8, "MAX_TILE": 64, "LEVELS_MAX": 3}
WIDE_PARAMETERS = {"PIX_W": 12, "MAX_TILE": 64, "LEVELS_MAX": 3}
PARAMETER_SETS = [DEFAULT_PARAMETERS, WIDE_PARAMETERS]
PARAMETER_IDS = ["pix8", "pix12"]


def unit_params():
    """IdwtParams of the build the simulator runs (handed over by run_unit_case)."""
    widths = unit_widths()
    return IdwtParams(widths.pix_w, widths.max_tile, widths.levels_max)


def signal_value(handle, width):
    """A signal read as a width-bit two's-complement value."""
    return from_twos(int(handle.value), width)


def run_listed_case(unit, sources, cases, testcase, parameters):
    """The pytest side of one listed testcase of arbor_idwt_<unit>: the seed
    is its place in the list, the cocotb module arbor_idwt.unit.test_<unit>."""
    seed = 1 + cases.index(testcase)
    module = f"arbor_idwt.unit.test_{unit}"
    run_unit_case(f"idwt_{unit}", f"arbor_idwt_{unit}", sources, parameters, module, testcase, seed)


def pytest_entry(unit, sources, cases, parameter_sets=None, ids=None):
    """The pytest test of a unit: every listed cocotb testcase on every
    parameter set (default pix8 and pix12), each a run of its own."""
    check_unique_suffixes(cases)

    @pytest.mark.parametrize("parameters", parameter_sets or PARAMETER_SETS, ids=ids or PARAMETER_IDS)
    @pytest.mark.parametrize("testcase", cases)
    def entry(testcase, parameters):
        run_listed_case(unit, sources, cases, testcase, parameters)

    entry.__name__ = f"test_{unit}"
    return entry
