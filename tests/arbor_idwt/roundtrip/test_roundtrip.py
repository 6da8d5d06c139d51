"""pytest wrapper of the round-trip tests: one Verilator build per PIX_W of
the harness with arbor_dwt and arbor_idwt and both blocks' bound checkers,
one simulator process per testcase, each from a random initial state.
"""

import zlib
from pathlib import Path

import pytest

from common import sim

TOPLEVEL = "arbor_idwt_roundtrip_tb"
HARNESS = Path(__file__).resolve().parent / "arbor_idwt_roundtrip_tb.v"
TEST_MODULE = "arbor_idwt.roundtrip.roundtrip_tests"
TESTCASES = ["test_roundtrip_smallest_example", "test_roundtrip_modes", "test_roundtrip_backpressure", "test_roundtrip_sweep"]
RUNS = [(testcase, 8) for testcase in TESTCASES]


def sources():
    """Both blocks with their checkers (shared files once), then the harness."""
    paths = []
    for path in sim.design_sources(block="arbor_dwt") + sim.design_sources(block="arbor_idwt"):
        if path not in paths:
            paths.append(path)
    return [*paths, HARNESS]


@pytest.mark.parametrize("testcase, pix_w", RUNS, ids=[f"{name}-pix{pix_w}" for name, pix_w in RUNS])
def test_roundtrip(testcase, pix_w):
    build_dir = sim.build("idwt_roundtrip", TOPLEVEL, sources(), parameters={"PIX_W": pix_w})
    seed = zlib.crc32(f"{testcase} {pix_w}".encode()) & 0x7FFFFFFF
    plusargs = [f"+pix_w={pix_w}", "+verilator+rand+reset+2", f"+verilator+seed+{seed or 1}"]
    sim.run(build_dir, TOPLEVEL, TEST_MODULE, testcase, seed=seed, plusargs=plusargs, run_name=f"{testcase}.{seed:08x}")
