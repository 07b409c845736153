"""Program failures that leave a stripe without parity, at the top level"""

import cocotb

from dv.env import onfi
from dv.env.env import AnfEnv
from dv.env.refmodel import BUS_ERROR, OK, STATUS_NAMES, UNCORRECTABLE, WRITE
from gc_tests import CLOSED, FLAGGED_BIT, FREE, RETIRED, free_count, superblock_state, table_entry, wait_commands
from gc_flow_tests import log_entries, read_back
from rebuild_tests import STEP_LEVEL2, STEP_REBUILD, all_counters, expected_changes, peer_reads, rebuild_env
from recovery_tests import ErrorChooser, check_counters, check_returned, codeword_key, counter_changes, log_counters
from top_helpers import (SLOTS_PER_DIE_WORDLINE, OpRecorder, bring_up, classify, delay_programs, event_count,
                         expected_place, on_program, parity_mismatches, stripe_members)

BUS_ERROR_EVENT = 0
PROG_FAIL_EVENT = 5
SLOT_BYTES = 4096
GROWN_VALID_BIT = 63
RESTORE_READS = 6
RESTORE_SETTLE_CYCLES = 2000
QUEUED_WORDLINES = 2
FAILED_PROGRAM_HOLD = 30_000
ALLOCATION_MARGIN = 2000


async def refresh_flagged(env, block):
    return bool(await table_entry(env, "READ_CNT", block) >> FLAGGED_BIT & 1)


async def grown_defects(env):
    """Valid grown-defect entries as (superblock, die, first XORed-out wordline, first wordline without the die)."""
    entries = []
    for index in range(64):
        value = await table_entry(env, "GROWN", index)
        if value >> GROWN_VALID_BIT & 1:
            entries.append((value & 0xFFF, value >> 16 & 0x3F, value >> 32 & 0x3FF, value >> 48 & 0x3FF))
    return entries


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_xor_out_refetch_fail(dut):
    """A data member fails its first program, and the refetch of one of its host slots for the
    XOR-out pass meets SLVERR. The bus-error event is counted and logged, that write returns
    BUS_ERROR, and the superblock is flagged for refresh because its stripe has no parity."""
    env = await bring_up(dut)
    members = stripe_members(env)
    failing_die = members[3]
    block = 0
    env.flash.inject("program_fail", failing_die)
    lpns = env.fresh_lpns(SLOTS_PER_DIE_WORDLINE * env.geometry.dies)
    target = next(index for index in range(len(lpns))
                  if expected_place(env, index, members)[0] == failing_die) + 2
    commands = []
    for index, lpn in enumerate(lpns):
        commands.append(await env.write(lpn, allowed={OK, BUS_ERROR} if index == target else None))
    commands.append(await env.flush())
    dut._log.info("%d writes queued, write %d goes to die %d, which fails its first program", len(lpns), target,
                  failing_die)

    # Plant the fault once the die has taken its data, so only the refetch meets it
    def plant():
        env.data_ram.read_errors.add(commands[target].addr, SLOT_BYTES, 1)

    planted = on_program(env, failing_die, plant)
    await wait_commands(env, commands)
    assert planted, f"die {failing_die} was never programmed"
    dut._log.info("fault planted at cycle %d, %d SLVERR beats answered", planted[0], env.data_ram.read_errors.hits)
    assert env.flash.stats["injected_program_fail"] == 1, "the injected failure never hit a program"
    assert env.data_ram.read_errors.hits == 1, f"{env.data_ram.read_errors.hits} SLVERR beats, expected 1"
    assert commands[target].status == BUS_ERROR, f"{commands[target].name()}: status {commands[target].status}"

    bus_errors = await event_count(env, BUS_ERROR_EVENT)
    program_failures = await event_count(env, PROG_FAIL_EVENT)
    logged = [events for events, _ in await log_entries(env) if events >> BUS_ERROR_EVENT & 1]
    flagged = await refresh_flagged(env, block)
    dut._log.info("bus errors %d, program failures %d, log entries with the bus error %d, refresh flag %d",
                  bus_errors, program_failures, len(logged), flagged)
    assert bus_errors == 1 and program_failures == 1
    assert len(logged) == 1, "the failed refetch wrote no error log entry"
    assert flagged, f"superblock {block} was not flagged for refresh after the failed refetch"
    await read_back(env, lpns, "after the failed refetch")
    env.finish()


async def parity_die_fail_open_stripe(dut, wordlines=3):
    """A data member of wordline 0 that is the parity die of wordline 1 fails its program while
    stripe 1 is open. The parity job of stripe 1 is dropped without a program, the grown defect
    names the die from wordline 2 on, the superblock is flagged for refresh, and every write
    reads back."""
    env = await bring_up(dut)
    members = stripe_members(env)
    failing_die = members[1 % len(members)]
    block = 0
    env.flash.inject("program_fail", failing_die)
    recorder = OpRecorder(env)
    data_members = len(members) - 1
    lpns = env.fresh_lpns(SLOTS_PER_DIE_WORDLINE * data_members * wordlines)
    commands = [await env.write(lpn) for lpn in lpns]
    commands.append(await env.flush())
    dut._log.info("%d writes over %d wordlines, die %d fails its program at wordline 0", len(lpns), wordlines,
                  failing_die)
    await wait_commands(env, commands)
    assert env.flash.stats["injected_program_fail"] == 1, "the injected failure never hit a program"
    assert await event_count(env, PROG_FAIL_EVENT) == 1

    programs = sorted({(target[0], target[1] // onfi.LEVELS) for _, die, target, _ in recorder.of_kind("program")
                       if die == failing_die and target is not None})
    dut._log.info("wordlines programmed on die %d: %s", failing_die, programs)
    assert programs == [(block, 0)], f"die {failing_die} programmed {programs}, expected only wordline 0"

    defects = [entry for entry in await grown_defects(env) if entry[:2] == (block, failing_die)]
    dut._log.info("grown defects of die %d: %s", failing_die, defects)
    assert len(defects) == 1, f"grown defects {defects}"
    _, _, xor_wordline, first_without = defects[0]
    assert xor_wordline == 0, f"first wordline XORed out {xor_wordline}"
    assert first_without >= 2, (f"stripe {first_without} opened without die {failing_die}, so stripe 1 was not "
                                f"open with its parity on the failed die")
    # Check that the record names a stripe opened after the failure, at most one past the writes
    assert first_without <= wordlines, f"stripe {first_without} opened without die {failing_die}, past the writes"
    assert await refresh_flagged(env, block), f"superblock {block} was not flagged for refresh"
    await read_back(env, lpns, "after the parity die failed")
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_parity_die_fail_open_stripe(dut):
    """The parity die failure with writes over wordlines 0 and 1."""
    await parity_die_fail_open_stripe(dut, wordlines=2)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_parity_die_fail_open_stripe_long(dut):
    """The parity die failure with writes over wordlines 0 to 2."""
    await parity_die_fail_open_stripe(dut)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_failed_die_queued_jobs(dut):
    """A data member of wordlines 0 to 2 fails its program at wordline 0 while its jobs of the
    next wordlines wait in its queue. None of them is programmed on the die: each is XORed out
    and written again elsewhere, the parity of every stripe that kept the die as a member is the
    XOR of the other data members, and every write reads back."""
    env = await bring_up(dut)
    members = stripe_members(env)
    failing_die = members[3 % len(members)]
    block = 0
    env.flash.inject("program_fail", failing_die)
    data_members = len(members) - 1
    lpns = env.fresh_lpns(SLOTS_PER_DIE_WORDLINE * data_members * 3)
    commands = [await env.write(lpn) for lpn in lpns]
    commands.append(await env.flush())
    dut._log.info("%d writes over three wordlines, die %d fails its program at wordline 0", len(lpns),
                  failing_die)
    await wait_commands(env, commands)
    assert env.flash.stats["injected_program_fail"] == 1, "the injected failure never hit a program"
    assert await event_count(env, PROG_FAIL_EVENT) == 1

    # Check the programs of the failed die
    programs = sorted({wordline for kind, die, program_block, wordline, *_ in env.flash.log
                       if kind == "program" and die == failing_die and program_block == block})
    dut._log.info("wordlines of superblock %d programmed on die %d: %s", block, failing_die, programs)
    assert programs == [0], f"die {failing_die} programmed wordlines {programs} of superblock {block}"

    # Check the parity of the stripes opened with the die
    defects = [entry for entry in await grown_defects(env) if entry[:2] == (block, failing_die)]
    assert len(defects) == 1, f"grown defects {defects}"
    first_without = defects[0][3]
    dut._log.info("stripes 1 to %d were opened with die %d", first_without - 1, failing_die)
    assert first_without >= 2, f"stripe {first_without} opened without die {failing_die}, no job was queued"
    for wordline in range(1, first_without):
        checked, mismatches = parity_mismatches(env, block, wordline, members)
        dut._log.info("stripe %d: %d parity codewords checked, %d wrong", wordline, checked, len(mismatches))
        assert checked and not mismatches, f"stripe {wordline}: parity mismatches {mismatches[:4]}"
    await read_back(env, lpns, "after the queued jobs of the failed die")
    env.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_free_count_after_restore(dut):
    """Firmware restores half the superblocks as CLOSED and one as RETIRED with intake disabled,
    then frees one of them again. FREE_COUNT counts the FREE entries of SB_STATE on every read
    from the first table write on, while the free pool is rebuilt and after intake is enabled,
    and GC selects no victim while the count stays above GC_START."""
    env = AnfEnv(dut)
    await env.start()
    await env.reset_dut(8)
    await env.wait_ready()
    blocks = env.geometry.blocks
    closed = list(range(0, blocks, 2))
    retired = 1
    freed = closed[-1]
    gc_start = blocks - len(closed) - 3
    states = [FREE] * blocks
    errors = []
    reads = 0

    async def check(label, times=RESTORE_READS):
        nonlocal reads
        expected = states.count(FREE)
        for _ in range(times):
            free = await free_count(env)
            reads += 1
            if free != expected:
                errors.append(f"{label}: FREE_COUNT {free} at cycle {env.cycle()}, expected {expected}")

    async def restore(env):
        table = env.defs["ANF_TBL_SB_STATE"]
        for block in closed:
            await env.write_table(table, [CLOSED | env.geometry.wordlines << 16], start_index=block)
            states[block] = CLOSED
            await check(f"after superblock {block} was restored CLOSED", 2)
        await env.write_table(table, [RETIRED], start_index=retired)
        states[retired] = RETIRED
        await check("after the RETIRED write")
        await env.write_table(table, [FREE], start_index=freed)
        states[freed] = FREE
        await check(f"after superblock {freed} was freed again")

    # Keep GC below the restored free count
    watermark = env.compose("GC_WATERMARK", GC_START=gc_start, GC_STOP=gc_start + 1)
    await env.configure(extra={"GC_WATERMARK": watermark}, restore=restore)
    await check("after intake was enabled")
    await env.cycles(RESTORE_SETTLE_CYCLES)
    await check("later, with no traffic")

    table_states = [await superblock_state(env, block) for block in range(blocks)]
    dut._log.info("%d FREE_COUNT reads, SB_STATE %s, GC_START %d", reads, table_states, gc_start)
    if table_states != states:
        errors.append(f"SB_STATE reads {table_states}, expected {states}")
    gc_count = await env.regs.read("GC_COUNT")
    if gc_count != 0 or env.flash.stats["erases"]:
        errors.append(f"GC_COUNT {gc_count:#x} and {env.flash.stats['erases']} erases with the free count "
                      f"above GC_START")
    assert not errors, "\n".join(errors[:20])
    env.finish()


def first_slot(env, count, members, die, wordline):
    """Index of the first host slot of a fresh superblock on one die and wordline."""
    return next(index for index in range(count)
                if expected_place(env, index, members)[0] == die
                and expected_place(env, index, members)[1] // onfi.LEVELS == wordline)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_no_parity_rebuild(dut):
    """A failed XOR-out refetch leaves stripe 0 without parity. A codeword of another data member
    of that stripe then fails level 1 and level 2: the rebuild fails at once from the stripe
    record, reads no peer, is counted, and the read returns UNCORRECTABLE."""
    steps = STEP_LEVEL2 | STEP_REBUILD
    env, members = await rebuild_env(dut, steps)
    failing_die = members[3]
    dead = members[1]
    block = 0
    env.flash.inject("program_fail", failing_die)
    lpns = env.fresh_lpns(SLOTS_PER_DIE_WORDLINE * (len(members) - 1))
    target = next(index for index in range(len(lpns))
                  if expected_place(env, index, members)[0] == failing_die) + 2
    commands = []
    for index, lpn in enumerate(lpns):
        commands.append(await env.write(lpn, allowed={OK, BUS_ERROR} if index == target else None))
    commands.append(await env.flush())
    dut._log.info("%d writes on members %s, write %d goes to die %d, which fails its first program", len(lpns),
                  members, target, failing_die)

    # Fail the refetch of one slot of the failed die
    def plant():
        env.data_ram.read_errors.add(commands[target].addr, SLOT_BYTES, 1)

    planted = on_program(env, failing_die, plant)
    await wait_commands(env, commands)
    await env.wait_quiet(2000)
    assert planted, f"die {failing_die} was never programmed"
    assert env.flash.stats["injected_program_fail"] == 1, "the injected failure never hit a program"
    assert env.data_ram.read_errors.hits == 1, f"{env.data_ram.read_errors.hits} SLVERR beats, expected 1"
    assert commands[target].status == BUS_ERROR, f"{commands[target].name()}: status {commands[target].status}"
    dut._log.info("refetch failed, superblock %d flagged %d, grown defects %s", block,
                  await refresh_flagged(env, block), await grown_defects(env))

    # Make one codeword of another data member fail level 1 and level 2
    lpn = lpns[first_slot(env, len(lpns), members, dead, 0)]
    key = codeword_key(env, lpn, 0, members)
    chooser = ErrorChooser(env, seed=83)
    dut._log.info("codeword 0 of lpn %d at %s:", lpn, key)
    chooser.inject(key, chooser.beyond_level2(chooser.stored(key)))
    env.model.declare_uncorrectable(lpn, 0)

    # Read it and watch the peers
    before = await all_counters(env)
    started = env.cycle()
    read = await env.read(lpn)
    await env.wait_done([read], 400_000)
    dut._log.info("%s: %s after %d cycles", read.name(), STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(1, steps)
    log_counters(env, changes, expected)
    seen = peer_reads(env, key, started)
    dut._log.info("dies reading block %d page %d plane %d since the read: %s", *key[1:4], seen)
    errors = []
    if read.status != UNCORRECTABLE:
        errors.append(f"{read.name()} returned {STATUS_NAMES[read.status]}, expected UNCORRECTABLE")
    if 0 in read.chunks_written:
        errors.append("the failed codeword's 1 KiB reached the data buffer")
    peers = [die for die in seen if die != dead]
    if peers:
        errors.append(f"dies {peers} read for a rebuild of a stripe without parity")
    wrong = {name: (changes[name], expected.get(name, 0)) for name in changes
             if changes[name] != expected.get(name, 0)}
    if wrong:
        errors.append(f"recovery counters (seen, expected): {wrong}")
    for text in errors:
        dut._log.error("%s", text)
    assert not errors, errors[0]
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_program_fail_queued_jobs(dut):
    """A data member fails its wordline 0 program after a long program time, while its data job of
    wordline 1 waits in its die queue. No program of the superblock reaches that die after the
    failure, every write reads back, and a codeword of wordline 1 on another die is rebuilt."""
    steps = STEP_LEVEL2 | STEP_REBUILD
    env, members = await rebuild_env(dut, steps)
    failing_die = members[3]
    block = 0
    env.flash.inject("program_fail", failing_die, block)
    delayed = delay_programs(env, lambda die, pages: die == failing_die and pages[0][1] == block
                             and pages[0][2] // onfi.LEVELS == 0, FAILED_PROGRAM_HOLD)
    data_members = len(members) - 1
    lpns = env.fresh_lpns(SLOTS_PER_DIE_WORDLINE * data_members * QUEUED_WORDLINES)
    commands = [await env.write(lpn) for lpn in lpns]
    commands.append(await env.flush())
    dut._log.info("%d writes over %d wordlines, die %d fails its wordline 0 program after %d extra cycles",
                  len(lpns), QUEUED_WORDLINES, failing_die, FAILED_PROGRAM_HOLD)

    # Find when the failure lands
    deadline = env.cycle() + 400_000
    while not delayed:
        assert env.cycle() < deadline, f"die {failing_die} never started its wordline 0 program"
        await env.cycles(500)
    failed_at = env.flash.dies[failing_die].inflight.end

    # Check that its wordline 1 job was allocated before it
    await wait_commands(env, commands)
    await env.wait_quiet(2000)
    assert env.flash.stats["injected_program_fail"] == 1, "the injected failure never hit a program"
    last_slot = first_slot(env, len(lpns), members, failing_die, 1) + SLOTS_PER_DIE_WORDLINE - 1
    others = [(entry[1], entry[6]) for entry in env.flash.log
              if entry[0] == "program" and entry[2:4] == (block, 1) and entry[1] != failing_die]
    dut._log.info("program failure at cycle %d, last wordline 1 slot of die %d accepted at cycle %d, "
                  "wordline 1 programs of other dies (die, cycle) %s", failed_at, failing_die,
                  commands[last_slot].accept_cycle, others)
    assert commands[last_slot].accept_cycle + ALLOCATION_MARGIN < failed_at and \
        any(cycle < failed_at for _, cycle in others), "stripe 1 was not allocated before the failure"

    # Check the programs of the failed die
    programs = [(entry[3], entry[6]) for entry in env.flash.log
                if entry[0] == "program" and entry[1:3] == (failing_die, block)]
    late = [wordline for wordline, cycle in programs if cycle > failed_at]
    dut._log.info("programs of die %d in block %d (wordline, cycle): %s", failing_die, block, programs)
    errors = []
    if late:
        errors.append(f"die {failing_die} programmed wordlines {late} of block {block} after its failure")
    defects = [entry for entry in await grown_defects(env) if entry[:2] == (block, failing_die)]
    dut._log.info("grown defects of die %d: %s", failing_die, defects)
    if len(defects) != 1 or defects[0][2] != 0:
        errors.append(f"grown defects {defects}, expected one from wordline 0")

    # Read every write back
    await read_back(env, lpns, "after the failed program")

    # Rebuild a codeword of wordline 1 on another data member
    writes = {command.lpn: command for command in commands if command.op == WRITE}
    dead = members[0]
    lpn = lpns[first_slot(env, len(lpns), members, dead, 1)]
    key = codeword_key(env, lpn, 0, members)
    chooser = ErrorChooser(env, seed=89)
    dut._log.info("codeword 0 of lpn %d at %s:", lpn, key)
    chooser.inject(key, chooser.beyond_level2(chooser.stored(key)))
    before = await all_counters(env)
    started = env.cycle()
    read = await env.read(lpn)
    await env.wait_done([read], 400_000)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(1, steps, "rebuild")
    log_counters(env, changes, expected)
    dut._log.info("%s: %s after %d cycles, dies reading its page %s", read.name(), STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle, peer_reads(env, key, started))
    for text in errors:
        dut._log.error("%s", text)
    assert not errors, errors[0]
    check_returned(env, [read], writes)
    check_counters(changes, expected)
    env.finish()
