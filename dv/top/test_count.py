"""Build the whole gate and run the corrected-word count tests."""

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
    ("count_tests", "session_pair_count", "min", None),
    ("count_tests", "instrument_pair_count", "min", None),
    ("count_tests", "account_pair_count", "min", None),
    ("count_tests", "inbound_sequence_pair_count", "min", None),
    ("count_tests", "feedback_sequence_pair_count", "min", None),
    ("count_tests", "exchange_sequence_pair_count", "min", None),
    ("count_tests", "client_sequence_pair_count", "min", None),
    ("count_tests", "throttle_pair_count", "min", None),
    ("count_tests", "exposure_pair_count", "min", None),
    ("count_tests", "order_data_pair_count", "min", None),
    ("count_tests", "session_scrub_count", "min", None),
    ("count_tests", "instrument_scrub_count", "min", None),
    ("count_tests", "account_scrub_count", "min", None),
    ("count_tests", "inbound_sequence_scrub_count", "min", None),
    ("count_tests", "feedback_sequence_scrub_count", "min", None),
    ("count_tests", "exchange_sequence_scrub_count", "min", None),
    ("count_tests", "client_sequence_scrub_count", "min", None),
    ("count_tests", "throttle_scrub_count", "min", None),
    ("count_tests", "exposure_scrub_count", "min", None),
    ("count_tests", "order_data_scrub_count", "min", None),
    ("count_tests", "session_host_count", "min", None),
    ("count_tests", "instrument_host_count", "min", None),
    ("count_tests", "account_host_count", "min", None),
    ("count_tests", "inbound_sequence_host_count", "min", None),
    ("count_tests", "feedback_sequence_host_count", "min", None),
    ("count_tests", "exchange_sequence_host_count", "min", None),
    ("count_tests", "client_sequence_host_count", "min", None),
    ("count_tests", "throttle_host_count", "min", None),
    ("count_tests", "exposure_host_count", "min", None),
    ("count_tests", "order_data_host_count", "min", None),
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
def test_count(module, testcase, size):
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
