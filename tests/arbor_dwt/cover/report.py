"""Coverage report of the arbor-dwt RTL: merges the data file of every
coverage-mode run with verilator_coverage, counts the line and branch points
of the design sources and the test-plan cover points, and exits non-zero
below the requirements' threshold or on missing, stale or unreadable data.
"""

import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from common import sim  # noqa: E402

# The requirements, section Verification and sign-off: 90 % of the RTL's
# lines and branches, and every cover point of the test plan hit.
THRESHOLD_PERCENT = 90.0
EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.txt"
REPORT_DIR = sim.BUILD.parent / "coverage"

DATA_HEADER = "# SystemC::Coverage-3"
DATA_RECORD = re.compile(r"^C '(.*)' (\d+)$")
# A cover property's label, on its own line or before the statement.
COVER_LABEL = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
KINDS = ("line", "branch")


class CoverageError(Exception):
    """The measurement cannot be made: a check that can't run fails."""


def coverage_runs():
    """Data file of every run folder of every coverage-mode build."""
    builds = sorted(path for path in sim.BUILD.glob("*_cov") if path.is_dir())
    if not builds:
        raise CoverageError(f"no coverage-mode build under {sim.BUILD} (run the suite with ARBOR_COVERAGE=1)")
    files = []
    missing = []
    for build_dir in builds:
        runs = sorted(path for path in (build_dir / "runs").glob("*") if path.is_dir())
        if not runs:
            raise CoverageError(f"coverage build {build_dir.name} has no runs")
        for run_dir in runs:
            data = run_dir / sim.COVERAGE_FILE
            if data.is_file() and data.stat().st_size > 0:
                files.append(data)
            else:
                missing.append(run_dir)
    if missing:
        listing = "\n  ".join(str(path) for path in missing)
        raise CoverageError(f"{len(missing)} run(s) without a coverage data file:\n  {listing}")
    return builds, files


def verilator_coverage(*arguments):
    command = ["verilator_coverage", *arguments]
    try:
        result = subprocess.run(command, capture_output=True, text=True)
    except FileNotFoundError as error:
        raise CoverageError("verilator_coverage is not on PATH") from error
    if result.returncode != 0:
        raise CoverageError(f"{' '.join(command[:3])} ... failed:\n{result.stdout}{result.stderr}")
    return result.stdout


def read_points(merged):
    """Records of a coverage data file as (fields, count); any other line fails."""
    lines = merged.read_text(encoding="utf-8", errors="strict").splitlines()
    if not lines or lines[0] != DATA_HEADER:
        raise CoverageError(f"{merged}: not a Verilator coverage file (header {lines[:1]})")
    records = []
    for number, line in enumerate(lines[1:], start=2):
        match = DATA_RECORD.match(line)
        if not match:
            raise CoverageError(f"{merged}:{number}: unparsed line {line[:120]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                raise CoverageError(f"{merged}:{number}: unparsed field {item!r}")
            fields[key] = value
        for key in ("f", "l", "n", "t", "o"):
            if key not in fields:
                raise CoverageError(f"{merged}:{number}: record without field {key!r}")
        records.append((fields, int(match.group(2))))
    if not records:
        raise CoverageError(f"{merged}: no coverage points")
    return records


def design_points(records, design_files):
    """Line and branch points of the design, instances and builds merged: a
    point is its source position, type and kind, whatever the hierarchy."""
    points = defaultdict(int)
    for fields, count in records:
        path = Path(fields["f"]).resolve()
        if path in design_files and fields["t"] in KINDS:
            key = (path, int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
            points[key] += count
    return points


def cover_counts(records, cover_file):
    counts = defaultdict(int)
    for fields, count in records:
        if fields["t"] == "user" and Path(fields["f"]).resolve() == cover_file:
            counts[fields["o"]] += count
    return counts


def read_exclusions():
    """'point <file>:<line> <type> <kind> <reason>' or 'cover <name> <reason>'."""
    if not EXCLUSIONS.is_file():
        raise CoverageError(f"exclusion list {EXCLUSIONS} is missing")
    points = {}
    covers = {}
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split()
        where = f"{EXCLUSIONS.name}:{number}"
        if words[0] == "point" and len(words) >= 5 and ":" in words[1]:
            file_name, _, line_text = words[1].rpartition(":")
            if not line_text.isdigit():
                raise CoverageError(f"{where}: bad line number in {words[1]!r}")
            key = ((sim.RTL / file_name).resolve(), int(line_text), words[2], words[3])
            points[key] = (" ".join(words[4:]), where)
        elif words[0] == "cover" and len(words) >= 3:
            covers[words[1]] = (" ".join(words[2:]), where)
        else:
            raise CoverageError(f"{where}: not an exclusion with a reason: {line!r}")
    return points, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def cell(hit, total):
    return f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%" if total else f"{'-':>5} {'':<11}"


SOURCE_LINES = {}


def source_line(path, line):
    if path not in SOURCE_LINES:
        SOURCE_LINES[path] = path.read_text().splitlines()
    lines = SOURCE_LINES[path]
    text = lines[line - 1].strip() if 0 < line <= len(lines) else ""
    return text if len(text) <= 70 else text[:67] + "..."


def main():
    failures = []
    out = []
    design_files = [path.resolve() for path in sim.read_filelist("arbor_dwt/arbor_dwt.f")]
    cover_file = sim.COVER_POINTS["arbor_dwt"].resolve()

    builds, files = coverage_runs()
    # Every run's file must read cleanly, not only the merge.
    for data in files:
        read_points(data)
    REPORT_DIR.mkdir(parents=True, exist_ok=True)
    shutil.rmtree(REPORT_DIR / "annotated", ignore_errors=True)
    merged = REPORT_DIR / "merged.dat"
    verilator_coverage("--write", str(merged), *map(str, files))
    verilator_coverage("--write-info", str(REPORT_DIR / "merged.info"), str(merged))
    verilator_coverage("--annotate", str(REPORT_DIR / "annotated"), "--annotate-all", "--annotate-min", "1", str(merged))
    records = read_points(merged)
    out.append(f"coverage data: {len(files)} runs of {len(builds)} builds, merged into {merged}")

    points = design_points(records, set(design_files))
    counts = cover_counts(records, cover_file)
    point_exclusions, cover_exclusions = read_exclusions()

    # Exclusions: each must name an existing point that no run reached.
    excluded = set()
    for (path, line, kind, comment), (reason, where) in point_exclusions.items():
        matches = [key for key in points if (key[0], key[1], key[3], key[4]) == (path, line, kind, comment)]
        if not matches:
            failures.append(f"{where}: exclusion matches no {kind} point '{comment}' at {path.name}:{line}")
        for key in matches:
            if points[key]:
                failures.append(f"{where}: excluded point {path.name}:{line} {kind}/{comment} was hit {points[key]} times")
            excluded.add(key)

    out.append("")
    out.append(f"{'file':<22} {'lines':>16} {'branches':>16} {'excluded':>9}")
    totals = {kind: [0, 0] for kind in KINDS}
    for path in design_files:
        row = {kind: [0, 0] for kind in KINDS}
        file_excluded = 0
        for key, count in points.items():
            if key[0] != path:
                continue
            if key in excluded:
                file_excluded += 1
                continue
            row[key[3]][1] += 1
            row[key[3]][0] += count > 0
        if not row["line"][1] + row["branch"][1]:
            failures.append(f"no coverage points recorded for {path.name}")
        cells = []
        for kind in KINDS:
            hit, total = row[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            cells.append(cell(hit, total))
        out.append(f"{path.name:<22} {cells[0]:>16} {cells[1]:>16} {file_excluded:>9}")
    cells = [cell(hit, total) for hit, total in totals.values()]
    out.append(f"{'design total':<22} {cells[0]:>16} {cells[1]:>16} {len(excluded):>9}")
    unexcluded = {kind: [0, 0] for kind in KINDS}
    for key, count in points.items():
        unexcluded[key[3]][1] += 1
        unexcluded[key[3]][0] += count > 0
    out.append(
        f"without exclusions: lines {cell(*unexcluded['line']).strip()},"
        f" branches {cell(*unexcluded['branch']).strip()}"
    )
    all_hit = sum(hit for hit, _ in totals.values())
    all_total = sum(total for _, total in totals.values())
    out.append(f"lines and branches together: {all_hit}/{all_total} {percent(all_hit, all_total):.1f}%")
    for kind, (hit, total) in totals.items():
        if percent(hit, total) < THRESHOLD_PERCENT:
            failures.append(f"{kind} coverage {percent(hit, total):.1f}% is below {THRESHOLD_PERCENT:g}%")

    # Cover points: every label of the cover file, hit at least once.
    cover_text = cover_file.read_text()
    labels = COVER_LABEL.findall(cover_text)
    if not labels:
        failures.append(f"no cover property found in {cover_file.name}")
    if len(labels) != len(re.findall(r"\bcover\s+property\b", cover_text)):
        failures.append(f"{cover_file.name}: every cover property needs a c_ label")
    out.append("")
    out.append(f"cover points ({cover_file.name}):")
    for label in labels:
        if label not in counts:
            failures.append(f"cover point {label} has no data (not compiled into any run)")
            out.append(f"  {label:<40} no data")
        elif label in cover_exclusions:
            reason, where = cover_exclusions[label]
            out.append(f"  {label:<40} {counts[label]:>9}  excluded: {reason}")
        else:
            out.append(f"  {label:<40} {counts[label]:>9}")
            if counts[label] == 0:
                failures.append(f"cover point {label} was never hit")
    for label, (_, where) in cover_exclusions.items():
        if label not in labels:
            failures.append(f"{where}: exclusion of unknown cover point {label}")
        elif counts.get(label):
            failures.append(f"{where}: excluded cover point {label} was hit {counts[label]} times")

    if excluded:
        out.append("")
        out.append("excluded points:")
        for (path, line, kind, comment), (reason, _) in sorted(point_exclusions.items()):
            out.append(f"  {path.name}:{line} {kind}/{comment}: {reason}")

    out.append("")
    out.append("uncovered points (file:line type/kind: source):")
    for key in sorted(key for key, count in points.items() if count == 0 and key not in excluded):
        path, line, _, kind, comment = key
        out.append(f"  {path.name}:{line} {kind}/{comment}: {source_line(path, line)}")

    out.append("")
    if failures:
        out.append("coverage: FAIL")
        out.extend(f"  {failure}" for failure in failures)
    else:
        out.append("coverage: PASS")
    text = "\n".join(out) + "\n"
    (REPORT_DIR / "report.txt").write_text(text)
    sys.stdout.write(text)
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        sys.stdout.write(f"coverage: FAIL\n  {error}\n")
        sys.exit(1)
