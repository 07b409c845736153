"""Runner for the GC count table and victim control unit tests."""

import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "gc"

SOURCES = ["anf_pkg.sv", "anf_gc_pkg.sv", "anf_fifo.sv", "anf_ram_1r1w.sv", "anf_gc_flags.sv", "anf_gc_tally.sv",
           "anf_gc_reads.sv", "anf_gc_errors.sv", "anf_gc_tree.sv", "anf_gc_counts.sv", "anf_gc_events.sv", "anf_gc_refresh.sv",
           "anf_gc_ctrl.sv", "anf_gc.sv"]


def run(full, name, test_filter=None, test_module="test_gc_unit"):
    runner = get_runner("verilator")
    build = BUILD / name
    runner.build(
        sources=[RTL / s for s in SOURCES] + [HERE / "anf_gc_tb.sv"],
        hdl_toplevel="anf_gc_tb",
        build_dir=build,
        parameters={"FULL": int(full)},
        build_args=["--assert", "-Wno-fatal", "-O2"],
        always=True,
    )
    runner.test(hdl_toplevel="anf_gc_tb", test_module=test_module, test_dir=HERE, build_dir=build,
                results_xml=str(build / "results.xml"), extra_env={"GC_FULL": str(int(full))},
                test_filter=test_filter)


def test_gc_ci():
    run(False, "gc_ci", test_module=["test_gc_unit", "test_gc_ctrl", "test_gc_errors"])


@pytest.mark.long
def test_gc_full():
    run(True, "gc_full", test_filter="init_walk|random_seed_1")


