"""Top-level tests of anf_top_ci through one shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim

TOPLEVEL = "anf_tb"
MODULE = "top_tests"
TESTS = [
    "test_reset_values",
    "test_unmapped_read",
    "test_invalid_command",
    "test_rw_basic",
    "test_rw_order_same_lpn",
    "test_rw_order_fetch_error",
    "test_trim_after_write",
    "test_flush_inflight",
    "test_fetch_bus_error",
    "test_return_bus_error",
    "test_random_mix",
    "test_reset_mid_traffic",
    "test_clean_read_latency",
    "test_map_ownership",
    "test_multiplane_read",
    "test_program_fail_mid_stripe",
    "test_die_timeout",
]

# Known failures, each with the failure it shows
KNOWN_ISSUES = {
}


def cases():
    for name in TESTS:
        if name in KNOWN_ISSUES:
            yield pytest.param(name, marks=pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
        else:
            yield name


@pytest.fixture(scope="session")
def top_build():
    return anf_sim.build(TOPLEVEL, anf_sim.rtl_sources() + anf_sim.testbench_sources(), "top")


@pytest.mark.parametrize("testcase", list(cases()))
def test_top(top_build, testcase):
    runner, build_dir = top_build
    results = anf_sim.run(runner, build_dir, TOPLEVEL, MODULE, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
