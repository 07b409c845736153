"""Runner for the map cache unit tests."""

import os
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("ANF_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("ANF_BUILD_DIR", ROOT / "build")) / "unit" / "map"

SOURCES = ["anf_pkg.sv", "anf_fifo.sv", "anf_ram_1r1w.sv", "anf_map_addr.sv", "anf_map_rd.sv",
           "anf_map_wb.sv", "anf_map_mshr.sv", "anf_map_rows.sv", "anf_map_set.sv", "anf_map_out.sv",
           "anf_map_walk.sv", "anf_map.sv"]


def run(full, name, test_filter=None):
    runner = get_runner("verilator")
    build = BUILD / name
    runner.build(
        sources=[RTL / s for s in SOURCES] + [HERE / "anf_map_tb.sv"],
        hdl_toplevel="anf_map_tb",
        build_dir=build,
        parameters={"FULL": int(full)},
        build_args=["--assert", "-Wno-fatal", "-O2"],
        always=True,
    )
    runner.test(hdl_toplevel="anf_map_tb", test_module="test_map_unit", test_dir=HERE, build_dir=build,
                results_xml=str(build / "results.xml"), extra_env={"MAP_FULL": str(int(full))},
                test_filter=test_filter)


def test_map_ci():
    run(False, "map_ci")


@pytest.mark.long
def test_map_full():
    run(True, "map_full", test_filter="hits_misses_and_eviction|random_seed_1")
