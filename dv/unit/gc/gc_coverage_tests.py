"""Read count edges of the GC tables (cocotb)"""

import cocotb

from test_gc_unit import COUNT_MASK, TBL_READS, WATCHDOG_US, finish, ppa_of, start

SATURATING_BLOCK = 3
SHARED_BLOCK = 5
SHARED_CYCLES = 8


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_count_edges(dut):
    """A read count one below its maximum saturates after further reads, and host and
    recovery reads of one superblock in the same cycles are all counted."""
    env = await start(dut, 7)
    await env.quiet(4)

    # Saturate one read count
    await env.window_write(TBL_READS, SATURATING_BLOCK, COUNT_MASK - 1)
    for _ in range(3):
        dut.read_valid.value = 1
        dut.read_ppa.value = ppa_of(SATURATING_BLOCK, 1)
        env.model.read(SATURATING_BLOCK)
        await env.step()
    dut.read_valid.value = 0
    await env.quiet(8)
    await env.window_read(TBL_READS, SATURATING_BLOCK)
    await env.drain()
    dut._log.info("superblock %d read count saturated at %#x", SATURATING_BLOCK, env.model.reads[SATURATING_BLOCK])

    # Offer host and recovery reads of one superblock together
    taken = 0
    for cycle in range(SHARED_CYCLES):
        assert dut.read_ready.value and dut.recov_read_ready.value, f"cycle {cycle}: a read port is held back"
        dut.read_valid.value = 1
        dut.read_ppa.value = ppa_of(SHARED_BLOCK, cycle)
        dut.recov_read_valid.value = 1
        dut.recov_read_ppa.value = ppa_of(SHARED_BLOCK, cycle + 100)
        env.model.read(SHARED_BLOCK)
        env.model.read(SHARED_BLOCK)
        taken += 2
        await env.step()
    dut.read_valid.value = 0
    dut.recov_read_valid.value = 0
    await env.quiet(8)
    await env.window_read(TBL_READS, SHARED_BLOCK)
    await env.drain()
    dut._log.info("superblock %d counted %d host and recovery reads offered in the same cycles", SHARED_BLOCK,
                  taken)
    finish(env)
