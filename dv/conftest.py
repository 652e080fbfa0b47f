"""Mark the tests listed in known_issues.txt as expected failures."""

from pathlib import Path

import pytest

KNOWN = Path(__file__).with_name("known_issues.txt")


def _known_issues():
    issues = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                issues[name] = reason.strip()
    return issues


def pytest_configure(config):
    config.addinivalue_line("markers", "net: network test of both blocks, run by make net")


def pytest_collection_modifyitems(config, items):
    issues = _known_issues()
    for item in items:
        reason = issues.get(item.name) or issues.get(item.nodeid)
        if reason:
            item.add_marker(pytest.mark.xfail(reason=reason, strict=False))
