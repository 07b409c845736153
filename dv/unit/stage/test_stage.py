"""Runner for the staging slot allocator tests."""

import os
from pathlib import Path

from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "stage"

SOURCES = ["anf_pkg.sv", "anf_fifo.sv", "anf_stage_slots.sv"]


def test_stage_slots():
    runner = get_runner("verilator")
    build = BUILD / "slots"
    runner.build(
        sources=[RTL / name for name in SOURCES] + [HERE / "tb_stage_slots.sv"],
        hdl_toplevel="tb_stage_slots",
        build_dir=build,
        build_args=["--assert", "-Wno-fatal", "-Wno-SYNCASYNCNET"],
        always=True,
    )
    runner.test(hdl_toplevel="tb_stage_slots", test_module="stage_slots_tests", test_dir=HERE, build_dir=build,
                results_xml=str(build / "results.xml"))
