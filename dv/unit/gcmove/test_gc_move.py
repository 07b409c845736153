"""Runner for the GC relocation unit tests."""

import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "gcmove"

SOURCES = ["anf_pkg.sv", "anf_fifo.sv", "anf_gc_move.sv"]


def run(full, name, test_filter=None):
    runner = get_runner("verilator")
    build = BUILD / name
    runner.build(
        sources=[RTL / s for s in SOURCES] + [HERE / "anf_gc_move_tb.sv"],
        hdl_toplevel="anf_gc_move_tb",
        build_dir=build,
        parameters={"FULL": int(full)},
        build_args=["--assert", "-Wno-fatal", "-O2"],
        always=True,
    )
    runner.test(hdl_toplevel="anf_gc_move_tb", test_module="test_gc_move_unit", test_dir=HERE,
                build_dir=build, results_xml=str(build / "results.xml"),
                extra_env={"GC_MOVE_FULL": str(int(full))}, test_filter=test_filter)


def test_gc_move_ci():
    run(False, "gc_move_ci")


@pytest.mark.long
def test_gc_move_full():
    run(True, "gc_move_full", test_filter="relocate_written_wordlines|padding_failures_and_races")
