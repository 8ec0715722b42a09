"""Build the whole gate and run the corrected-word count tests."""

import pytest

from dv.common.runner import run_top, top_cases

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


@pytest.mark.parametrize("module,testcase,size", top_cases(CASES))
def test_count(module, testcase, size):
    run_top(module, testcase, size)
