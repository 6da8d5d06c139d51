"""pytest wrapper of the parameter-set tests: top-level builds at MAX_TILE and
LEVELS_MAX other than the defaults, one pytest test per cocotb testcase, build
and tile, each run from a random initial state with a seed of its own.
"""

import zlib
from dataclasses import dataclass

import pytest

from arbor_dwt.model.dwt_model import Params, TileConfig, is_legal
from common import sim

TOPLEVEL = "arbor_dwt"
TEST_MODULE = "arbor_dwt.top.param_tests"


@dataclass(frozen=True)
class Build:
    pix_w: int
    max_tile: int
    levels_max: int

    @property
    def name(self):
        return f"pix{self.pix_w}_tile{self.max_tile}_lvl{self.levels_max}"

    @property
    def params(self):
        return Params(pix_w=self.pix_w, max_tile=self.max_tile, levels_max=self.levels_max)


# The smallest legal MAX_TILE with MAX_TILE >> LEVELS_MAX at its limit of 2; a
# single level; an odd input width at four levels; the largest tile and level
# count at the widest input.
BUILDS = [
    Build(8, 8, 2),
    Build(8, 16, 1),
    Build(10, 128, 4),
    Build(12, 256, 6),
]


@dataclass(frozen=True)
class Tile:
    name: str
    width: int
    height: int
    levels: int
    mode: str
    signed: bool
    kind: str
    image_seed: int
    ready_prob: float = 1.0
    gap_prob: float = 0.0

    def plusargs(self):
        args = [
            f"+width={self.width}",
            f"+height={self.height}",
            f"+levels={self.levels}",
            f"+mode={self.mode}",
            f"+signed={int(self.signed)}",
            f"+kind={self.kind}",
            f"+image_seed={self.image_seed}",
        ]
        if self.ready_prob < 1.0:
            args.append(f"+ready_prob={self.ready_prob}")
        if self.gap_prob:
            args.append(f"+gap_prob={self.gap_prob}")
        return args

    def config(self):
        return TileConfig(
            self.width,
            self.height,
            self.levels,
            signed=self.signed,
            rct=self.mode == "rct",
            gray=self.mode == "gray",
        )


def tiles_of(build):
    """The tiles that matter at one build: the largest at LEVELS_MAX, the
    smallest, both non-square extremes (one under random backpressure)."""
    side, deepest = build.max_tile, build.levels_max
    # An 8-sample side takes at most two levels.
    shallow = min(deepest, 2)
    return [
        Tile("largest", side, side, deepest, "rct", False, "noise", 11),
        Tile("smallest", 8, 8, shallow, "gray", True, "noise", 12),
        Tile("narrow", 8, side, shallow, "bypass", True, "noise", 13),
        Tile("wide", side, 8, shallow, "rct", False, "noise", 14, ready_prob=0.4, gap_prob=0.2),
    ]


def run(build, testcase, plusargs=(), case_name=""):
    build_dir = sim.build(
        "top",
        TOPLEVEL,
        sim.design_sources(),
        parameters={"PIX_W": build.pix_w, "MAX_TILE": build.max_tile, "LEVELS_MAX": build.levels_max},
    )
    plusargs = [
        f"+pix_w={build.pix_w}",
        f"+max_tile={build.max_tile}",
        f"+levels_max={build.levels_max}",
        *plusargs,
    ]
    # A seed per run, derived from what the run is, for the random initial
    # state of every unreset flop and memory word.
    run_key = " ".join([testcase, build.name, case_name, *plusargs])
    seed = (zlib.crc32(run_key.encode()) & 0x7FFFFFFF) or 1
    plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    run_name = f"{testcase}.{build.name}.{case_name or 'run'}.{seed:08x}"
    sim.run(build_dir, TOPLEVEL, TEST_MODULE, testcase, seed=seed, plusargs=plusargs, run_name=run_name)


@pytest.mark.parametrize("build", BUILDS, ids=lambda build: build.name)
def test_param_register(build):
    run(build, "test_param_register")


TILE_RUNS = [(build, tile) for build in BUILDS for tile in tiles_of(build)]


@pytest.mark.parametrize(
    "build, tile",
    TILE_RUNS,
    ids=[f"{build.name}-{tile.name}_{tile.width}x{tile.height}_l{tile.levels}" for build, tile in TILE_RUNS],
)
def test_param_tile(build, tile):
    assert is_legal(tile.config(), build.params), f"bench: {tile} is not legal at {build.params}"
    run(build, "test_param_tile", tile.plusargs(), tile.name)


@pytest.mark.parametrize("build", BUILDS, ids=lambda build: build.name)
def test_param_sequence(build):
    run(build, "test_param_sequence")
