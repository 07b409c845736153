"""Count edges of the GC tables (cocotb)"""

import cocotb

import test_gc_ctrl
from test_gc_unit import COUNT_MASK, TBL_READS, WATCHDOG_US, finish, ppa_of, start

SATURATING_BLOCK = 3
SHARED_BLOCK = 5
SHARED_CYCLES = 8
WORN_BLOCK = 4
ERASE_MAX = 0xFFFF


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


@cocotb.test(timeout_time=test_gc_ctrl.WATCHDOG_US, timeout_unit="us")
async def erase_count_saturates(dut):
    """An empty closed superblock whose erase count is at its maximum is taken as the victim,
    erased, and keeps that count."""
    env = await test_gc_ctrl.start(dut, 31, start_free=19, stop_free=20, weight=0)
    await env.window_write(test_gc_ctrl.TBL_ERASE, WORN_BLOCK, ERASE_MAX)
    env.model.erase[WORN_BLOCK] = ERASE_MAX
    await env.set_closed(WORN_BLOCK, True)
    env.free = 19
    dut.gc_on.value = 1
    mover = cocotb.start_soon(env.mover())
    await env.run_until_idle(20000)
    mover.cancel()
    dut._log.info("victims %s, erased %s", env.victims, env.released)
    assert WORN_BLOCK in env.released, f"superblock {WORN_BLOCK} was not erased"
    await env.check_tables([WORN_BLOCK])
    test_gc_ctrl.finish(env)
