"""Register behaviour that the plan's tests leave unchecked, at the top level"""

import cocotb

from dv.env.refmodel import BUS_ERROR
from top_helpers import bring_up, event_count

EVENT_KINDS = 7
RECOVERY_COUNTERS = ("LEVEL2_ATTEMPTS", "LEVEL2_SUCCESSES", "SWEEP_ATTEMPTS", "SWEEP_SUCCESSES", "SOFT_ATTEMPTS",
                     "SOFT_SUCCESSES", "REBUILD_ATTEMPTS", "REBUILD_SUCCESSES")
LLR_INDEX = 3


async def failing_write(env):
    """One write whose data fetch meets SLVERR on its first beat."""
    command = await env.write(env.fresh_lpns(1)[0], allowed={BUS_ERROR})
    env.data_ram.read_errors.add(command.addr, 32, 1)
    await env.wait_done([command])
    env.data_ram.read_errors.clear()
    assert command.status == BUS_ERROR, f"{command.name()}: status {command.status}, expected BUS_ERROR"


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_register_counters(dut):
    """The log time reads zero while the log is empty, CYCLE_HI holds the upper bits of the
    last CYCLE_LO read, a write clears every event and recovery counter, and a table write
    without AUTO_INC leaves TBL_INDEX where it was."""
    env = await bring_up(dut, backpressure=False)
    defs = env.defs

    # Read the log time and the cycle count with the log empty
    times = [await env.regs.read(name) for name in ("LOG_TIME_LO", "LOG_TIME_HI")]
    env.log.info("LOG_TIME_LO and LOG_TIME_HI read %s with the log empty", times)
    assert times == [0, 0], f"log time {times} with the log empty"
    first = await env.regs.read("CYCLE_LO")
    second = await env.regs.read("CYCLE_LO")
    upper = await env.regs.read("CYCLE_HI")
    env.log.info("CYCLE_LO read %d then %d, CYCLE_HI %d", first, second, upper)
    assert first < second and upper == 0, f"CYCLE_LO {first} then {second}, CYCLE_HI {upper}"

    # Count one bus error, then clear every counter by a write
    await failing_write(env)
    counted = await event_count(env, defs["ANF_EVT_BUS_ERROR"])
    env.log.info("EVENT_COUNT(BUS_ERROR) %d after one failed fetch", counted)
    assert counted == 1, f"EVENT_COUNT(BUS_ERROR) is {counted}, expected 1"
    await env.regs.write("LOG_POP", defs["ANF_LOG_POP_POP_MASK"])
    for kind in range(EVENT_KINDS):
        await env.regs.write(env.regs.element("EVENT_COUNT", kind), 0x1234)
    for name in RECOVERY_COUNTERS:
        await env.regs.write(name, 0x1234)
    left = {f"EVENT_COUNT({kind})": await event_count(env, kind) for kind in range(EVENT_KINDS)}
    left.update({name: await env.regs.read(name) for name in RECOVERY_COUNTERS})
    env.log.info("counters after the clearing writes: %s", left)
    assert not any(left.values()), f"counters not cleared by a write: {left}"

    # Write one LLR entry without AUTO_INC and read it back
    original = env.llr_entries[LLR_INDEX] & defs["ANF_LLR_VALUE_MASK"]
    changed = original ^ 1
    await env.regs.write("TBL_CTRL", defs["ANF_TBL_LLR"])
    await env.regs.write("TBL_INDEX", LLR_INDEX)
    await env.regs.write("TBL_DATA_LO", changed)
    await env.regs.write("TBL_DATA_HI", 0)
    await env.regs.write("TBL_CMD", defs["ANF_TBL_CMD_WRITE_MASK"])
    index = await env.regs.read("TBL_INDEX")
    readback = await env.read_table(defs["ANF_TBL_LLR"], LLR_INDEX)
    env.log.info("TBL_INDEX %d after the write, LLR entry %d reads %#x, written %#x", index, LLR_INDEX,
                 readback, changed)
    assert index == LLR_INDEX, f"TBL_INDEX moved to {index} without AUTO_INC"
    assert readback is not None and readback & defs["ANF_LLR_VALUE_MASK"] == changed, f"LLR entry reads {readback}"
    await env.write_table(defs["ANF_TBL_LLR"], [original], start_index=LLR_INDEX)
    env.finish()
