"""Suspend, read grouping and free-pool tests through the shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "sched_blackbox_tests"
TESTS = [
    "test_suspend_reach",
    "test_suspend_window_budget",
    "test_suspend_window_budget_host_read_minimum",
    "test_read_command_reach",
    "test_sweep_overlap_own_setting",
    "test_soft_overlap_own_setting",
    "test_sweep_during_program_suspend",
    "test_join_around_last_slot",
    "test_free_count_after_restore",
    "test_free_count_after_restore_narrow",
]
LONG_TESTS = [
    "test_join_around_last_slot_long",
]

# Known failures, each with the failure it shows
KNOWN_ISSUES = {
}


def cases():
    for name in TESTS + LONG_TESTS:
        marks = [pytest.mark.long] if name in LONG_TESTS else []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(cases()))
def test_sched_blackbox(testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
