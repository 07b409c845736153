"""Erase failures, refresh and steady GC of anf_top_ci"""

import collections

import numpy as np

import cocotb

from dv.env import onfi
from dv.env.regs import parse_header
from dv.env.refmodel import FLUSH, OK, READ, TRIM, WRITE
from dv.models import ldpc_bf
from gc_tests import (CLOSED, FLAGGED_BIT, FREE, OPEN, PAIR, RETIRED, STALL_CYCLES, MediaWatch, check_map, finish,
                      free_count, gc_bring_up, gc_counts, gc_status, place_of, set_watermarks, start_gc,
                      superblock_state, table_entry, wait_commands, wait_erased, wait_until)
from recovery_tests import ErrorChooser
from top_helpers import SLOTS_PER_DIE_WORDLINE, event_count, resume_intake

ERASE_FAIL_EVENT = 4
PENDING_ROW = 1 << 12
STREAM_BIT = 2
GC_STATE_IDLE = 0
MOVING_STATES = (2, 3, 4)
SHORT_FILL_TIMEOUT = 8000
COUNT_MASK = 0xFFFFFF
CANDIDATE_SETTLE_CYCLES = 1000

# Programs wait behind every queued GC read until they age, so a short limit keeps host writes
# moving while a victim is read
AGE_LIMIT = 30_000


def slots(env, block, wordlines):
    return wordlines * (len(env.members[block]) - 1) * SLOTS_PER_DIE_WORDLINE


def everything(env):
    return (1 << env.geometry.dies) - 1


async def bad_rows(env, block):
    frozen = await table_entry(env, "BAD_DIE", block)
    pending = await table_entry(env, "BAD_DIE", block | PENDING_ROW)
    return frozen, pending


async def set_register(env, name, value):
    """Write a policy register with intake disabled, as firmware must."""
    control = await env.regs.read("CTRL")
    await env.regs.write("CTRL", 0)
    await env.regs.write(name, value)
    await env.regs.write("CTRL", control)


async def gc_state(env):
    status = await env.regs.read("GC_STATUS")
    return (status & env.defs["ANF_GC_STATUS_STATE_MASK"]) >> env.defs["ANF_GC_STATUS_STATE_SHIFT"]


async def log_entries(env):
    """Pop the whole error log, oldest first, as (events, cycle)."""
    entries = []
    count = await env.regs.read("LOG_STATUS") & env.defs["ANF_LOG_STATUS_COUNT_MASK"]
    for _ in range(count):
        events = await env.regs.read("LOG_EVENTS")
        cycle = await env.regs.read("LOG_TIME_LO")
        entries.append((events, cycle))
        await env.regs.write("LOG_POP", env.defs["ANF_LOG_POP_POP_MASK"])
    return entries


async def read_back(env, lpns, label):
    """Read every LPN and compare with the model's content right away."""
    reads = [await env.read(lpn) for lpn in lpns]
    await wait_commands(env, reads)
    errors = []
    for read in reads:
        expected = env.model.expected_content(read.lpn)
        wanted = bytes(4096) if expected is None else expected.data
        if read.status != OK or read.read_data != wanted:
            errors.append(f"{read.name()}: status {read.status}, "
                          f"{'right' if read.read_data == wanted else 'wrong'} data")
    for text in errors[:8]:
        env.log.error("%s: %s", label, text)
    assert not errors, f"{label}: {len(errors)} of {len(reads)} reads wrong, first: {errors[0]}"
    env.log.info("%s: %d reads returned the latest data", label, len(reads))


async def wait_gc_idle(env, what):
    """Stop intake, so GC finishes its victim and selects no other, and wait for IDLE."""
    await env.regs.write("CTRL", 0)

    async def idle():
        return await gc_state(env) == GC_STATE_IDLE

    await wait_until(env, idle, what, stall_cycles=max(STALL_CYCLES, env.watchdog_window))


# Erase failure
async def gc_erase_fail(dut, wordlines):
    """Two victims whose erase fails on one die each: the die goes into the new frozen row,
    the pending row is cleared, the erase-fail event is counted and logged, a victim left with
    one good die is RETIRED, the other returns FREE, and every live LPN reads back."""
    rows = {0: (0, 1, 2), 1: PAIR}
    failures = {0: 1, 1: 0}
    groups = {}

    def drive(env, restored):
        for block, share in ((0, 12), (1, 16)):
            group = env.fresh_lpns(slots(env, block, wordlines))
            groups[block] = group
            restored.superblock(block, group, set(group[::share]), wordlines=wordlines)

    env = await gc_bring_up(dut, rows=rows, drive=drive, fill_timeout=SHORT_FILL_TIMEOUT)
    lpns = groups[0] + groups[1]
    live = groups[0][::12] + groups[1][::16]
    env.watch = MediaWatch(env, lpns)
    old_rows = {block: everything(env) & ~sum(1 << member for member in rows[block]) for block in rows}
    for block, die in failures.items():
        env.flash.inject("erase_fail", die, block)
        dut._log.info("superblock %d on dies %s, %d live: its erase fails on die %d", block, rows[block],
                      sum(1 for lpn in live if lpn in groups[block]), die)
    events_before = await event_count(env, ERASE_FAIL_EVENT)
    await check_map(env, lpns, "before GC")

    await start_gc(env)

    async def both_done():
        states = [await superblock_state(env, block) for block in failures]
        erased = env.watch.erased_blocks()
        return all(state in (FREE, RETIRED) for state in states) and \
            all(erased.get(block) == set(rows[block]) for block in failures)

    await wait_until(env, both_done, "erase of both victims")
    dut._log.info("%s", await gc_status(env))
    assert env.flash.stats["injected_erase_fail"] == len(failures), \
        f"{env.flash.stats['injected_erase_fail']} erase failures injected, {len(failures)} planned"

    errors = []
    for block, expected in ((0, FREE), (1, RETIRED)):
        state = await superblock_state(env, block)
        if state != expected:
            errors.append(f"superblock {block}: state {state} after its erase, expected {expected}")
    for block, die in failures.items():
        frozen, pending = await bad_rows(env, block)
        expected = old_rows[block] | 1 << die
        erase_count = await table_entry(env, "ERASE_CNT", block) & 0xFFFF
        reads_since = await table_entry(env, "READ_CNT", block)
        dut._log.info("superblock %d: frozen row %#x (expected %#x), pending row %#x, ERASE_CNT %d, READ_CNT %#x",
                      block, frozen, expected, pending, erase_count, reads_since)
        if frozen != expected:
            errors.append(f"superblock {block}: frozen row {frozen:#x}, expected {expected:#x}")
        if pending:
            errors.append(f"superblock {block}: pending row {pending:#x} after the erase, expected 0")
        if erase_count != 1:
            errors.append(f"superblock {block}: ERASE_CNT {erase_count}, expected 1")
        if reads_since:
            errors.append(f"superblock {block}: READ_CNT {reads_since:#x} after the erase, expected 0")

    # Check the event counter, interrupt status and log
    events = await event_count(env, ERASE_FAIL_EVENT) - events_before
    status = await env.regs.read("INT_STATUS")
    logged = [entry for entry in await log_entries(env) if entry[0] >> ERASE_FAIL_EVENT & 1]
    dut._log.info("erase-fail events %d, INT_STATUS %#x, %d log entries with the erase-fail bit", events, status,
                  len(logged))
    if events != len(failures):
        errors.append(f"EVENT_COUNT[{ERASE_FAIL_EVENT}] rose by {events}, expected {len(failures)}")
    if not status >> ERASE_FAIL_EVENT & 1:
        errors.append(f"INT_STATUS {status:#x} without the erase-fail bit")
    if len(logged) != len(failures):
        errors.append(f"{len(logged)} log entries with the erase-fail bit, expected {len(failures)}")

    # Check the free pool against the states
    states = [await superblock_state(env, block) for block in range(env.geometry.blocks)]
    free = await free_count(env)
    erased, parked = await gc_counts(env)
    dut._log.info("states %s, FREE_COUNT %d, GC_COUNT %d erased, %d parked", states, free, erased, parked)
    if free != states.count(FREE):
        errors.append(f"FREE_COUNT {free}, {states.count(FREE)} superblocks FREE")
    if not erased or parked:
        errors.append(f"GC_COUNT {erased} erased, {parked} parked")
    for text in errors:
        dut._log.error("%s", text)
    assert not errors, errors[0]

    await read_back(env, live, "live LPNs after the failed erases")
    await check_map(env, lpns, "after GC")
    finish(env)


# GC reads the whole written part of a victim, so the victims are written at few wordlines
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_erase_fail(dut):
    """The failed erases with each victim written at one wordline."""
    await gc_erase_fail(dut, wordlines=1)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_erase_fail_long(dut):
    """The failed erases with each victim written at three wordlines."""
    await gc_erase_fail(dut, wordlines=3)


# Refresh
def corrected_pattern(env, key, count, seed):
    """count raw errors in one stored codeword that the level-1 model corrects exactly,
    flipping count bits."""
    chooser = ErrorChooser(env, seed)
    word = chooser.stored(key)
    rng = np.random.default_rng(seed)
    for _ in range(50):
        positions = np.sort(rng.choice(onfi.CW_BYTES * 8, count, replace=False))
        raw = word.copy()
        raw[positions] ^= 1
        result = ldpc_bf.decode(raw)
        if result.converged and result.errors == count and (np.ravel(result.word) == word).all():
            return positions
    raise AssertionError(f"no {count}-bit pattern that level 1 corrects")


def codeword_place(env, lpn):
    die, block, page, plane, slot = place_of(env, lpn)
    return die, block, page, plane, 4 * slot


async def refresh_flags(env, blocks):
    entries = [await table_entry(env, "READ_CNT", block) for block in blocks]
    return [entry >> FLAGGED_BIT & 1 for entry in entries], [entry & COUNT_MASK for entry in entries]


async def gc_refresh(dut, victims):
    """Superblocks are flagged by read disturb, by a level-1 decode that corrects REFRESH_ERRORS
    bits and by a read that escalates to level 2, and not by a decode that corrects fewer. GC
    takes the first flagged superblocks in flag order, ahead of the superblock with the lowest
    valid count, and each one's data reads back right after its erase."""
    disturb_limit = 10
    refresh_errors = 12
    disturbed, corrected, escalated, quiet = range(4)
    blocks = [disturbed, corrected, escalated, quiet]
    live_counts = {disturbed: 16, corrected: 16, escalated: 16, quiet: 4}
    groups = {}

    # GC reads the whole written part of a victim, so three wordlines keep the test short
    wordlines = 3

    def drive(env, restored):
        for block in blocks:
            group = env.fresh_lpns(slots(env, block, wordlines))
            groups[block] = group
            restored.superblock(block, group, set(group[::len(group) // live_counts[block]]), wordlines=wordlines)

    settings = {"READ_DISTURB_LIMIT": disturb_limit, "REFRESH_ERRORS": refresh_errors}
    env = await gc_bring_up(dut, drive=drive, settings=settings, fill_timeout=SHORT_FILL_TIMEOUT)
    for name, value in settings.items():
        readback = await env.regs.read(name)
        assert readback == value, f"{name} reads {readback}, written {value}"
    lpns = [lpn for block in blocks for lpn in groups[block]]
    live = {block: groups[block][::len(groups[block]) // live_counts[block]] for block in blocks}
    env.watch = MediaWatch(env, lpns)

    # Damage one live codeword in three superblocks
    targets = {corrected: live[corrected][3], escalated: live[escalated][5], quiet: live[quiet][1]}
    chooser = ErrorChooser(env, 7)
    for block, lpn in targets.items():
        key = codeword_place(env, lpn)
        if block == escalated:
            positions, iterations = chooser.level2_pattern(chooser.stored(key))
            text = f"{len(positions)} bits for level 2 ({iterations} iterations)"
        else:
            count = refresh_errors + 8 if block == corrected else refresh_errors // 2
            positions = corrected_pattern(env, key, count, 11 + block)
            text = f"{count} bits that level 1 corrects"
        chooser.inject(key, positions)
        dut._log.info("superblock %d: lpn %d codeword 0 at %s gets %s", block, lpn, key, text)

    async def read_step(lpn, times, label):
        reads = [await env.read(lpn) for _ in range(times)]
        await wait_commands(env, reads)
        flags, counts = await refresh_flags(env, blocks)
        dut._log.info("%s: status %s, refresh flags %s, read counts %s", label, {read.status for read in reads},
                      flags, counts)
        return flags, counts

    # Set the flags one at a time, and go on after a wrong flag so the service order is seen too
    errors = []
    level2_before = await env.regs.read("LEVEL2_ATTEMPTS")
    flags, counts = await read_step(live[disturbed][0], disturb_limit - 1, f"{disturb_limit - 1} reads of "
                                    f"superblock {disturbed}")
    if flags != [0, 0, 0, 0] or counts[disturbed] != disturb_limit - 1:
        errors.append(f"flags {flags}, READ_CNT {counts[disturbed]} after {disturb_limit - 1} reads")
    flags, counts = await read_step(live[disturbed][0], 1, "one more read")
    if flags != [1, 0, 0, 0] or counts[disturbed] != disturb_limit:
        errors.append(f"flags {flags}, READ_CNT {counts[disturbed]} after {disturb_limit} reads")
    flags, _ = await read_step(targets[corrected], 1, f"read correcting {refresh_errors + 8} bits")
    level2 = await env.regs.read("LEVEL2_ATTEMPTS") - level2_before
    if level2:
        errors.append(f"{level2} level-2 decodes for a codeword that level 1 corrects")
    if flags[corrected] != 1:
        errors.append(f"flags {flags} after a level-1 decode that corrected {refresh_errors + 8} bits, "
                      f"REFRESH_ERRORS {refresh_errors}")
    flags, _ = await read_step(targets[escalated], 1, "read escalating to level 2")
    level2 = await env.regs.read("LEVEL2_ATTEMPTS") - level2_before
    if level2 != 1:
        errors.append(f"{level2} level-2 decodes for one codeword beyond level 1")
    if flags[escalated] != 1:
        errors.append(f"flags {flags} after a read that escalated to level 2")
    flags, _ = await read_step(targets[quiet], 1, f"read correcting {refresh_errors // 2} bits")
    if flags[quiet] != 0:
        errors.append(f"flags {flags} after a level-1 decode below REFRESH_ERRORS")

    # Raise the limit again, so the reads of moved data flag no GC superblock
    await set_register(env, "READ_DISTURB_LIMIT", env.defs["ANF_READ_DISTURB_LIMIT_RESET"])
    population = await check_map(env, lpns, "before GC")
    assert population[quiet] == min(population.values()), f"valid counts {dict(population)}"
    order = [disturbed, corrected][:victims]
    dut._log.info("valid counts %s, expected first victims %s", dict(sorted(population.items())), order)

    # Stop GC once the second victim is selected, because the flags decide only the first choices
    trigger = env.cycle()
    await start_gc(env)
    served = []
    for position in range(len(order)):
        async def selected():
            status = await env.regs.read("GC_STATUS")
            victim = status & env.defs["ANF_GC_STATUS_VICTIM_MASK"]
            return victim not in served and await gc_state(env) in MOVING_STATES

        await wait_until(env, selected, f"victim {position + 1} selected")
        victim = await env.regs.read("GC_STATUS") & env.defs["ANF_GC_STATUS_VICTIM_MASK"]
        served.append(victim)
        dut._log.info("victim %d is superblock %d", position + 1, victim)
        if position == len(order) - 1:
            await set_watermarks(env, gc_start=0, gc_stop=1)
        await wait_erased(env, victim)
        entry = await table_entry(env, "READ_CNT", victim)
        if entry:
            errors.append(f"superblock {victim}: READ_CNT {entry:#x} after its erase")
        if victim in live:
            await read_back(env, live[victim], f"superblock {victim} right after its erase")

    await wait_gc_idle(env, f"GC idle after {victims} victims")
    page_reads = env.watch.page_reads(trigger)
    erased = sorted(env.watch.erased_blocks())
    dut._log.info("first GC page read %s, victims %s, superblocks erased %s",
                  page_reads[0] if page_reads else None, served, erased)
    if not page_reads or page_reads[0][2] != disturbed:
        errors.append(f"the first GC read is {page_reads[:1]}, not of superblock {disturbed}")
    if served != order:
        errors.append(f"victims {served}, expected {order} ahead of superblock {quiet} with the lowest "
                      f"valid count")
    if erased != sorted(served):
        errors.append(f"superblocks {erased} erased, victims {served}")
    for text in errors:
        dut._log.error("%s", text)
    assert not errors, f"{len(errors)} refresh errors, first: {errors[0]}"
    await check_map(env, lpns, "after GC")
    finish(env)


# Each victim takes about 250,000 cycles to move, so the CI form stops GC after the first
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_refresh(dut):
    """The refresh flags, with GC serving the read-disturbed superblock first."""
    await gc_refresh(dut, victims=1)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_refresh_long(dut):
    """The refresh flags, with GC serving the two first flagged superblocks in flag order."""
    await gc_refresh(dut, victims=2)


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_refresh_flag_dropped_at_erase(dut):
    """The last GC reads of a victim correct REFRESH_ERRORS bits, so its refresh flag is raised
    while it is relocated. The erase clears the flag for good, and once the superblock is a
    candidate again, GC takes an empty superblock with a lower score ahead of it."""
    refresh_errors = 12
    victim = 0
    group = []

    def drive(env, restored):
        group.extend(env.fresh_lpns(slots(env, victim, 1)))
        restored.superblock(victim, group, {group[0], group[12]}, wordlines=1)

    env = await gc_bring_up(dut, drive=drive, settings={"REFRESH_ERRORS": refresh_errors},
                            fill_timeout=SHORT_FILL_TIMEOUT)
    env.watch = MediaWatch(env, group)
    live = [group[0], group[12]]

    # Damage the codewords that GC reads last
    chooser = ErrorChooser(env, 13)
    for index in (len(group) - 2, len(group) - 1):
        die, block, page, plane, position = codeword_place(env, group[index])
        for cw_index in range(4):
            key = (die, block, page, plane, position + cw_index)
            chooser.inject(key, corrected_pattern(env, key, refresh_errors + 8, 17 + 4 * index + cw_index))
    dut._log.info("last two slots of superblock %d carry %d corrected bits in every codeword", victim,
                  refresh_errors + 8)

    # Run GC on the victim and watch its flag until the erase
    await start_gc(env)
    flagged_at = None
    errors = []
    start = env.cycle()
    while True:
        entry = await table_entry(env, "READ_CNT", victim)
        if entry >> FLAGGED_BIT & 1 and flagged_at is None:
            flagged_at = env.cycle()
        if env.watch.erased_blocks().get(victim) == set(env.members[victim]) and \
                await superblock_state(env, victim) == FREE:
            break
        assert env.cycle() - start < 400_000, f"superblock {victim} not erased ({await gc_status(env)})"
        await env.cycles(200)
    erased_at = max(cycle for cycle, _, block in env.watch.erases if block == victim)
    dut._log.info("flag of superblock %d seen at cycle %s, erase sent at cycle %d", victim, flagged_at, erased_at)
    for label in ("right after the erase", "2,000 cycles later"):
        entry = await table_entry(env, "READ_CNT", victim)
        dut._log.info("READ_CNT of superblock %d %s: %#x", victim, label, entry)
        if entry:
            errors.append(f"READ_CNT of superblock {victim} reads {entry:#x} {label}, expected 0")
        await env.cycles(2000)

    # Make the victim and an unused superblock candidates again
    await wait_gc_idle(env, "GC idle after the victim")
    states = [await superblock_state(env, block) for block in range(env.geometry.blocks)]
    other = max(block for block, state in enumerate(states) if state == FREE and block != victim)
    for block in (victim, other):
        await env.write_table(env.defs["ANF_TBL_SB_STATE"], [CLOSED], start_index=block)
    scores = {}
    weight = await env.regs.read("GC_POLICY") & env.defs["ANF_GC_POLICY_WEAR_WEIGHT_MASK"]
    for block in (victim, other):
        valid = await table_entry(env, "VALID_CNT", block) & COUNT_MASK
        erases = await table_entry(env, "ERASE_CNT", block) & 0xFFFF
        scores[block] = valid + weight * erases
        dut._log.info("superblock %d restored CLOSED without data: VALID_CNT %d, ERASE_CNT %d, score %d", block,
                      valid, erases, scores[block])
    assert scores[other] < scores[victim], f"scores {scores} do not put superblock {other} first"

    # Give GC time to take in both state writes before intake is enabled. Without the pause GC
    # once took the first superblock written before it saw the second.
    await env.cycles(CANDIDATE_SETTLE_CYCLES)
    trigger = env.cycle()
    await resume_intake(env)

    def first_erases():
        found = {}
        for cycle, _, block in env.watch.erases:
            if cycle >= trigger and block in (victim, other):
                found.setdefault(block, cycle)
        return found

    async def both_erased():
        return len(first_erases()) == 2 and all([await superblock_state(env, block) == FREE
                                                 for block in (victim, other)])

    await wait_until(env, both_erased, f"erase of superblocks {other} and {victim}", limit_cycles=200_000)
    order = sorted(first_erases(), key=first_erases().get)
    dut._log.info("erase order %s, expected %s", order, [other, victim])
    if order != [other, victim]:
        errors.append(f"superblock {victim} was taken ahead of superblock {other} with the lower score")
    entry = await table_entry(env, "READ_CNT", victim)
    if entry:
        errors.append(f"READ_CNT of superblock {victim} reads {entry:#x} after its second erase")
    for text in errors:
        dut._log.error("%s", text)
    assert not errors, errors[0]
    await read_back(env, live, "live LPNs of the victim")
    finish(env)


@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_refresh_errors_zero(dut):
    """With REFRESH_ERRORS at 0, level-1 decodes with corrected bits flag nothing, while the read
    count and a read that escalates to level 2 still flag their superblocks."""
    disturb_limit = 4
    corrected_bits = 20
    corrected, disturbed, escalated = range(3)
    blocks = [corrected, disturbed, escalated]
    groups = {}

    def drive(env, restored):
        for block in blocks:
            group = env.fresh_lpns(slots(env, block, 1))
            groups[block] = group
            restored.superblock(block, group, set(group), wordlines=1)

    settings = {"READ_DISTURB_LIMIT": disturb_limit, "REFRESH_ERRORS": 0}
    env = await gc_bring_up(dut, drive=drive, settings=settings)
    env.watch = MediaWatch(env, [lpn for block in blocks for lpn in groups[block]])
    errors = []
    for name, value in settings.items():
        readback = await env.regs.read(name)
        dut._log.info("%s reads %d", name, readback)
        if readback != value:
            errors.append(f"{name} reads {readback}, written {value}")

    # Damage one codeword for level 1 and one for level 2
    chooser = ErrorChooser(env, 19)
    key = codeword_place(env, groups[corrected][0])
    chooser.inject(key, corrected_pattern(env, key, corrected_bits, 23))
    key = codeword_place(env, groups[escalated][0])
    positions, iterations = chooser.level2_pattern(chooser.stored(key))
    chooser.inject(key, positions)
    dut._log.info("superblock %d gets %d bits for level 1, superblock %d %d bits for level 2 (%d iterations)",
                  corrected, corrected_bits, escalated, len(positions), iterations)

    async def read_step(lpn, times, label, expected_flags):
        reads = [await env.read(lpn) for _ in range(times)]
        await wait_commands(env, reads)
        flags, counts = await refresh_flags(env, blocks)
        dut._log.info("%s: status %s, refresh flags %s (expected %s), read counts %s", label,
                      sorted({read.status for read in reads}), flags, expected_flags, counts)
        if flags != expected_flags:
            errors.append(f"refresh flags {flags} after {label}, expected {expected_flags}")

    level2_before = await env.regs.read("LEVEL2_ATTEMPTS")
    await read_step(groups[corrected][0], 1, f"a level-1 decode correcting {corrected_bits} bits", [0, 0, 0])
    await read_step(groups[corrected][1], 1, "a clean read of the same superblock", [0, 0, 0])
    await read_step(groups[disturbed][0], disturb_limit - 1, f"{disturb_limit - 1} clean reads", [0, 0, 0])
    await read_step(groups[disturbed][0], 1, "the read that reaches READ_DISTURB_LIMIT", [0, 1, 0])
    await read_step(groups[escalated][0], 1, "a read that escalates to level 2", [0, 1, 1])
    level2 = await env.regs.read("LEVEL2_ATTEMPTS") - level2_before
    dut._log.info("level-2 decodes %d", level2)
    if level2 != 1:
        errors.append(f"{level2} level-2 decodes, expected 1")
    for text in errors:
        dut._log.error("%s", text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
    finish(env)


# Steady host writes
class PoolWatch:
    """Reads the testbench's free-pool monitor, which sees the free count in every cycle and
    judges every superblock take against HOST_STALL and GC_RESERVED as it happens."""

    def __init__(self, env):
        self.dut = env.dut
        self.log = env.log
        self.env = env
        self.takes = self.counts()
        self.last = None

    def counts(self):
        return {"host": int(self.dut.pool_host_takes.value), "gc": int(self.dut.pool_gc_takes.value)}

    def update(self):
        current = self.counts()
        for stream in ("gc", "host"):
            if current[stream] > self.takes[stream]:
                self.last = stream
        if current != self.takes:
            self.log.info("cycle %d: takes so far %s, lowest free count %d", self.env.cycle(), current,
                          self.lowest)
        self.takes = current

    @property
    def lowest(self):
        return int(self.dut.pool_free_lowest.value)

    @property
    def early(self):
        return int(self.dut.pool_early_takes.value), int(self.dut.pool_early_free.value)


async def steady_writes(dut, turns):
    """Host writes over a small LPN range without pause, with four superblocks in circulation
    and the rest retired, until the pool has turned over the given number of times."""
    circulating = 4
    host_stall, gc_reserved, gc_start, gc_stop = 2, 1, 2, 3
    working_set = 64
    in_flight_limit = 48
    rows = {block: PAIR if block < circulating else () for block in range(onfi.CI_GEOMETRY.blocks)}

    def drive(env, restored):
        restored.retired.update(range(circulating, env.geometry.blocks))

    # Keep the reset FILL_TIMEOUT, because moves trickle in while a victim is read, and a short
    # timeout fills GC superblocks with padding as fast as victims are erased. GC pads its own
    # last die wordline of each victim. Host writes may still wait for the timeout, so the
    # watchdog window is widened past it.
    fill_timeout = parse_header()["ANF_FILL_TIMEOUT_RESET"]
    env = await gc_bring_up(dut, rows=rows, drive=drive, fill_timeout=fill_timeout, settings={"AGE_LIMIT": AGE_LIMIT})
    env.watchdog_window = fill_timeout + 100_000
    await set_watermarks(env, gc_start=gc_start, gc_stop=gc_stop, host_stall=host_stall, gc_reserved=gc_reserved)
    free = await free_count(env)
    dut._log.info("FREE_COUNT %d after retiring superblocks %d to %d", free, circulating, env.geometry.blocks - 1)
    assert free == circulating, f"FREE_COUNT {free} with {circulating} superblocks in circulation"
    pool = env.fresh_lpns(working_set)
    env.watch = MediaWatch(env, pool)
    watch = PoolWatch(env)

    # Keep writes queued, and stop on a host take, so the writes still queued fit in the new host superblock
    goal = turns * circulating
    issued = []
    start = env.cycle()
    limit_cycles = 12_000_000
    next_report = start + 100_000
    while sum(watch.takes.values()) < goal or watch.last != "host":
        if env.failure:
            raise AssertionError(env.failure)
        assert env.cycle() - start < limit_cycles, f"{watch.takes} takes after {limit_cycles} cycles"
        if sum(1 for command in issued[-2 * in_flight_limit:] if not command.done.is_set()) < in_flight_limit:
            issued.append(await env.write(pool[int(env.rng.integers(working_set))]))
        else:
            await env.cycles(200)
        watch.update()
        if env.cycle() >= next_report:
            dut._log.info("%d writes issued, %d responded, takes %s, lowest free count %d, %s", len(issued),
                          env.frontend.responses, watch.takes, watch.lowest, await gc_status(env))
            next_report += 100_000
    issued.append(await env.flush())
    await wait_commands(env, issued)
    erased, parked = await gc_counts(env)
    early, early_free = watch.early
    watch.update()
    dut._log.info("%d writes in %d cycles, takes %s, %d victims erased, lowest free count %d, %d host takes "
                  "at or below the host floor", len(issued) - 1, env.cycle() - start, watch.takes, erased,
                  watch.lowest, early)

    errors = []
    if watch.lowest < 1:
        errors.append(f"free count fell to {watch.lowest}")
    if early:
        errors.append(f"host took a superblock {early} times at or below HOST_STALL {host_stall} and GC_RESERVED "
                      f"{gc_reserved}, first at free count {early_free}")
    if not watch.takes["gc"]:
        errors.append("the GC stream never took a superblock")
    for text in errors:
        dut._log.error("%s", text)
    assert not errors, errors[0]

    await wait_gc_idle(env, "GC idle after the writes")
    await check_map(env, pool, "after the writes")
    await read_back(env, pool, "working set")
    finish(env)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_gc_steady_writes(dut):
    """Steady host writes with GC over one turn of a pool of four superblocks: the free count
    stays above zero, and the host stream takes a superblock only above HOST_STALL."""
    await steady_writes(dut, turns=1)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_gc_steady_writes_long(dut):
    """The same over three turns of the pool."""
    await steady_writes(dut, turns=3)


# Random mix with GC active
async def random_mix(dut, phases, wordlines=4, commands_per_phase=80):
    """Random reads, writes, trims and flushes in phases while GC relocates and erases two
    restored superblocks, then the host superblocks that close."""
    restored_blocks = 2
    pool = []

    # Each superblock holds half of the pool live, between as many stale slots
    pool_size = SLOTS_PER_DIE_WORDLINE * wordlines
    half = pool_size // 2

    def drive(env, restored):
        pool.extend(env.fresh_lpns(pool_size))
        size = slots(env, 0, wordlines)
        for block, live in enumerate((pool[:half], pool[half:])):
            stale = env.fresh_lpns(size - len(live))
            lpns = [lpn for pair in zip(live, stale) for lpn in pair] + stale[len(live):]
            restored.superblock(block, lpns, set(live), wordlines=wordlines)

    env = await gc_bring_up(dut, drive=drive, fill_timeout=SHORT_FILL_TIMEOUT, backpressure=True,
                            settings={"AGE_LIMIT": AGE_LIMIT})
    env.watch = MediaWatch(env, pool)
    await check_map(env, pool, "restored drive")
    await start_gc(env)
    for phase in range(phases):
        commands = []
        mix = collections.Counter()
        for index in range(commands_per_phase):
            choice = env.rng.random()
            lpn = pool[int(env.rng.integers(pool_size))]
            if choice < 0.35:
                commands.append(await env.write(lpn))
            elif choice < 0.80:
                commands.append(await env.read(lpn))
            elif choice < 0.95:
                commands.append(await env.trim(lpn))
            else:
                commands.append(await env.flush())
            mix[commands[-1].op] += 1
            if index % 40 == 39:
                dut._log.info("phase %d: %d commands queued, %d responded, %s", phase, index + 1,
                              env.frontend.responses, await gc_status(env))
        commands.append(await env.flush())
        await wait_commands(env, commands)
        erased, _ = await gc_counts(env)
        dut._log.info("phase %d done: %d writes, %d reads, %d trims, %d flushes, %d victims erased so far", phase,
                      mix[WRITE], mix[READ], mix[TRIM], mix[FLUSH], erased)
        await wait_gc_idle(env, f"GC idle after phase {phase}")
        await check_map(env, pool, f"after phase {phase}")
        await read_back(env, pool, f"after phase {phase}")
        assert not env.watch.errors, env.watch.errors[0]
    erased, parked = await gc_counts(env)
    dut._log.info("%d victims erased, %d parked, %d erases seen on the dies", erased, parked,
                  len(env.watch.erases))
    assert erased >= restored_blocks, f"{erased} victims erased, {restored_blocks} restored"
    finish(env)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_gc_random_mix(dut):
    """Two phases of 40 commands over restored superblocks written at 1 wordline, in which GC
    erases both restored superblocks. After every phase the valid counts equal the map's
    population, every LPN reads its latest data, and no erase has removed a live or uncommitted
    slot."""
    await random_mix(dut, phases=2, wordlines=1, commands_per_phase=40)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_gc_random_mix_long(dut):
    """Three phases of 80 commands over superblocks written at 4 wordlines, in which GC also
    erases a host superblock."""
    await random_mix(dut, phases=3)


# Restored superblock written in part
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_restored_written(dut):
    """A superblock restored CLOSED with WRITTEN at 2 of its wordlines: GC reads no page at or
    beyond that count, moves the live LPNs and erases it."""
    written = 2
    lpns = []

    def drive(env, restored):
        lpns.extend(env.fresh_lpns(slots(env, 0, written)))
        restored.superblock(0, lpns, set(lpns[::4]), wordlines=written)

    env = await gc_bring_up(dut, drive=drive, fill_timeout=SHORT_FILL_TIMEOUT)
    env.watch = MediaWatch(env, lpns)
    entry = await table_entry(env, "SB_STATE", 0)
    dut._log.info("SB_STATE of superblock 0 reads %#x", entry)
    assert entry & 3 == CLOSED and entry >> 16 & 0x3FF == written, f"SB_STATE {entry:#x}, written {written}"

    trigger = env.cycle()
    await start_gc(env)

    # Report the reads past WRITTEN even when the erase never comes
    unfinished = None
    try:
        await wait_erased(env, 0, 400_000)
    except AssertionError as error:
        unfinished = error
    reads = [entry for entry in env.watch.page_reads(trigger) if entry[2] == 0]
    beyond = [entry for entry in reads if entry[3] >= onfi.LEVELS * written]
    dut._log.info("%d GC page reads of superblock 0, %d of them at or beyond wordline %d, first %s", len(reads),
                  len(beyond), written, beyond[:1])
    assert not beyond, f"{len(beyond)} page reads at or beyond WRITTEN, first (cycle, die, block, page, plane) " \
                       f"{beyond[0]}"
    if unfinished is not None:
        raise unfinished
    await read_back(env, lpns[::4], "live LPNs after GC")
    await check_map(env, lpns, "after GC")
    finish(env)
