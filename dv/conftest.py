"""Keep tests that share a simulation build on one pytest-xdist worker."""

import pytest


def build_group(item):
    """Name the build folder a test uses, so that one worker owns it."""
    path = item.path.as_posix()
    name = item.name
    if "/dv/top/" in path:
        size = name.rsplit("[", 1)[-1].rstrip("]")
        return f"top_{size}"
    if "/dv/unit/" in path:
        unit = item.path.parent.name
        return f"{unit}_default" if "default" in name else f"{unit}_small"
    return item.path.stem


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long measurement, run by its own make target")
    config.addinivalue_line("markers", "gls: gate-level simulation of a synthesized netlist, run by make gls")


def pytest_collection_modifyitems(config, items):
    for item in items:
        item.add_marker(pytest.mark.xdist_group(build_group(item)))
