"""Shared pytest settings of the cocotb tests."""

import os

import pytest

from dv.common import jobs


def pytest_addoption(parser):
    parser.addoption("--build-only", action="store_true",
                     help="build the model of every selected test once, and run no test")


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long measurement, run by its own make target")
    config.addinivalue_line("markers", "gls: gate-level simulation of a synthesized netlist, run by make gls")
    if config.getoption("--build-only"):
        os.environ["PTR_BUILD_ONLY"] = "1"

    # Share the job slots between the workers and their C++ compiles
    if hasattr(config, "workerinput") or config.option.collectonly:
        return
    workers = getattr(config.option, "numprocesses", None) or 0
    sharing = jobs.share(workers or jobs.cores(), lend=workers > 0)
    sharing.__enter__()
    config.add_cleanup(lambda: sharing.__exit__(None, None, None))


@pytest.hookimpl(wrapper=True)
def pytest_runtest_protocol(item, nextitem):
    # Take a job slot for each test on a worker
    if not hasattr(item.config, "workerinput"):
        return (yield)
    with jobs.Slot():
        return (yield)
