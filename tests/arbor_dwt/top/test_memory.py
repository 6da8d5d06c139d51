"""pytest wrapper of the tile-memory test between the passes
(memory_tests.py): one run per tile, on the default build, from a random
initial state chosen by the run's own seed."""

import pytest

from arbor_dwt.top.memory_tests import MEMORY_CASES
from common import sim

TOPLEVEL = "arbor_dwt"
PIX_W = 8


@pytest.mark.parametrize("mem_case", sorted(MEMORY_CASES))
def test_memory_between_passes(mem_case):
    build_dir = sim.build("top", TOPLEVEL, sim.design_sources(), parameters={"PIX_W": PIX_W})
    sim.run_random_init(
        build_dir,
        TOPLEVEL,
        "arbor_dwt.top.memory_tests",
        "test_memory_between_passes",
        [f"+pix_w={PIX_W}", f"+mem_case={mem_case}"],
    )
