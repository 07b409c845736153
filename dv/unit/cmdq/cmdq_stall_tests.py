"""Command pipeline stalls"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

OP_WRITE = 1
CAPACITY = 1000
FIRST_LPN = 5
WRITES = 12
STALL_CYCLES = 100
DRAIN_CYCLES = 200


class Ports:
    """Offer writes one after another and count the handshakes of each port."""

    def __init__(self, dut):
        self.dut = dut
        self.accepted = []
        self.binds = 0
        self.allocs = []
        self.early_allocs = 0

    async def step(self, cycles):
        dut = self.dut
        for _ in range(cycles):
            await ReadOnly()
            if int(dut.req_valid.value) and int(dut.req_ready.value):
                self.accepted.append(int(dut.req_lpn.value))
            if int(dut.addr_bind_valid.value) and int(dut.addr_bind_ready.value):
                self.binds += 1
            if int(dut.alloc_req_valid.value) and int(dut.alloc_req_ready.value):
                self.allocs.append(int(dut.alloc_lpn.value))
                if len(self.allocs) > self.binds:
                    self.early_allocs += 1
            await RisingEdge(dut.clk)
            taken = len(self.accepted)
            dut.req_valid.value = int(taken < WRITES)
            dut.req_lpn.value = FIRST_LPN + taken
            dut.req_tag.value = taken


@cocotb.test()
async def bind_backpressure_stall(dut):
    """Writes offered while the staging buffer takes no address bind fill the pipeline and
    then stop at the request port. No allocation request overtakes the bind of its slot.
    Once binds are taken, every write reaches the allocator in acceptance order."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.req_valid.value = 0
    dut.req_op.value = OP_WRITE
    dut.req_lpn.value = FIRST_LPN
    dut.req_tag.value = 0
    dut.lpn_capacity.value = CAPACITY
    dut.addr_bind_ready.value = 0
    dut.alloc_req_ready.value = 1
    dut.map_req_ready.value = 1
    dut.rsp_ready.value = 1
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    ports = Ports(dut)

    # Offer writes with the bind port held
    dut.req_valid.value = 1
    await ports.step(STALL_CYCLES // 2)
    held = len(ports.accepted)
    await ports.step(STALL_CYCLES // 2)
    dut._log.info("bind port held: %d writes taken, %d allocation requests", len(ports.accepted), len(ports.allocs))
    assert 0 < held < WRITES, f"{held} of {WRITES} writes taken with the bind port held"
    assert len(ports.accepted) == held, f"the stalled pipeline took {len(ports.accepted) - held} more writes"
    assert not ports.allocs, f"allocation requests {ports.allocs} sent before any bind"

    # Release the bind port and let the writes drain
    dut.addr_bind_ready.value = 1
    await ports.step(DRAIN_CYCLES)
    dut._log.info("bind port open: %d writes taken, %d binds, %d allocation requests", len(ports.accepted),
                  ports.binds, len(ports.allocs))
    expected = [FIRST_LPN + n for n in range(WRITES)]
    assert ports.accepted == expected, f"writes taken {ports.accepted}"
    assert ports.allocs == expected, f"allocation requests {ports.allocs}, expected {expected}"
    assert ports.early_allocs == 0, f"{ports.early_allocs} allocation requests ahead of their bind"


@cocotb.test()
async def alloc_backpressure_stall(dut):
    """Writes offered while the allocator takes no request stop at the request port once
    the allocation queue and pipeline are full, and all of them reach the allocator in
    order after it opens."""
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.req_valid.value = 0
    dut.req_op.value = OP_WRITE
    dut.req_lpn.value = FIRST_LPN
    dut.req_tag.value = 0
    dut.lpn_capacity.value = CAPACITY
    dut.addr_bind_ready.value = 1
    dut.alloc_req_ready.value = 0
    dut.map_req_ready.value = 1
    dut.rsp_ready.value = 1
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    ports = Ports(dut)

    # Offer writes with the allocation port held
    dut.req_valid.value = 1
    await ports.step(STALL_CYCLES)
    dut._log.info("allocation port held: %d writes taken, %d binds", len(ports.accepted), ports.binds)
    assert not ports.allocs

    # Open the allocation port and let the writes drain
    dut.alloc_req_ready.value = 1
    await ports.step(DRAIN_CYCLES)
    dut._log.info("allocation port open: %d writes taken, %d allocation requests", len(ports.accepted),
                  len(ports.allocs))
    expected = [FIRST_LPN + n for n in range(WRITES)]
    assert ports.accepted == expected, f"writes taken {ports.accepted}"
    assert ports.allocs == expected, f"allocation requests {ports.allocs}, expected {expected}"
