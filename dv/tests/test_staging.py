"""Staging and give-way tests through the shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "staging_tests"
TESTS = [
    "test_gc_under_host_read_minimum",
    "test_chain_gives_way_to_gc",
    "test_chain_gives_way_to_recovery",
    "test_channel_busy_host_read_pair",
]
# Runs at the full-size array read time
LONG_TESTS = [
    "test_channel_streams_around_sweep",
]

# Known failures, each with the failure it shows
KNOWN_ISSUES = {}


def cases():
    for name in TESTS + LONG_TESTS:
        marks = [pytest.mark.long] if name in LONG_TESTS else []
        if name in KNOWN_ISSUES:
            marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        yield pytest.param(name, marks=marks, id=name)


@pytest.mark.parametrize("testcase", list(cases()))
def test_staging(testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
