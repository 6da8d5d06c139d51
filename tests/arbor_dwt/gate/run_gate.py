#!/usr/bin/env python3
"""Gate-level checks of an arbor-dwt netlist from the layout flow, in Icarus
Verilog with the platform's standard-cell models (read where they lie) and
the project's model of the tile-memory macro:

  tile   one whole 64 x 64 RGB tile at three levels through the top-level
         cocotb test (tile_tests.test_case), every beat bit-exact against
         the reference model;
  reset  arbor_dwt_reset_tb.v: from X, reset held and released with the
         inputs idle, then APB reads of ID and VERSION; fails on any X or Z
         on a control output, on a read without pready or with pslverr, and
         on read data other than the specification's ID and VERSION.

Exit status 0 only when the check ran and passed; a missing file or tool, a
crash or a time-out fails.
"""

import argparse
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

GATE_DIR = Path(__file__).resolve().parent
TESTS = GATE_DIR.parents[1]
REPO = TESTS.parent
RTL = REPO / "rtl"
MACRO_MODEL = RTL / "common" / "asap7" / "fakeram7_2048x39.v"
RESET_BENCH = GATE_DIR / "arbor_dwt_reset_tb.v"
TOPLEVEL = "arbor_dwt"
# Pixel lanes (R, G, B) of pix_data.
LANES = 3

# A 64 x 64 three-level RGB tile of each input width (the case list): noise
# at 8 bits, the deepest LL band's worst-case growth at 12 bits.
TILE_CASE = {8: "sweep_64x64_l3", 12: "worst_l3_ll_pix12"}

# Icarus does not model the timing checks of the cell library ("ifnone with an
# edge-sensitive path"); the check is functional, so specify blocks are off.
IVERILOG_ARGS = ["-gno-specify"]
# The cell models carry `timescale 1ns/10ps; the netlist and the macro model
# have none and take this one.
TIMESCALE = ("1ns", "1ps")


def fail(message):
    print(f"gate: FAIL: {message}", file=sys.stderr)
    sys.exit(1)


def cell_models():
    """The platform's standard-cell Verilog: the RVT libraries and the empty
    physical-only cells (tap, fill, decap)."""
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        fail("FLOW_HOME is not set (the OpenROAD flow's folder)")
    stdcell = Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(stdcell.glob("*RVT*.v"))
    if not models:
        fail(f"no *RVT*.v cell models in {stdcell}")
    empty = stdcell / "empty.v"
    if not empty.exists():
        fail(f"missing {empty}")
    return [*models, empty]


def netlist_sources(netlist, pix_w):
    """The netlist, after checking that it is of PIX_W (Icarus only warns on
    a port of another width), the macro model and the cell models."""
    netlist = Path(netlist).resolve()
    if not netlist.exists():
        fail(f"netlist {netlist} does not exist (run the layout flow first)")
    declared = re.search(r"^\s*input\s+\[(\d+):0\]\s+pix_data\s*;", netlist.read_text(errors="replace"), re.MULTILINE)
    if declared is None:
        fail(f"{netlist.name}: no pix_data input port")
    if int(declared.group(1)) + 1 != LANES * pix_w:
        fail(f"{netlist.name}: pix_data is {int(declared.group(1)) + 1} bits, PIX_W={pix_w} needs {LANES * pix_w}")
    if not MACRO_MODEL.exists():
        fail(f"missing macro model {MACRO_MODEL}")
    return [netlist, MACRO_MODEL, *cell_models()]


def run_tile(args):
    sys.path.insert(0, str(TESTS))
    from cocotb_tools.runner import get_runner

    from cases import top_cases

    case_name = args.case or TILE_CASE.get(args.pix_w)
    if case_name is None:
        fail(f"no gate-level tile for PIX_W={args.pix_w}; name one with --case")
    case = top_cases.by_name(case_name)
    if case.pix_w != args.pix_w:
        fail(f"case {case_name} is for PIX_W={case.pix_w}, the netlist is PIX_W={args.pix_w}")
    build_dir = Path(args.build_dir).resolve() / f"tile_pix{args.pix_w}"
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = get_runner("icarus")
    started = time.monotonic()
    runner.build(
        sources=[str(path) for path in netlist_sources(args.netlist, args.pix_w)],
        hdl_toplevel=TOPLEVEL,
        build_args=IVERILOG_ARGS,
        build_dir=str(build_dir),
        timescale=TIMESCALE,
        always=True,
        log_file=str(build_dir / "build.log"),
    )
    results = build_dir / "results.xml"
    results.unlink(missing_ok=True)
    env = {"PYTHONPATH": os.pathsep.join([str(TESTS), os.environ.get("PYTHONPATH", "")])}
    try:
        runner.test(
            test_module="arbor_dwt.top.tile_tests",
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            testcase="test_case",
            seed=args.seed,
            plusargs=[f"+pix_w={args.pix_w}", f"+case={case_name}"],
            build_dir=str(build_dir),
            test_dir=str(build_dir),
            results_xml=str(results),
            extra_env=env,
            log_file=str(build_dir / "sim.log"),
        )
    except SystemExit:
        fail(f"tile {case_name} failed (see {build_dir / 'sim.log'})")
    if not results.exists():
        fail(f"simulator wrote no results (see {build_dir / 'sim.log'})")
    ran = 0
    for testcase in ET.parse(results).getroot().iter("testcase"):
        ran += 1
        for verdict in ("failure", "error", "skipped"):
            if testcase.find(verdict) is not None:
                fail(f"tile {case_name}: {verdict} (see {build_dir / 'sim.log'})")
    if ran != 1:
        fail(f"tile {case_name}: {ran} testcases ran, expected 1 (see {build_dir / 'sim.log'})")
    log = (build_dir / "sim.log").read_text(errors="replace")
    beats = re.findall(r"cycles .*", log)
    for line in beats:
        print(f"gate tile: {line.strip()}")
    print(
        f"gate tile: PASS: {case_name} ({case.width}x{case.height}, {case.levels} levels) bit-exact on "
        f"{Path(args.netlist).name}, PIX_W={args.pix_w}, in {time.monotonic() - started:.0f} s"
    )


def run_reset(args):
    build_dir = Path(args.build_dir).resolve() / f"reset_pix{args.pix_w}"
    build_dir.mkdir(parents=True, exist_ok=True)
    image = build_dir / "reset_tb.vvp"
    image.unlink(missing_ok=True)
    compile_cmd = [
        "iverilog",
        "-g2005",
        *IVERILOG_ARGS,
        "-o",
        str(image),
        "-s",
        "arbor_dwt_reset_tb",
        f"-I{RTL / 'arbor_dwt'}",
        f"-Parbor_dwt_reset_tb.PIX_W={args.pix_w}",
        str(RESET_BENCH),
        *[str(path) for path in netlist_sources(args.netlist, args.pix_w)],
    ]
    started = time.monotonic()
    try:
        built = subprocess.run(compile_cmd, capture_output=True, text=True, timeout=args.timeout)
    except FileNotFoundError:
        fail("iverilog not found")
    except subprocess.TimeoutExpired:
        fail(f"iverilog did not finish in {args.timeout} s")
    (build_dir / "build.log").write_text(built.stdout + built.stderr)
    if built.returncode != 0 or not image.exists():
        fail(f"iverilog failed (see {build_dir / 'build.log'})")
    try:
        ran = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        fail(f"reset bench did not finish in {args.timeout} s")
    output = ran.stdout + ran.stderr
    (build_dir / "sim.log").write_text(output)
    lines = [line for line in output.splitlines() if line.startswith("gate reset:")]
    for line in lines:
        print(line)
    verdicts = [line for line in lines if re.match(r"gate reset: (PASS|FAIL):", line)]
    if ran.returncode != 0:
        fail(f"vvp exited with {ran.returncode} (see {build_dir / 'sim.log'})")
    if len(verdicts) != 1:
        fail(f"reset bench gave no verdict (see {build_dir / 'sim.log'})")
    if not verdicts[0].startswith("gate reset: PASS:"):
        fail(f"reset check failed on {Path(args.netlist).name} (see {build_dir / 'sim.log'})")
    print(f"gate reset: done in {time.monotonic() - started:.0f} s")


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("check", choices=["tile", "reset"])
    parser.add_argument("--netlist", required=True, help="gate-level netlist of arbor_dwt")
    parser.add_argument("--pix-w", type=int, required=True, help="PIX_W the netlist was synthesized at")
    parser.add_argument("--build-dir", required=True, help="folder for the simulator's files")
    parser.add_argument("--case", help="case-list tile for the tile check (default: the 64x64 L3 RGB tile)")
    parser.add_argument("--seed", type=int, default=1, help="cocotb random seed")
    # The tile check's time limit is the bench's own watchdog (in clock
    # cycles); a wall-clock limit is the caller's (make pnr runs it under
    # timeout).
    parser.add_argument("--timeout", type=int, default=600, help="seconds before the reset check counts as failed")
    args = parser.parse_args()
    if args.check == "tile":
        run_tile(args)
    else:
        run_reset(args)


if __name__ == "__main__":
    main()
