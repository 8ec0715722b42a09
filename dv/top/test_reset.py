"""Build the whole gate and run the tests of transfers that meet a reset."""

import sys
from pathlib import Path

import pytest

from dv.common.runner import DV, RTL, read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent

# The runner hands the simulator this process's sys.path, so the model package must be on it
if str(DV) not in sys.path:
    sys.path.append(str(DV))

SIZES = {
    "max": {"NUM_SESSIONS": 1024, "NUM_INSTRUMENTS": 16384, "NUM_ORDERS": 32768},
    "min": {"NUM_SESSIONS": 64, "NUM_INSTRUMENTS": 1024, "NUM_ORDERS": 4096},
}

# (module, cocotb test, build, expected-failure reason or None)
CASES = [
    ("reset_tests", "apb_in_reset", "min", None),
    ("reset_tests", "apb_in_reset", "max", None),
    ("reset_tests", "order_frame_cut_by_reset", "min", None),
    ("reset_tests", "feedback_frame_cut_by_reset", "min", None),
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
def test_reset(module, testcase, size):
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
