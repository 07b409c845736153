"""Recovery top-level tests through the shared Verilator build"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim
from top_helpers import shared_build

TOPLEVEL = "anf_tb"
MODULES = {
    "recovery_tests": [
        "test_level2_directed",
        "test_recovery_contexts_busy",
        "test_level2_uncorrectable",
        "test_reset_mid_level2",
        "test_read_level_sweep",
        "test_soft_reread",
        "test_soft_reread_page",
        "test_soft_reread_page_long",
        "test_reset_mid_level3",
        "test_displacement",
        "test_displacement_full_staging",
        "test_gc_read_timeout",
    ],
    "rebuild_tests": [
        "test_rebuild_closed_stripe",
        "test_rebuild_open_stripe",
        "test_rebuild_open_no_peer",
        "test_rebuild_open_peer_programming",
        "test_rebuild_open_parity_programming",
        "test_rebuild_wait_limit",
        "test_rebuild_open_member_fails",
        "test_rebuild_open_stripe_closes",
        "test_rebuild_peer_programming",
        "test_rebuild_open_parity_data_in",
        "test_rebuild_just_closed",
        "test_rebuild_peer_level2",
        "test_rebuild_queued",
        "test_rebuild_peer_host_read",
        "test_rebuild_xored_out",
        "test_rebuild_refetch_no_parity",
        "test_rebuild_grown_full_no_parity",
        "test_rebuild_peer_timeout",
        "test_rebuild_peer_level2_timeout",
        "test_out_of_steps",
    ],
}
LONG = {"test_displacement_full_staging", "test_soft_reread_page_long"}

# Known failures, each with the failure it shows
KNOWN_ISSUES = {
}


def cases():
    for module, names in MODULES.items():
        for name in names:
            marks = []
            if name in KNOWN_ISSUES:
                marks.append(pytest.mark.xfail(reason=KNOWN_ISSUES[name], strict=False))
            if name in LONG:
                marks.append(pytest.mark.long)
            yield pytest.param(module, name, marks=marks, id=name)


@pytest.mark.parametrize("module,testcase", list(cases()))
def test_recovery(module, testcase):
    runner, build_dir = shared_build()
    results = anf_sim.run(runner, build_dir, TOPLEVEL, module, testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
