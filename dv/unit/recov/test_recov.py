"""Runner for the recovery unit tests."""

import os
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "recov"

COMMON = ["anf_pkg.sv", "anf_ldpc_pkg.sv", "anf_ram_sp.sv", "anf_ram_1r1w.sv", "anf_fifo.sv",
          "anf_slice.sv", "anf_ldpc_rand.sv", "anf_crc_pkg.sv", "anf_crc.sv"]
RECOV = ["anf_recov_pkg.sv", "anf_recov_queue.sv", "anf_recov_sweep.sv", "anf_recov_feed.sv", "anf_recov_merge.sv",
         "anf_recov_out.sv", "anf_recov_intake.sv", "anf_recov_issue.sv", "anf_recov.sv"]

# Compile with two jobs, the share of one test run on the shared machine
BUILD_JOBS = 2


def decoder_sources():
    """The min-sum decoder's files, its packages first."""
    files = sorted(RTL.glob("anf_ms*.sv"))
    if not files:
        raise FileNotFoundError(f"no anf_ms sources in {RTL}")
    return sorted(files, key=lambda path: not path.name.endswith("_pkg.sv"))


def run(full, name, test_filter=None):
    runner = cocotb_runner.get_runner("verilator")
    build = BUILD / name
    jobs = cocotb_runner.MAX_PARALLEL_BUILD_JOBS
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    try:
        runner.build(
            sources=[RTL / s for s in COMMON] + decoder_sources() + [RTL / s for s in RECOV]
            + [HERE / "anf_recov_tb.sv"],
            hdl_toplevel="anf_recov_tb",
            build_dir=build,
            parameters={"FULL": int(full)},
            build_args=["--assert", "-O2"],
            always=True,
        )
    finally:
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    runner.test(hdl_toplevel="anf_recov_tb", test_module="recov_unit_tests", test_dir=HERE, build_dir=build,
                results_xml=str(build / "results.xml"), test_filter=test_filter)


def test_dec_arb():
    runner = cocotb_runner.get_runner("verilator")
    build = BUILD / "dec_arb"
    jobs = cocotb_runner.MAX_PARALLEL_BUILD_JOBS
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    try:
        runner.build(
            sources=[RTL / "anf_pkg.sv", RTL / "anf_dec_arb.sv"],
            hdl_toplevel="anf_dec_arb",
            build_dir=build,
            build_args=["--assert", "-O2"],
            always=True,
        )
    finally:
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    runner.test(hdl_toplevel="anf_dec_arb", test_module="dec_arb_tests", test_dir=HERE, build_dir=build,
                results_xml=str(build / "results.xml"))


def test_recov_ci():
    run(False, "recov_ci")


@pytest.mark.long
def test_recov_full():
    run(True, "recov_full", test_filter="test_contexts_busy|test_decoder_load")
