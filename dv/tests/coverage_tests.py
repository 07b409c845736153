"""Register behaviour, full command slots and error paths, at the top level"""

import cocotb
from cocotb.triggers import RisingEdge

from dv.env import onfi
from dv.env.refmodel import BUS_ERROR, OK, PAGE
from alloc_tests import PROG_FAIL_EVENT, grown_defects
from gc_flow_tests import read_back
from gc_tests import CLOSED, superblock_state, wait_commands
from top_helpers import SLOTS_PER_DIE_WORDLINE, OpRecorder, bring_up, event_count, stripe_members

EVENT_KINDS = 7
RECOVERY_COUNTERS = ("LEVEL2_ATTEMPTS", "LEVEL2_SUCCESSES", "SWEEP_ATTEMPTS", "SWEEP_SUCCESSES", "SOFT_ATTEMPTS",
                     "SOFT_SUCCESSES", "REBUILD_ATTEMPTS", "REBUILD_SUCCESSES")
LLR_INDEX = 3
SLOTS = 1024
EXTRA_COMMANDS = 8
HELD_CYCLES = 1000
FILL_LIMIT = 10_000
HOLD_FILL_TIMEOUT = 20_000
# Dies 0 and 1 are the only good dies of every superblock
TWO_GOOD_DIES = 0x3
FAILURE_LIMIT = 200_000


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


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_slots_full(dut):
    """A write that waits for its program holds the commit of its LPN, and 1,031 trims of
    that LPN queue behind it in the hazard CAM. The block takes the write and 1,023 trims,
    one per command slot, and refuses the rest at the request port. Once the fill timeout
    has programmed the write, every command returns OK and the LPN reads back as zeros."""
    env = await bring_up(dut, fill_timeout=HOLD_FILL_TIMEOUT, backpressure=False)
    lpn = env.fresh_lpns(1)[0]

    # Hold one write, then queue trims of its LPN
    write = await env.write(lpn)
    trims = [await env.trim(lpn) for _ in range(SLOTS + EXTRA_COMMANDS - 1)]
    start = env.cycle()
    while env.frontend.accepted < SLOTS:
        assert env.cycle() - start < FILL_LIMIT, f"only {env.frontend.accepted} commands taken"
        await env.cycles(100)
    env.log.info("%d commands taken after %d cycles", env.frontend.accepted, env.cycle() - start)

    # Count the cycles that offer a request which is not taken
    refused = 0
    for _ in range(HELD_CYCLES):
        await RisingEdge(dut.clk)
        if dut.cmd_req_valid.value and not dut.cmd_req_ready.value:
            refused += 1
    env.log.info("%d of %d cycles offered a request that was not taken, %d commands taken, write done %s",
                 refused, HELD_CYCLES, env.frontend.accepted, write.done.is_set())
    assert env.frontend.accepted == SLOTS, f"{env.frontend.accepted} commands taken with {SLOTS} slots"
    assert refused == HELD_CYCLES, f"the request port took or dropped its offer in {HELD_CYCLES - refused} cycles"

    # Let the fill timeout program the write, and the chain drain
    commands = [write, *trims]
    await env.wait_done(commands)
    failed = [command.name() for command in commands if command.status != OK]
    env.log.info("%d commands returned, %d not OK", len(commands), len(failed))
    assert not failed, f"commands not OK: {failed[:6]}"
    read = await env.read(lpn)
    await env.wait_done([read])
    assert read.status == OK and read.read_data == bytes(PAGE), f"{read.name()}: trimmed LPN does not read zeros"
    env.finish()



@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_superblock_below_minimum(dut):
    """Every superblock has two good dies, and the data member of wordline 0 fails its
    program. Its slots are XORed out and allocated again, the grown defect names the die at
    wordline 0, no further program goes to the die in that superblock, the superblock is
    CLOSED, because one member cannot hold a stripe with parity, and every write returns OK
    and reads back."""
    block = 0

    async def two_dies(env):
        everything = (1 << env.geometry.dies) - 1
        await env.write_table(env.defs["ANF_TBL_BAD_DIE"], [everything & ~TWO_GOOD_DIES] * env.geometry.blocks)

    env = await bring_up(dut, before_intake=two_dies)
    members = stripe_members(env, ((1 << env.geometry.dies) - 1) & ~TWO_GOOD_DIES)
    failing_die = members[1]
    env.flash.inject("program_fail", failing_die, block=block)
    recorder = OpRecorder(env)

    # Write one die wordline of data and wait for the failure
    lpns = env.fresh_lpns(SLOTS_PER_DIE_WORDLINE)
    commands = [await env.write(lpn) for lpn in lpns]
    commands.append(await env.flush())
    dut._log.info("%d writes to superblock %d with members %s, die %d fails its program", len(lpns), block,
                  members, failing_die)
    start = env.cycle()
    while await event_count(env, PROG_FAIL_EVENT) == 0:
        assert env.cycle() - start < FAILURE_LIMIT, f"no program failure after {FAILURE_LIMIT} cycles"
        await env.cycles(500)
    dut._log.info("program failure counted after %d cycles", env.cycle() - start)

    # Flush the slots allocated again and let every write return
    commands.append(await env.flush())
    await wait_commands(env, commands)
    failed = [command.name() for command in commands if command.status != OK]
    assert not failed, f"commands not OK: {failed[:6]}"
    assert env.flash.stats["injected_program_fail"] == 1, "the injected failure never hit a program"

    # Check the grown defect, the programs of the die and the state
    defects = [entry for entry in await grown_defects(env) if entry[:2] == (block, failing_die)]
    programs = sorted({target[1] // onfi.LEVELS for _, die, target, _ in recorder.of_kind("program")
                       if die == failing_die and target is not None and target[0] == block})
    state = await superblock_state(env, block)
    dut._log.info("grown defects %s, wordlines of die %d programmed in superblock %d %s, state %d", defects,
                  failing_die, block, programs, state)
    assert len(defects) == 1 and defects[0][2] == 0, f"grown defects {defects}"
    assert programs == [0], f"die {failing_die} programmed wordlines {programs} of superblock {block}"
    assert state == CLOSED, f"superblock {block} in state {state}, expected CLOSED"
    await read_back(env, lpns, "after the superblock lost a member")
    env.finish()
