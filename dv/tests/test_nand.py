"""NAND-side top-level tests through the shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULE = "nand_tests"
TESTS = [
    "test_stripe_order_two_streams",
    "test_fill_timeout_pad",
    "test_multiplane_cache_read",
    "test_die_timeout_program",
    "test_bad_die_table",
    "test_data_out_backpressure",
    "test_reset_mid_program",
    "test_reset_mid_erase",
    "test_read_stream_throughput",
]
LONG_TESTS = [
    "test_stripe_order_two_streams_long",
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
def test_nand(testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
