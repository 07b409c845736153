"""Command queue port tests"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

INPUTS = ["policy", "block_ready", "fatal", "req_valid", "req", "rsp_ready", "map_req_ready", "map_rsp_valid",
          "map_rsp", "alloc_req_ready", "flush_ready", "slot_done_valid", "slot_done", "read_req_ready",
          "addr_bind_ready", "zero_ready", "read_done_valid", "read_done", "fetch_err_valid", "fetch_err"]
COMPLETIONS = ["slot_done", "read_done", "fetch_err"]


@cocotb.test()
async def test_ports_closed_until_running(dut):
    """Completions offered from reset wait for the first cycle after it, then a fetch error is taken."""
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())

    # Offer a completion on every port while reset is held
    dut.fetch_err.value = 5
    for name in COMPLETIONS:
        getattr(dut, f"{name}_valid").value = 1
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    dut._log.info("reset released with a completion offered on each port")

    # Check the first cycle after reset
    await ReadOnly()
    for name in COMPLETIONS:
        ready = int(getattr(dut, f"{name}_ready").value)
        assert ready == 0, f"{name}_ready is {ready} in the first cycle after reset"

    # Check that the fetch error is taken in the next cycle
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.fetch_err_ready.value) == 1, "fetch error not taken once the queue runs"
    dut._log.info("completion ports closed for the first cycle, fetch error taken after it")
