#!/usr/bin/env python3
"""Sign-off check of one OpenROAD flow run of arbor-dwt on ASAP7.

Given the run's results folder (<work>/results/asap7/arbor_dwt/<variant>),
reads the logs and reports beside it and fails unless every net is routed
(global route without overflow, detailed route complete, the final database
fully routed), the detailed router ends with zero DRC violations, and the
worst setup slack and the worst hold slack, each at the slow corner (WC) and
at the fast corner (BC), on the final database with extracted parasitics are
not negative (6_signoff_corners.rpt, written by flow/signoff_sta.tcl). Prints
cells, area, utilisation, the four slacks with their worst paths, the worst
hold slack from the input ports other than the reset, to the output ports
and from the reset at each corner, and the clock. A missing file, a missing section, a check that timed
no path or a line that does not parse fails.
"""

import json
import math
import re
import sys
from pathlib import Path

# The requirement's clock: 400 MHz. The check fails on any other period, so
# a relaxed constraint cannot pass.
REQUIRED_PERIOD_PS = 2500.0

# Both checks at both corners are signed off: setup and hold at the slow
# corner (WC) and at the fast one (BC).
SIGNOFF_CHECKS = (("setup", "WC"), ("hold", "WC"), ("setup", "BC"), ("hold", "BC"))
# The port groups whose worst hold slack the report names at each corner:
# the inputs other than the reset, the outputs, the reset.
PORT_GROUPS = ("inputs", "outputs", "reset")


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing {path}")
    return path.read_text(errors="replace")


def one(pattern, text, where):
    match = re.search(pattern, text, re.MULTILINE | re.DOTALL)
    if not match:
        raise CheckError(f"{where}: no line matching {pattern!r}")
    return match


def metric(metrics, key, where):
    if key not in metrics:
        raise CheckError(f"{where}: no metric {key}")
    value = metrics[key]
    if not isinstance(value, (int, float)):
        raise CheckError(f"{where}: metric {key} is {value!r}, not a number")
    return value


def errors_in(log_text):
    return [line for line in log_text.splitlines() if line.startswith("[ERROR")]


def check_global_route(logs, failures):
    log_path = logs / "5_1_grt.log"
    text = read(log_path)
    failures += [f"{log_path.name}: {line}" for line in errors_in(text)]
    routed = int(one(r"^\[INFO GRT-0014\] Routed nets: (\d+)", text, log_path.name).group(1))
    totals = re.findall(r"^Total\s+\d+\s+\d+\s+[\d.]+%\s+(\d+)\s*/\s*(\d+)\s*/\s*(\d+)\s*$", text, re.MULTILINE)
    if not totals:
        raise CheckError(f"{log_path.name}: no congestion report total line")
    overflow = max(int(total[2]) for total in totals)
    if overflow:
        failures.append(f"global route: overflow {overflow}")
    if routed == 0:
        failures.append("global route: no net routed")
    return routed, overflow


def check_detailed_route(logs, reports, failures):
    log_path = logs / "5_2_route.log"
    text = read(log_path)
    failures += [f"{log_path.name}: {line}" for line in errors_in(text)]
    one(r"^\[INFO DRT-0198\] Complete detail routing\.", text, log_path.name)
    if "Design has unrouted nets" in text:
        failures.append("detailed route: the flow reports unrouted nets")
    counts = re.findall(r"^\[INFO DRT-0199\]\s+Number of violations = (\d+)\.", text, re.MULTILINE)
    if not counts:
        raise CheckError(f"{log_path.name}: no violation count of the detailed router")
    violations = int(counts[-1])
    metrics_path = logs / "5_2_route.json"
    metrics = json.loads(read(metrics_path))
    drc_errors = metric(metrics, "detailedroute__route__drc_errors", metrics_path.name)
    # The router writes its final violations here; empty when there are none.
    drc_report = read(reports / "5_route_drc.rpt")
    if drc_report.strip() and not violations:
        failures.append(f"detailed route: 5_route_drc.rpt lists violations: {drc_report.splitlines()[0]}")
    if violations or drc_errors:
        failures.append(
            f"detailed route: {violations} DRC violations after the last iteration "
            f"({drc_errors} in the metrics; see {reports / '5_route_drc.rpt'})"
        )
    return violations


def parse_signoff(reports, results, failures):
    report_path = reports / "6_signoff_corners.rpt"
    text = read(report_path)
    final_odb = results / "6_final.odb"
    if not final_odb.is_file():
        raise CheckError(f"missing {final_odb}")
    if report_path.stat().st_mtime < final_odb.stat().st_mtime:
        raise CheckError(f"{report_path.name} is older than {final_odb.name}: run the sign-off timing again")
    stage = one(r"^signoff stage (\S+)$", text, report_path.name).group(1)
    if stage != "6_final":
        raise CheckError(f"{report_path.name}: timing of {stage}, not of 6_final")
    one(r"^signoff parasitics extracted ", text, report_path.name)
    period = float(one(r"^signoff clock clk period ([\d.]+)$", text, report_path.name).group(1))
    if period != REQUIRED_PERIOD_PS:
        failures.append(f"clock: period {period:g} ps, the requirement is {REQUIRED_PERIOD_PS:g} ps")
    setup_check = one(r"^signoff check_setup begin\n(.*?)^signoff check_setup end$", text, report_path.name)
    if setup_check.group(1).strip():
        failures.append(f"constraints: check_setup reports {setup_check.group(1).strip()!r}")
    routed = one(r"^signoff routed ([01])$", text, report_path.name).group(1)
    if routed != "1":
        failures.append("final database: not every net is routed (design_is_routed)")
    checks = {}
    for check, corner in SIGNOFF_CHECKS:
        checks[(check, corner)] = slack_line(text, f"{check} {corner}", report_path.name, failures)
    ports = {}
    for corner in ("WC", "BC"):
        for group in PORT_GROUPS:
            ports[(corner, group)] = slack_line(text, f"hold {corner} {group}", report_path.name, failures)
    return period, checks, ports


def slack_line(text, label, where, failures):
    """The slack, startpoint and endpoint of one "signoff <label>" line, or
    None after recording the failure when the line is missing, repeated,
    reports no timed path or does not parse; a negative slack fails."""
    # "hold WC" must not take the lines of "hold WC inputs" and the like.
    lines = re.findall(rf"^signoff {re.escape(label)} ((?:slack|none)\b.*)$", text, re.MULTILINE)
    if len(lines) != 1:
        failures.append(f"{label}: {len(lines)} lines in {where}, not one")
        return None
    if lines[0].strip() == "none":
        failures.append(f"{label}: no timed path")
        return None
    match = re.fullmatch(r"slack (\S+) start (\S+) end (\S+)", lines[0].strip())
    if not match:
        failures.append(f"{label}: line does not parse: {lines[0]!r}")
        return None
    try:
        slack = float(match.group(1))
    except ValueError:
        slack = None
    if slack is None or not math.isfinite(slack):
        failures.append(f"{label}: slack {match.group(1)!r} is not a number")
        return None
    if slack < 0:
        failures.append(f"{label}: slack {slack:.2f} ps, {match.group(2)} -> {match.group(3)}")
    return slack, match.group(2), match.group(3)


def figures(logs):
    metrics_path = logs / "6_report.json"
    metrics = json.loads(read(metrics_path))
    return {
        "cells": metric(metrics, "finish__design__instance__count", metrics_path.name),
        "stdcells": metric(metrics, "finish__design__instance__count__stdcell", metrics_path.name),
        "macros": metric(metrics, "finish__design__instance__count__macros", metrics_path.name),
        "area": metric(metrics, "finish__design__instance__area", metrics_path.name),
        "utilization": metric(metrics, "finish__design__instance__utilization", metrics_path.name),
        "core_area": metric(metrics, "finish__design__core__area", metrics_path.name),
    }


def main():
    if len(sys.argv) != 2:
        print(f"usage: {sys.argv[0]} <flow work folder>/results/asap7/arbor_dwt/<variant>", file=sys.stderr)
        return 2
    results = Path(sys.argv[1]).resolve()
    try:
        work = results.parents[2].parent
        variant = results.relative_to(work / "results")
    except (IndexError, ValueError):
        print(f"check_pnr: FAIL: {results} is not <work>/results/<platform>/<design>/<variant>", file=sys.stderr)
        return 1
    logs, reports = work / "logs" / variant, work / "reports" / variant
    failures = []
    try:
        routed_nets, overflow = check_global_route(logs, failures)
        violations = check_detailed_route(logs, reports, failures)
        period, checks, ports = parse_signoff(reports, results, failures)
        design = figures(logs)
    except (CheckError, json.JSONDecodeError, OSError) as error:
        print(f"check_pnr: FAIL: {error}", file=sys.stderr)
        return 1
    print(f"check_pnr: {variant}")
    print(f"  clock           clk {period:g} ps ({1e6 / period:.0f} MHz)")
    print(
        f"  cells           {design['cells']:.0f} ({design['stdcells']:.0f} standard cells, "
        f"{design['macros']:.0f} macros)"
    )
    print(f"  area            {design['area']:.1f} um^2 of {design['core_area']:.1f} um^2 core")
    print(f"  utilisation     {100 * design['utilization']:.1f} %")
    print(f"  global route    {routed_nets} nets, overflow {overflow}")
    print(f"  detailed route  {violations} DRC violations")
    for (check, corner), figure in checks.items():
        if figure is None:
            print(f"  {check:5} at {corner}     no figure")
        else:
            slack, start, end = figure
            print(f"  {check:5} at {corner}     worst slack {slack:.2f} ps: {start} -> {end}")
    for (corner, group), figure in ports.items():
        if figure is None:
            print(f"  hold  at {corner} {group:7} no figure")
        else:
            slack, start, end = figure
            print(f"  hold  at {corner} {group:7} worst slack {slack:.2f} ps: {start} -> {end}")
    if failures:
        for failure in failures:
            print(f"check_pnr: FAIL: {failure}", file=sys.stderr)
        return 1
    print("check_pnr: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
