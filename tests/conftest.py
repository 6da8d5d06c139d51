"""Suite-wide pytest set-up: test imports and the known-issues list.

A KNOWN_ISSUES line whose id is a pytest node id (it starts with "tests/")
marks that test as an expected failure: it stays in the suite and runs, and
it fails the suite once it passes (strict), so the list stays true.
"""

import sys
from pathlib import Path

import pytest

TESTS = Path(__file__).resolve().parent
sys.path.insert(0, str(TESTS))

KNOWN_ISSUES = TESTS.parent / "KNOWN_ISSUES"
TEST_ID_PREFIX = "tests/"


def _known_test_issues():
    issues = {}
    for line in KNOWN_ISSUES.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        key, _, reason = line.partition(" ")
        if key.startswith(TEST_ID_PREFIX):
            issues[key] = reason.strip()
    return issues


def pytest_collection_modifyitems(config, items):
    issues = _known_test_issues()
    matched = set()
    collected_files = set()
    for item in items:
        collected_files.add(item.nodeid.split("::", 1)[0])
        if item.nodeid in issues:
            matched.add(item.nodeid)
            item.add_marker(pytest.mark.xfail(reason=issues[item.nodeid], strict=True))
    # A listed test of a collected file that matches no test is a stale or
    # misspelt entry: fail rather than hide it.
    stale = [key for key in issues if key.split("::", 1)[0] in collected_files and key not in matched]
    if stale:
        raise pytest.UsageError("KNOWN_ISSUES names tests that do not exist: " + ", ".join(stale))
