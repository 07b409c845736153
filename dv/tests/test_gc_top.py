"""Garbage collection, erase and read-wait tests through the shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "gc_tests"
TESTS = [
    "test_gc_basic",
    "test_gc_cas_loses",
    "test_gc_even_members",
    "test_gc_epoch_cam_wait",
    "test_gc_undecodable_victim",
    "test_erase_suspend_budget",
    "test_read_wait",
]
LONG_TESTS = [
    "test_gc_basic_long",
    "test_gc_victim_pending_commits",
    "test_gc_even_members_full",
    "test_read_wait_long",
]

# Known failures, each with the failure it shows
KNOWN_ISSUES = {
}


def cases():
    for name in TESTS + LONG_TESTS:
        marks = [pytest.mark.long] if name in LONG_TESTS else []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, marks=marks)


@pytest.mark.parametrize("testcase", list(cases()))
def test_gc(testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
