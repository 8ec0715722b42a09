"""Build the whole gate and run the mixed-feature stress tests."""

import sys
from pathlib import Path

import pytest

from dv.common.runner import DV, RTL, read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent

# The runner hands the simulator this process's sys.path, so the model package must be on it
if str(DV) not in sys.path:
    sys.path.append(str(DV))

SIZES = {
    "min": {"NUM_SESSIONS": 64, "NUM_INSTRUMENTS": 1024, "NUM_ORDERS": 4096},
}

# (module, cocotb test, build, expected-failure reason or None)
CASES = [
    ("mixed_tests", "mixed_stress_401", "min", None),
    ("mixed_tests", "mixed_stress_402", "min", None),
    ("mixed_tests", "lookups_meet_single_error", "min", None),
    ("mixed_tests", "host_read_meets_lookup", "min", None),
    ("mixed_tests", "throttle_pair_single_error", "min", None),
]


def case_id(case):
    return f"{case[1]}[{case[2]}]"


@pytest.mark.parametrize(
    "module,testcase,size",
    [
        pytest.param(module, test, size, id=case_id((module, test, size)),
                     marks=[pytest.mark.xfail(reason=reason, strict=False)] if reason else [])
        for module, test, size, reason in CASES
    ],
)
def test_mixed(module, testcase, size):
    parameters = SIZES[size]
    run_cocotb(
        f"ver/top_{size}",
        "ptr_top",
        read_filelist(RTL / "ptr.f"),
        str(HERE / f"{module}.py"),
        parameters=parameters,
        testcase=testcase,
        plusargs=[f"+{name}={value}" for name, value in parameters.items()],
    )
