"""Build the whole gate and run the directed top-level tests."""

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
    ("directed_tests", "irq_status", "min", None),
    ("directed_tests", "host_index_errors", "min", None),
    ("directed_tests", "overfill", "min", None),
    ("directed_tests", "feedback_gaps", "min", None),
    ("directed_tests", "table_read_unused_words", "min", None),
    ("command_tests", "global_mass_cancel", "min", None),
    ("command_tests", "error_log_overflow", "min", None),
    ("directed_tests", "refused_read_data", "min", None),
    ("directed_tests", "refused_command_data", "min",
     "RTL: a read refused at once with bad command leaves TBL_DATA unchanged"),
]


def case_id(case):
    return f"{case[1]}[{case[2]}]"


def case_marks(reason):
    if reason:
        return [pytest.mark.xfail(reason=reason, strict=False)]
    return []


@pytest.mark.parametrize(
    "module,testcase,size",
    [
        pytest.param(module, test, size, id=case_id((module, test, size)), marks=case_marks(reason))
        for module, test, size, reason in CASES
    ],
)
def test_directed(module, testcase, size):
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
