"""Runner for the stripe rebuild unit tests."""

import os
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "rebuild"

SOURCES = ["anf_pkg.sv", "anf_ldpc_pkg.sv", "anf_ram_1r1w.sv", "anf_crc_pkg.sv", "anf_crc.sv", "anf_recov_rebuild_start.sv",
           "anf_recov_rebuild_finish.sv", "anf_recov_rebuild.sv"]
STRIPE_SOURCES = ["anf_pkg.sv", "anf_alloc_pkg.sv", "anf_ram_1r1w.sv", "anf_alloc_stripe.sv"]

# Compile with two jobs, the share of one test run on the shared machine
BUILD_JOBS = 2


def run(full, name, test_filter=None, unit="rebuild"):
    runner = cocotb_runner.get_runner("verilator")
    build = BUILD / name
    sources, toplevel, module = {
        "rebuild": (SOURCES, "anf_recov_rebuild_tb", "rebuild_unit_tests"),
        "stripe": (STRIPE_SOURCES, "anf_alloc_stripe_tb", "stripe_unit_tests"),
    }[unit]
    jobs = cocotb_runner.MAX_PARALLEL_BUILD_JOBS
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    try:
        runner.build(
            sources=[RTL / s for s in sources] + [HERE / f"{toplevel}.sv"],
            hdl_toplevel=toplevel,
            build_dir=build,
            parameters={"FULL": int(full)},
            build_args=["--assert", "-O2"],
            always=True,
        )
    finally:
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    runner.test(hdl_toplevel=toplevel, test_module=module, test_dir=HERE,
                build_dir=build, results_xml=str(build / "results.xml"), test_filter=test_filter)


def test_dec_arb_three_sources():
    """The decoder port merge as the top level builds it, peers steered to the rebuild."""
    runner = cocotb_runner.get_runner("verilator")
    build = BUILD / "dec_arb_three"
    jobs = cocotb_runner.MAX_PARALLEL_BUILD_JOBS
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    try:
        runner.build(
            sources=[RTL / "anf_pkg.sv", RTL / "anf_dec_arb.sv"],
            hdl_toplevel="anf_dec_arb",
            build_dir=build,
            parameters={"SOURCES": 3, "CLAIMS": 4, "PEER_SOURCES": 3},
            # The mask parameter arrives as a 32-bit integer
            build_args=["--assert", "-O2", "-Wno-WIDTHTRUNC"],
            always=True,
        )
    finally:
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    runner.test(hdl_toplevel="anf_dec_arb", test_module="dec_arb_tests", test_dir=HERE, build_dir=build,
                results_xml=str(build / "results.xml"), extra_env={"DEC_ARB_PEER_SOURCES": "3"})


def test_rebuild_ci():
    run(False, "rebuild_ci")


def test_alloc_stripe_ci():
    run(False, "stripe_ci", unit="stripe")


@pytest.mark.long
def test_rebuild_full():
    run(True, "rebuild_full", test_filter="closed_stripes|rebuild_time")
