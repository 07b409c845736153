"""Erase failure, refresh and steady GC tests through the shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "gc_flow_tests"
TESTS = [
    "test_gc_erase_fail",
    "test_gc_refresh",
    "test_gc_random_mix",
    "test_gc_restored_written",
    "test_refresh_flag_dropped_at_erase",
    "test_refresh_errors_zero",
]
LONG_TESTS = [
    "test_gc_steady_writes",
    "test_gc_steady_writes_long",
    "test_gc_random_mix_long",
    "test_gc_erase_fail_long",
    "test_gc_refresh_long",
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
def test_gc_flow(testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
