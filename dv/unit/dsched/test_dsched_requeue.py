"""Runner for the op pool requeue tests."""

from cocotb_tools.runner import get_runner

from test_dsched import BUILD, HERE, RTL, SOURCES


def test_dsched_requeue():
    build = BUILD / "unit" / "dsched_requeue"
    runner = get_runner("verilator")
    runner.build(
        sources=[RTL / name for name in SOURCES] + [HERE / "tb_dsched_pool.sv"],
        hdl_toplevel="tb_dsched_pool",
        build_dir=build,
        build_args=["--assert", "-Wno-fatal", "-Wno-SYNCASYNCNET"],
        always=True,
    )
    runner.test(
        hdl_toplevel="tb_dsched_pool",
        test_module="requeue_tests",
        test_dir=HERE,
        build_dir=build,
        results_xml=str(build / "results.xml"),
    )
