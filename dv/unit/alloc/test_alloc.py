"""Runner for the allocator unit tests."""

import os
from pathlib import Path

from cocotb_tools import runner as cocotb_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "alloc"

SB_SOURCES = ["anf_pkg.sv", "anf_alloc_pkg.sv", "anf_ram_1r1w.sv", "anf_alloc_pool.sv",
              "anf_alloc_window.sv", "anf_alloc_ops.sv", "anf_alloc_grown.sv", "anf_alloc_count.sv", "anf_alloc_erase.sv", "anf_alloc_frozen.sv", "anf_alloc_rebuild.sv",
              "anf_alloc_answer.sv", "anf_alloc_sb.sv"]
COUNT_SOURCES = ["anf_pkg.sv", "anf_alloc_pkg.sv", "anf_fifo.sv", "anf_ram_1r1w.sv", "anf_alloc_count_order.sv",
                 "anf_alloc_count.sv"]

# Compile with two jobs, the share of one test run on the shared machine
BUILD_JOBS = 2


def run(full, name, test_filter=None, top="anf_alloc_sb_tb", sources=SB_SOURCES, module="sb_unit_tests"):
    runner = cocotb_runner.get_runner("verilator")
    build = BUILD / name
    jobs = cocotb_runner.MAX_PARALLEL_BUILD_JOBS
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    try:
        runner.build(
            sources=[RTL / source for source in sources] + [HERE / f"{top}.sv"],
            hdl_toplevel=top,
            build_dir=build,
            parameters={"FULL": int(full)},
            build_args=["--assert", "-Wno-fatal", "-O2"],
            always=True,
        )
    finally:
        cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs
    runner.test(hdl_toplevel=top, test_module=module, test_dir=HERE, build_dir=build,
                results_xml=str(build / "results.xml"), test_filter=test_filter)


def test_alloc_sb_ci():
    run(False, "sb_ci")


def test_alloc_count_ci():
    run(False, "count_ci", top="anf_alloc_count_tb", sources=COUNT_SOURCES, module="count_unit_tests")
