"""Mutants check: applies each planted one-line fault of mutants.tsv to a copy
of rtl/, runs the test named for it and requires that test to fail by a check,
an assertion or its cycle watchdog. Rows marked eqy are re-proved equivalent;
rows marked waived (at most two) need a reason.
"""

import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor, as_completed
from dataclasses import dataclass
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ["id", "file", "old", "new", "kind", "test", "note"]
KINDS = ("control", "datapath")
ROWS_PER_KIND = 15
WAIVERS_MAX = 2
JOBS = int(os.environ.get("MUTANT_JOBS", "2"))
# Wall-clock limit of one test run or proof; running into it is an error.
TIMEOUT_S = float(os.environ.get("MUTANT_TIMEOUT", "900"))
BUILD_ROOT = Path(os.environ.get("MUTANT_BUILD", REPO / "build" / "mutants")).resolve()

# Evidence in a simulator log that a check stopped the run: a bound checker's
# assertion, a failed testbench assertion, or the testbench's cycle watchdog.
CHECKER_FAILED = re.compile(r"%(Error|Fatal): \S*_chk\.sv:\d+|Assertion failed in")
TEST_FAILED = re.compile(r"^\s*AssertionError\b", re.MULTILINE)
WATCHDOG = re.compile(r"SimTimeoutError|AssertionError: watchdog")
EQY_PROVED = "Successfully proved designs equivalent"


@dataclass
class Row:
    id: str
    file: str
    old: str
    new: str
    kind: str
    test: str
    note: str

    @property
    def unit(self):
        return Path(self.file).stem.removeprefix("arbor_dwt_").removeprefix("arbor_")


@dataclass
class Outcome:
    status: str  # killed, survived, equivalent, waived, error
    detail: str
    seconds: float = 0.0


def read_table():
    rows, problems = [], []
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            problems.append(f"mutants.tsv line {number}: {len(fields)} fields, expected {len(COLUMNS)}")
            continue
        rows.append(Row(*fields))
    ids = [row.id for row in rows]
    if len(set(ids)) != len(ids):
        problems.append("mutants.tsv: duplicate ids")
    for kind in KINDS:
        count = sum(row.kind == kind for row in rows)
        if count != ROWS_PER_KIND:
            problems.append(f"mutants.tsv: {count} {kind} rows, expected {ROWS_PER_KIND}")
    for row in rows:
        if row.kind not in KINDS:
            problems.append(f"{row.id}: kind {row.kind!r}")
        if row.test in ("eqy", "waived") and not row.note.strip():
            problems.append(f"{row.id}: {row.test} without a note")
        elif row.test not in ("eqy", "waived") and not row.test.startswith("tests/"):
            problems.append(f"{row.id}: test {row.test!r} is not a pytest node id")
    waived = sum(row.test == "waived" for row in rows)
    if waived > WAIVERS_MAX:
        problems.append(f"mutants.tsv: {waived} waived rows, at most {WAIVERS_MAX}")
    return rows, problems


def copy_design(work):
    shutil.copytree(REPO / "rtl", work / "rtl", ignore=shutil.ignore_patterns("__pycache__"))
    return work / "rtl"


def apply_fault(row, rtl):
    """Write the mutant into the copy; None, or why it cannot be applied."""
    path = rtl.parent / row.file
    if not path.is_file():
        return f"{row.file} does not exist"
    text = path.read_text()
    count = text.count(row.old)
    if count != 1:
        return f"old text occurs {count} times in {row.file}"
    path.write_text(text.replace(row.old, row.new))
    return None


def run_process(command, env, log_path):
    """Run a command in its own process group; (return code or None on time-out, seconds)."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            command, cwd=REPO, env=env, stdout=log, stderr=subprocess.STDOUT, start_new_session=True
        )
        try:
            code = process.wait(timeout=TIMEOUT_S)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def run_test(nodeid, rtl, build_dir, report_dir):
    """Run one pytest node; (outcome of pytest, detail, seconds)."""
    report_dir.mkdir(parents=True, exist_ok=True)
    report = report_dir / "pytest.xml"
    report.unlink(missing_ok=True)
    env = {key: value for key, value in os.environ.items() if key != "ARBOR_COVERAGE"}
    env.update(ARBOR_RTL=str(rtl), ARBOR_BUILD=str(build_dir))
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", nodeid]
    command += [f"--junitxml={report}"]
    code, seconds = run_process(command, env, report_dir / "pytest.log")
    if code is None:
        return "timeout", f"wall-clock time-out after {TIMEOUT_S:.0f} s", seconds
    if not report.exists():
        return "error", f"pytest wrote no report (exit {code}, see {report_dir}/pytest.log)", seconds
    cases = list(ET.parse(report).getroot().iter("testcase"))
    if len(cases) != 1:
        return "error", f"{len(cases)} tests selected by {nodeid}, expected 1", seconds
    case = cases[0]
    for outcome in ("failure", "error", "skipped"):
        element = case.find(outcome)
        if element is not None:
            return outcome, (element.get("message") or "") + "\n" + (element.text or ""), seconds
    return "passed", "", seconds


def classify_failure(build_dir, detail):
    """A failed test is a kill only with evidence of a check; else an error."""
    if not list(build_dir.glob("sim/*/built.stamp")):
        return Outcome("error", "build failed")
    logs = "\n".join(path.read_text(errors="replace") for path in build_dir.glob("sim/*/runs/*/sim.log"))
    if CHECKER_FAILED.search(logs):
        return Outcome("killed", "checker assertion")
    if WATCHDOG.search(logs):
        return Outcome("killed", "cycle watchdog")
    if TEST_FAILED.search(logs):
        return Outcome("killed", "testbench check")
    first_line = detail.strip().splitlines()[0] if detail.strip() else "no message"
    return Outcome("error", f"failed without a check: {first_line[:120]}")


def prune_build(build_dir):
    """Keep the logs and the stamp of each model, drop the compiled objects."""
    for model in build_dir.glob("sim/*/"):
        for entry in model.iterdir():
            if entry.name in ("build.log", "built.stamp", "runs"):
                continue
            if entry.is_dir():
                shutil.rmtree(entry, ignore_errors=True)
            else:
                entry.unlink(missing_ok=True)


def mutant_job(row):
    build_dir = BUILD_ROOT / row.id
    shutil.rmtree(build_dir, ignore_errors=True)
    build_dir.mkdir(parents=True)
    work = Path(tempfile.mkdtemp(prefix=f"arbor_mutant_{row.id}_"))
    try:
        rtl = copy_design(work)
        problem = apply_fault(row, rtl)
        if problem:
            return Outcome("error", problem)
        if row.test == "waived":
            return Outcome("waived", row.note.split(". ", 1)[0][:100])
        if row.test == "eqy":
            return eqy_job(row, rtl, build_dir)
        result, detail, seconds = run_test(row.test, rtl, build_dir, build_dir)
        if result == "passed":
            return Outcome("survived", "the test passed", seconds)
        if result == "timeout":
            return Outcome("error", detail, seconds)
        if result == "skipped":
            return Outcome("error", "the test was skipped or is an expected failure", seconds)
        outcome = classify_failure(build_dir, detail)
        outcome.seconds = seconds
        return outcome
    finally:
        shutil.rmtree(work, ignore_errors=True)
        prune_build(build_dir)


def eqy_job(row, gate_rtl, build_dir):
    """Equivalence of the design and the mutant, with the configuration of the
    row's note ({gold} and {gate} name the two design folders)."""
    if shutil.which("eqy") is None:
        return Outcome("error", "eqy is not installed")
    config = row.note.split("eqy config: ", 1)
    if len(config) != 2:
        return Outcome("error", "the note holds no 'eqy config: ' part")
    text = config[1].replace("\\n", "\n").replace("{gold}", str(REPO / "rtl")).replace("{gate}", str(gate_rtl))
    config_path = build_dir / "equivalence.eqy"
    config_path.write_text(text + "\n")
    command = ["eqy", "-f", str(config_path), "-d", str(build_dir / "eqy")]
    code, seconds = run_process(command, dict(os.environ), build_dir / "eqy.log")
    if code is None:
        return Outcome("error", f"eqy: wall-clock time-out after {TIMEOUT_S:.0f} s", seconds)
    log = (build_dir / "eqy.log").read_text(errors="replace")
    if code == 0 and EQY_PROVED in log:
        return Outcome("equivalent", "proved by eqy", seconds)
    return Outcome("error", f"eqy did not prove equivalence (exit {code}, see {build_dir}/eqy.log)", seconds)


def baseline_job(nodeid, rtl):
    """The unmodified design must pass every killing test, or a kill means nothing.
    The baseline runs share one build folder, so each model is built once."""
    build_dir = BUILD_ROOT / "baseline"
    result, detail, seconds = run_test(nodeid, rtl, build_dir, build_dir / "reports" / re.sub(r"\W+", "_", nodeid))
    return Outcome("passed" if result == "passed" else "error", detail.strip()[:200], seconds)


def main():
    start = time.monotonic()
    rows, problems = read_table()
    for problem in problems:
        print(f"table: {problem}")
    BUILD_ROOT.mkdir(parents=True, exist_ok=True)
    shutil.rmtree(BUILD_ROOT / "baseline", ignore_errors=True)
    baseline_work = Path(tempfile.mkdtemp(prefix="arbor_mutant_baseline_"))
    baseline_rtl = copy_design(baseline_work)
    tests = sorted({row.test for row in rows if row.test.startswith("tests/")})
    results, baselines = {}, {}
    try:
        with ThreadPoolExecutor(max_workers=max(1, JOBS)) as pool:
            futures = {pool.submit(baseline_job, test, baseline_rtl): ("baseline", test) for test in tests}
            futures.update({pool.submit(mutant_job, row): ("mutant", row) for row in rows})
            for future in as_completed(futures):
                kind, item = futures[future]
                try:
                    outcome = future.result()
                except Exception as crash:  # a runner fault is an error, never a kill
                    outcome = Outcome("error", f"runner: {crash!r}")
                if kind == "baseline":
                    baselines[item] = outcome
                    if outcome.status != "passed":
                        print(f"baseline FAILED {item}: {outcome.detail}", flush=True)
                else:
                    results[item.id] = outcome
                    print(
                        f"{item.id} {outcome.status:10} {item.unit:8} {item.kind:8} {outcome.seconds:6.1f} s  "
                        f"{item.test}  ({outcome.detail})",
                        flush=True,
                    )
    finally:
        shutil.rmtree(baseline_work, ignore_errors=True)
        prune_build(BUILD_ROOT / "baseline")
    # A kill counts only when the same test passes on the unmodified design.
    for row in rows:
        if results[row.id].status == "killed" and baselines[row.test].status != "passed":
            results[row.id] = Outcome("error", "the test fails on the unmodified design too")
    counts = {}
    for outcome in results.values():
        counts[outcome.status] = counts.get(outcome.status, 0) + 1
    bad = [row.id for row in rows if results[row.id].status not in ("killed", "equivalent", "waived")]
    summary = ", ".join(f"{count} {status}" for status, count in sorted(counts.items()))
    print(f"mutants: {len(rows)} rows: {summary}; {time.monotonic() - start:.0f} s with {JOBS} jobs")
    if bad:
        print("mutants: FAILED: " + " ".join(f"{row_id} ({results[row_id].status})" for row_id in bad))
    if problems or bad:
        return 1
    print("mutants: every row killed, proved equivalent or waived")
    return 0


if __name__ == "__main__":
    sys.exit(main())
