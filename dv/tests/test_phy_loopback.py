"""Loopback of the testbench PHY module and the die model"""

import pytest

from cocotb_tools.check_results import get_results

import anf_sim

TOPLEVEL = "anf_tb_phy"
TESTS = ["loopback_program_read", "loopback_errors_and_features", "loopback_suspend"]


@pytest.fixture(scope="module")
def phy_build():
    sources = [anf_sim.ROOT / "rtl" / "anf_pkg.sv", anf_sim.ROOT / "dv" / "tb" / "anf_tb_phy_meter.sv",
               anf_sim.ROOT / "dv" / "tb" / "anf_tb_phy.sv"]
    return anf_sim.build(TOPLEVEL, sources, "phy_loopback", parameters={"CES": 4, "RX_LATENCY": 4})


@pytest.mark.parametrize("testcase", TESTS)
def test_loopback(phy_build, testcase):
    runner, build_dir = phy_build
    results = anf_sim.run(runner, build_dir, TOPLEVEL, "phy_loopback", testcase)
    total, failed = get_results(results)
    assert total == 1 and failed == 0, f"{testcase}: {failed} of {total} failed"
