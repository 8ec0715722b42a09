"""Build the whole gate and run the tests of requests that meet."""

import pytest

from dv.common.runner import run_top, top_cases

# (module, cocotb test, build, expected-failure reason or None)
CASES = [
    ("meeting_tests", "account_pair_spacing", "min", None),
    ("meeting_tests", "throttle_pair_spacing", "min", None),
    ("meeting_tests", "release_order_sweep", "min", None),
    ("meeting_tests", "snapshot_fill_sweep", "min", None),
    ("meeting_tests", "command_busy_sweep", "min", None),
    ("meeting_tests", "swap_busy_write", "min", None),
    ("meeting_tests", "command_busy_last_cycle", "min", None),
    ("meeting_tests", "errlog_pop_sweep", "min", None),
    ("meeting_tests", "errlog_pop_full_sweep", "min", None),
    ("meeting_tests", "irq_clear_sweep", "min", None),
    ("meeting_tests", "mass_cancel_restart", "min", None),
    ("meeting_tests", "mass_cancel_restart_before_boundary", "min", None),
    ("meeting_tests", "mass_cancel_restart_at_boundary", "min", None),
    ("meeting_tests", "mass_cancel_order_before_boundary", "min", None),
    ("meeting_tests", "host_write_order_sweep", "min", None),
    ("meeting_tests", "reset_first_access", "min", None),
    ("meeting_tests", "two_faults_one_cycle", "min", None),
    ("meeting_tests", "two_faults_one_frame", "min", None),
    ("meeting_tests", "age_off_sweep", "min", None),
    ("meeting_tests", "recover_arm_sweep", "min", None),
    ("meeting_tests", "counter_read_sweep", "min", None),
    ("meeting_tests", "session_reset_spacing", "min", None),
    ("meeting_tests", "session_reset_in_flight", "min", None),
]


@pytest.mark.parametrize("module,testcase,size", top_cases(CASES))
def test_meeting(module, testcase, size):
    run_top(module, testcase, size)
