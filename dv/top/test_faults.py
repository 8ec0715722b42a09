"""Build the whole gate and run the fail-closed and host tests."""

import pytest

from dv.common.runner import run_top, top_cases

# (module, cocotb test, build, expected-failure reason or None, slow)
CASES = [
    ("fault_tests", "ecc_single_under_traffic", "max", None, False),
    ("fault_tests", "ecc_double_exposure", "min", None, False),
    ("fault_tests", "ecc_double_instrument", "min", None, False),
    ("fault_tests", "recovery_rules", "min", None, False),
    ("fault_tests", "age_expiry", "min", None, False),
    ("fault_tests", "ecc_count_per_word", "min", None, False),
    ("ecc_count_tests", "ecc_count_latency", "min", None, False),
    ("fault_tests", "ref_poison_logged_once", "min", None, False),
    ("fault_tests", "ref_lookup_repairs_close", "min", None, False),
    ("host_tests", "double_swap", "min", None, False),
    ("host_tests", "host_write_vs_scrub", "min", None, False),
    ("host_tests", "mass_cancel_load", "min", None, False),
    ("host_tests", "mass_cancel_late_answers", "min", None, False),
    ("host_tests", "mass_cancel_many_scopes", "min", None, False),
    ("host_tests", "mass_cancel_unanswered", "min", None, False),
    ("host_tests", "unsolicited_cancel", "min", None, False),
    ("fault_tests", "seq_error_inbound", "min", None, False),
    ("fault_tests", "seq_error_feedback", "min", None, False),
    ("fault_tests", "seq_error_outbound", "min", None, False),
    ("fault_tests", "seq_error_outbound_client", "min", None, False),
    ("fault_tests", "seq_error_scrub", "min", None, False),
    ("fault_tests", "clear_way_under_traffic", "min", None, False),
    ("corner_tests", "seq_error_generated_cancel", "min", None, False),
    ("corner_tests", "seq_error_poisoned_session", "min", None, False),
    ("corner_tests", "feedback_poisoned_session", "min", None, False),
    ("corner_tests", "clear_way_race", "min", None, False),
    ("way_tests", "key_single_neighbours", "min", None, False),
    ("way_tests", "key_single_count_once", "min", None, False),
    ("way_tests", "key_double_neighbours", "min", None, False),
    ("way_tests", "key_log_way_clear", "min", None, False),
    ("way_tests", "position_single_neighbours", "min", None, False),
    ("way_tests", "position_double_neighbours", "min", None, False),
    ("way_tests", "position_scrub_neighbours", "min", None, False),
    ("way_tests", "key_scrub_neighbours", "min", None, False),
    ("entry_tests", "exposure_single_neighbours", "min", None, False),
    ("entry_tests", "exposure_double_scrub", "min", None, False),
    ("entry_tests", "position_double_scrub", "min", None, False),
    ("entry_tests", "position_scrub_log_entry", "min", None, False),
    ("entry_tests", "position_single_host_write", "min", None, False),
    ("fault_tests", "scrub_period", "max", None, True),
]


@pytest.mark.parametrize("module,testcase,size", top_cases(CASES))
def test_faults(module, testcase, size):
    run_top(module, testcase, size)
