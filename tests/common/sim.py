"""Verilator builds and cocotb runs shared by every block's tests.

One build per (name, parameter set), made once under a file lock so that
parallel pytest workers share it; each run is one simulator process.
"""

import hashlib
import os
import subprocess
import xml.etree.ElementTree as ET
import zlib
from pathlib import Path

import cocotb
from cocotb_tools.runner import get_runner
from filelock import FileLock

REPO = Path(__file__).resolve().parents[2]
# ARBOR_RTL points the builds at another copy of the design (the mutants run).
RTL = Path(os.environ.get("ARBOR_RTL", REPO / "rtl"))
BUILD = Path(os.environ.get("ARBOR_BUILD", REPO / "build")) / "sim"

# Random initial state is compiled in everywhere; a run chooses it with
# RANDOM_INIT_PLUSARG and a seed (see run_random_init()).
RANDOM_INIT_PLUSARG = "+verilator+rand+reset+2"
SEED_PLUSARG = "+verilator+seed+"
VERILATOR_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "--timescale",
    "1ns/1ps",
]

# Coverage mode (ARBOR_COVERAGE=1): line and branch points of the RTL and
# the test plan's cover properties are compiled in, models are built in
# folders of their own, and every run writes its data file into its run
# folder. The cover properties bind to the top level only.
COVERAGE = os.environ.get("ARBOR_COVERAGE") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_FILE = "coverage.dat"
# Test-plan cover points per top level, compiled into its coverage builds.
COVER_POINTS = {"arbor_dwt": RTL / "arbor_dwt" / "chk" / "arbor_dwt_cover.sv"}


# A tool upgrade rebuilds every model too.
TOOL_VERSIONS = " ".join(
    [subprocess.run(["verilator", "--version"], capture_output=True, text=True, check=True).stdout.strip(), cocotb.__version__]
)


def read_filelist(name):
    """Paths of a file list under rtl/, one file per line relative to rtl/, '#' comments."""
    paths = []
    for line in (RTL / name).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            paths.append(RTL / line)
    return paths


def design_sources(with_checkers=True, block="arbor_dwt"):
    """The sources of a block's top level, from rtl/<block>/<block>.f and _chk.f."""
    sources = read_filelist(f"{block}/{block}.f")
    if with_checkers:
        sources += read_filelist(f"{block}/{block}_chk.f")
    return sources


def build(name, toplevel, sources, parameters=None, extra_args=(), includes=None):
    """Build (once) and return the build directory of one model.

    includes lists the include folders; by default every block folder of
    rtl/ that holds an include file (their names never collide).
    """
    if includes is None:
        includes = [folder for folder in sorted(RTL.iterdir()) if folder.is_dir() and any(folder.glob("*.vh"))]
    parameters = dict(parameters or {})
    tag = "_".join(f"{key}{value}" for key, value in sorted(parameters.items()))
    if COVERAGE:
        tag = f"{tag}_cov" if tag else "cov"
        extra_args = [*COVERAGE_ARGS, *extra_args]
        cover_points = COVER_POINTS.get(toplevel)
        if cover_points and cover_points not in [Path(path) for path in sources]:
            sources = [*sources, cover_points]
    build_dir = BUILD / (f"{name}_{tag}" if tag else name)
    build_dir.mkdir(parents=True, exist_ok=True)
    # The stamp records what the model was built from, so an edited source
    # or a changed option rebuilds it.
    digest = hashlib.sha256()
    for path in sources:
        digest.update(str(path).encode())
        digest.update(Path(path).read_bytes())
    for path in sorted(RTL.rglob("*.vh")):
        digest.update(path.read_bytes())
    digest.update(repr((toplevel, sorted(parameters.items()), VERILATOR_ARGS, list(extra_args), [str(path) for path in includes])).encode())
    digest.update(TOOL_VERSIONS.encode())
    with FileLock(str(build_dir) + ".lock"):
        stamp = build_dir / "built.stamp"
        if not stamp.exists() or stamp.read_text() != digest.hexdigest():
            runner = get_runner("verilator")
            runner.build(
                sources=[str(path) for path in sources],
                includes=[str(path) for path in includes],
                hdl_toplevel=toplevel,
                parameters=parameters,
                build_args=VERILATOR_ARGS + list(extra_args),
                build_dir=str(build_dir),
                always=True,
                log_file=str(build_dir / "build.log"),
            )
            stamp.write_text(digest.hexdigest())
    return build_dir


def run(build_dir, toplevel, test_module, testcase, seed=1, plusargs=(), extra_env=None, run_name=None):
    """Run one cocotb testcase; raise AssertionError unless it passed.

    run_name names the run folder; runs that differ only in plusargs or
    environment need distinct names to run in parallel.
    """
    test_dir = Path(build_dir) / "runs" / (run_name or f"{test_module}.{testcase}.{seed}")
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    if results.exists():
        results.unlink()
    coverage_data = test_dir / COVERAGE_FILE
    if COVERAGE:
        coverage_data.unlink(missing_ok=True)
        # Coverage counts what the tests reach after reset: a random state
        # before reset would reach branches no operation can, so coverage
        # runs start from zeros (the ordinary runs keep the random state).
        plusargs = [arg for arg in plusargs if not arg.startswith("+verilator+rand+reset+")]
        plusargs = [*plusargs, "+verilator+rand+reset+0", f"+verilator+coverage+file+{coverage_data}"]
    env = {"PYTHONPATH": os.pathsep.join([str(REPO / "tests"), os.environ.get("PYTHONPATH", "")])}
    env.update(extra_env or {})
    runner = get_runner("verilator")
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            testcase=testcase,
            seed=seed,
            plusargs=list(plusargs),
            build_dir=str(build_dir),
            test_dir=str(test_dir),
            results_xml=str(results),
            extra_env=env,
            log_file=str(test_dir / "sim.log"),
        )
    except SystemExit as stop:
        # cocotb's runner exits on a failed testcase; name the log instead.
        raise AssertionError(f"{testcase} failed (see {test_dir}/sim.log)") from stop
    if not results.exists():
        raise AssertionError(f"{testcase}: simulator produced no results (see {test_dir}/sim.log)")
    cases = ET.parse(results).getroot().iter("testcase")
    ran = 0
    for case in cases:
        ran += 1
        if case.find("failure") is not None or case.find("error") is not None:
            raise AssertionError(f"{testcase} failed (see {test_dir}/sim.log)")
        if case.find("skipped") is not None:
            raise AssertionError(f"{testcase} was skipped: a check that cannot run fails")
    if ran == 0:
        raise AssertionError(f"{testcase}: no testcase ran (see {test_dir}/sim.log)")
    if COVERAGE and not coverage_data.exists():
        raise AssertionError(f"{testcase}: simulator wrote no coverage data (see {test_dir}/sim.log)")


def run_random_init(build_dir, toplevel, test_module, testcase, plusargs=(), init_seed=None):
    """One run from a random initial state: seeded by init_seed or, by
    default, by the run's own seed. Runs of one testcase that differ in
    plusargs get their own folder and a seed derived from those plusargs."""
    plusargs = list(plusargs)
    if init_seed is not None:
        plusargs += [RANDOM_INIT_PLUSARG, f"{SEED_PLUSARG}{init_seed}"]
    run_key = " ".join([testcase, *plusargs])
    seed = zlib.crc32(run_key.encode()) & 0x7FFFFFFF
    run_name = f"{testcase}.{seed:08x}"
    if init_seed is None:
        # Verilator draws a seed of its own when given zero.
        plusargs += [RANDOM_INIT_PLUSARG, f"{SEED_PLUSARG}{seed or 1}"]
    run(build_dir, toplevel, test_module, testcase, seed=seed, plusargs=plusargs, run_name=run_name)
