"""Runner for the staging slot and give-way tests of the die scheduler."""

from cocotb_tools.runner import get_runner

from test_dsched import BUILD, HERE, RTL, SOURCES


def test_dsched_slots():
    build = BUILD / "unit" / "dsched_slots"
    runner = get_runner("verilator")
    runner.build(
        sources=[RTL / name for name in SOURCES] + [HERE / "tb_dsched.sv"],
        hdl_toplevel="tb_dsched",
        build_dir=build,
        build_args=["--assert", "-Wno-fatal", "-Wno-SYNCASYNCNET"],
        always=True,
    )
    runner.test(
        hdl_toplevel="tb_dsched",
        test_module="dsched_slots_tests",
        test_dir=HERE,
        build_dir=build,
        results_xml=str(build / "results.xml"),
    )
