"""Suite-wide pytest set-up: test imports and the known-issues list.

A test named in KNOWN_ISSUES stays in the suite and runs; its failure is
reported as an expected failure with the listed reason.
"""

import sys
from pathlib import Path

import pytest

TESTS = Path(__file__).resolve().parent
sys.path.insert(0, str(TESTS))

KNOWN_ISSUES = TESTS.parent / "KNOWN_ISSUES"


def _known_issues():
    issues = {}
    for line in KNOWN_ISSUES.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        key, _, reason = line.partition(" ")
        issues[key] = reason.strip()
    return issues


def pytest_collection_modifyitems(config, items):
    issues = _known_issues()
    for item in items:
        for key in (item.nodeid, item.name):
            if key in issues:
                item.add_marker(pytest.mark.xfail(reason=issues[key], strict=False))
                break
