"""pytest wrapper of the top-level soak: one pytest test per seed of
cases/soak_cases.py, each run in its own simulator process on the Verilator
build of its PIX_W, from a random initial state. ARBOR_SOAK_SEEDS=N adds N
release seeds to the named ones.
"""

import pytest

from arbor_dwt.top.test_top import run
from cases import soak_cases


@pytest.mark.parametrize("case", soak_cases.cases(), ids=lambda case: case.name)
def test_soak(case):
    run("test_soak", case.pix_w, [f"+soak_case={case.name}"])
