"""Runner for the min-sum decoder unit tests."""

import os
from pathlib import Path

import pytest
from cocotb_tools import runner as cocotb_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "ms"

SOURCES = ["anf_pkg.sv", "anf_ms_pkg.sv", "anf_ram_1r1w.sv", "anf_fifo.sv", "anf_ms_read.sv",
           "anf_ms_write.sv", "anf_ms_unload.sv", "anf_ms.sv"]

# Compile with two jobs, one test run's share of the shared machine
BUILD_JOBS = 2


def run(name, test_filter=None, codewords=None):
    """Build into a folder of its own, so that parallel workers never share one."""
    runner = cocotb_runner.get_runner("verilator")
    build = BUILD / name
    jobs = cocotb_runner.MAX_PARALLEL_BUILD_JOBS
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    try:
        runner.build(
            sources=[RTL / s for s in SOURCES],
            hdl_toplevel="anf_ms",
            build_dir=build,
            build_args=["--assert", "-O2"],
            always=True,
        )
    finally:
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    saved = os.environ.get("MS_CODEWORDS")
    if codewords is not None:
        os.environ["MS_CODEWORDS"] = str(codewords)
    try:
        runner.test(hdl_toplevel="anf_ms", test_module="ms_tests", test_dir=HERE, build_dir=build,
                    results_xml=str(build / "results.xml"), test_filter=test_filter)
    finally:
        if saved is None:
            os.environ.pop("MS_CODEWORDS", None)
        else:
            os.environ["MS_CODEWORDS"] = saved


def test_ms():
    """40 codewords against the model, reset, backpressure and the schedule in one build.
    test_ms_long repeats the bit-exact check on 2,000."""
    run("ms", codewords=40)


@pytest.mark.long
def test_ms_long():
    run("ms_long", test_filter="bit_exact", codewords=2000)
