"""Stripes around a data member that fails its program"""

import numpy as np

import cocotb

from dv.env import codeword, die_model, onfi, refmodel
from dv.env.env import AnfEnv
from dv.env.refmodel import OK
from alloc_tests import grown_defects
from gc_tests import wait_commands
from rebuild_tests import SHORT_SWEEP, STEP_LEVEL2, STEP_REBUILD, all_counters, expected_changes, peer_reads
from recovery_tests import counter_changes, log_counters
from top_helpers import DIE_TIMEOUT_EVENT, SLOTS_PER_DIE_WORDLINE, delay_programs, event_count, report

BLOCK = 0
MEMBERS = (0, 1, 2)
PARITY_DIE = 0
FAILING_DIE = 1
SURVIVOR = 2
# Dies 3 to 7 are loaded as bad, so superblock 0 lives on dies 0, 1 and 2
OTHER_DIES = 0xF8
STEPS = STEP_LEVEL2 | STEP_REBUILD
PROG_FAIL_EVENT = 5
LATE_REPORT = 30_000
SURVIVOR_HOLD = 10_000
WRITE_LIMIT = 1_500_000
READ_LIMIT = 400_000
POSITIONS = onfi.LEVELS * onfi.CI_GEOMETRY.planes * onfi.CW_PER_PAGE


# Set-up
async def three_die_env(dut, registers=None):
    """Superblocks on dies 0, 1 and 2 with level 2 and the rebuild enabled."""
    env = AnfEnv(dut)
    await env.start()
    await env.reset_dut(8)
    await env.wait_ready()

    async def bad_dies(env):
        await env.write_table(env.defs["ANF_TBL_BAD_DIE"], [OTHER_DIES] * env.geometry.blocks)

    extra = {"RECOVERY": env.compose("RECOVERY", STEP_ENABLE=STEPS, SWEEP_OFFSETS=SHORT_SWEEP)}
    extra.update(registers or {})
    await env.configure(extra=extra, restore=bad_dies)
    return env


def holds_first_wordline(die):
    return lambda number, pages: number == die and pages[0][1] == BLOCK and pages[0][2] // onfi.LEVELS == 0


async def fail_stripe_zero(dut, timeout=False, survivor_first=True):
    """Fill stripe 0 (data on dies 1 and 2, parity on die 0) with 48 writes. Die 1 fails its
    wordline-0 program, or times out in it, about 30,000 cycles after die 2 has passed, or
    10,000 cycles before die 2 passes when survivor_first is False."""
    t_prog = die_model.DieTiming.short().t_prog
    registers = {"TIMEOUT_PROG": t_prog + LATE_REPORT} if timeout else {}
    env = await three_die_env(dut, registers)

    # Fail die 1 and hold the program that must report last
    if timeout:
        env.flash.inject("stuck_program", FAILING_DIE)
    else:
        env.flash.inject("program_fail", FAILING_DIE, BLOCK)
    holds = {FAILING_DIE: LATE_REPORT if survivor_first and not timeout else 0,
             SURVIVOR: 0 if survivor_first else SURVIVOR_HOLD}
    for die, extra in holds.items():
        if extra:
            delay_programs(env, holds_first_wordline(die), extra)

    # Write stripe 0
    lpns = env.fresh_lpns(SLOTS_PER_DIE_WORDLINE * (len(MEMBERS) - 1))
    commands = [await env.write(lpn) for lpn in lpns]
    commands.append(await env.flush())
    dut._log.info("%d writes and a flush queued on superblock %d, dies %s, die %d %s its wordline 0 program",
                  len(lpns), BLOCK, list(MEMBERS), FAILING_DIE, "times out in" if timeout else "fails")
    await wait_commands(env, commands, WRITE_LIMIT)
    # Wait longer than one page of data in, during which no die operation closes
    await env.wait_quiet(20_000)
    bad = [command.name() for command in commands if command.status != OK]
    assert not bad, f"writes {bad[:4]} did not return OK"
    injected = "injected_stuck_program" if timeout else "injected_program_fail"
    assert env.flash.stats[injected] == 1, f"the injected {'timeout' if timeout else 'failure'} never hit a program"
    event = DIE_TIMEOUT_EVENT if timeout else PROG_FAIL_EVENT
    assert await event_count(env, event) == 1, f"event {event} not counted once"

    # Check the order of the two reports. They are estimated from the die model's busy times,
    # because the testbench does not decode the block's status reads.
    starts = {entry[1]: entry[6] for entry in env.flash.log
              if entry[0] == "program" and entry[2:4] == (BLOCK, 0) and entry[1] in (FAILING_DIE, SURVIVOR)}
    assert set(starts) == {FAILING_DIE, SURVIVOR}, f"wordline 0 programs seen on dies {sorted(starts)}"
    busy = {die: t_prog + extra for die, extra in holds.items()}
    if timeout:
        busy[FAILING_DIE] = t_prog + LATE_REPORT
    reports = {die: starts[die] + busy[die] for die in starts}
    dut._log.info("wordline 0 reports at about cycle %d on die %d and %d on die %d", reports[FAILING_DIE],
                  FAILING_DIE, reports[SURVIVOR], SURVIVOR)
    if survivor_first:
        assert reports[FAILING_DIE] > reports[SURVIVOR] + LATE_REPORT // 2, \
            f"die {FAILING_DIE} did not report well after die {SURVIVOR}"
    else:
        assert reports[SURVIVOR] > reports[FAILING_DIE] + SURVIVOR_HOLD // 2, \
            f"die {SURVIVOR} did not report after die {FAILING_DIE}"
    return env, lpns


# Checks
def parity_errors(env, wordline, parity, data_dies):
    """Positions (level, plane, codeword) of the stripe at one wordline whose parity codeword
    is not the XOR of the information programmed on data_dies, and the pages missing."""
    wrong = []
    missing = []
    for level in range(onfi.LEVELS):
        page = onfi.LEVELS * wordline + level
        for plane in range(env.geometry.planes):
            stored = env.flash.pages.get((parity, BLOCK, page, plane))
            sources = [env.flash.pages.get((die, BLOCK, page, plane)) for die in data_dies]
            absent = [die for die, source in zip([parity] + data_dies, [stored] + sources) if source is None]
            if absent:
                missing += [(die, page, plane) for die in absent]
                wrong += [(level, plane, position) for position in range(onfi.CW_PER_PAGE)]
                continue
            for position in range(onfi.CW_PER_PAGE):
                start = position * onfi.CW_BYTES
                total = np.zeros(codeword.INFO_BYTES, dtype=np.uint8)
                for die, source in zip(data_dies, sources):
                    info = codeword.derandomize(source[start:start + codeword.INFO_BYTES],
                                                codeword.seed(die, BLOCK, page, plane, position))
                    total ^= np.frombuffer(info, dtype=np.uint8)
                own = codeword.derandomize(stored[start:start + codeword.INFO_BYTES],
                                           codeword.seed(parity, BLOCK, page, plane, position))
                if own != total.tobytes():
                    wrong.append((level, plane, position))
    return wrong, missing


def check_parity(env, errors, wordline, parity, data_dies):
    wrong, missing = parity_errors(env, wordline, parity, data_dies)
    env.log.info("stripe %d: parity on die %d checked against dies %s at %d positions, %d wrong %s, pages "
                 "not programmed (die, page, plane) %s", wordline, parity, data_dies, POSITIONS, len(wrong),
                 wrong[:8], missing)
    if wrong:
        errors.append(f"stripe {wordline}: parity on die {parity} must be the XOR of dies {data_dies} at all "
                      f"{POSITIONS} positions, {len(wrong)} wrong (level, plane, codeword) {wrong[:8]}, "
                      f"pages not programmed (die, page, plane) {missing[:6]}")


async def rebuild_read(env, errors, key, peers, skipped):
    """Make the codeword at key fail every decode and read its LPN. The read must return
    the data through the rebuild, which reads the peers and never the skipped dies."""
    tag = env.flash.tags[key]
    copies = [other for other in env.flash.find_codewords(tag.lpn, tag.cw_index)
              if env.flash.tags[other].sequence > tag.sequence]
    assert tag.crc_ok and not copies, f"{key} holds no current data codeword"
    env.flash.corrupt_codeword(key)
    env.log.info("codeword %d of lpn %d at %s now fails every decode, reading it", tag.cw_index, tag.lpn, key)

    before = await all_counters(env)
    started = env.cycle()
    read = await env.read(tag.lpn)
    await env.wait_done([read], READ_LIMIT)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(1, STEPS, "rebuild")
    log_counters(env, changes, expected)
    seen = peer_reads(env, key, started)
    env.log.info("%s: %s after %d cycles, dies reading block %d page %d plane %d: %s", read.name(),
                 refmodel.STATUS_NAMES[read.status], read.response_cycle - read.accept_cycle, *key[1:4], seen)
    if read.status != OK:
        errors.append(f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}, expected OK through the "
                      f"rebuild from dies {peers}")
    elif read.read_data != env.model.expected_content(tag.lpn).data:
        errors.append(f"{read.name()} returned OK with other data than its write")
    missing = [die for die in peers if die not in seen]
    extra = [die for die in skipped if die in seen]
    if missing or extra:
        errors.append(f"rebuild peers: dies {missing} not read, dies {extra} read, expected reads of {peers}")
    counters = {name: (changes[name], expected.get(name, 0)) for name in changes
                if changes[name] != expected.get(name, 0)}
    if counters:
        errors.append(f"recovery counter changes (seen, expected): {counters}")


# Tests
async def late_failure_parity(dut, timeout):
    """Die 1 of stripe 0 fails after die 2 has passed. The parity on die 0 must hold die 2
    alone at all 96 positions, and a codeword of die 2 at position 0 is rebuilt from it."""
    env, _ = await fail_stripe_zero(dut, timeout=timeout)
    errors = []
    check_parity(env, errors, 0, PARITY_DIE, [SURVIVOR])
    await rebuild_read(env, errors, (SURVIVOR, BLOCK, 0, 0, 0), [PARITY_DIE], [FAILING_DIE])
    report(env, errors)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_late_failure_parity(dut):
    """Die 1 fails its program of wordline 0 after die 2 has passed."""
    await late_failure_parity(dut, timeout=False)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_late_timeout_parity(dut):
    """Die 1 times out in its program of wordline 0 after die 2 has passed."""
    await late_failure_parity(dut, timeout=True)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_next_stripe_excludes_failed_die(dut):
    """Die 1 fails its program of wordline 0 before die 2 reports. Its 24 slots are written
    again as the first slots of stripe 1, which must exclude die 1: the grown defect gives
    wordline 1, die 1 gets no further program, the parity of stripe 1 on die 2 is die 0's
    data, and a rewritten codeword that fails every decode is rebuilt from it."""
    env, lpns = await fail_stripe_zero(dut, survivor_first=False)
    errors = []

    # Check the grown defect
    defects = [entry for entry in await grown_defects(env) if entry[0] == BLOCK]
    dut._log.info("grown defects of superblock %d (superblock, die, first XORed out, first without): %s", BLOCK,
                  defects)
    if defects != [(BLOCK, FAILING_DIE, 0, 1)]:
        errors.append(f"grown defects {defects}, expected one for die {FAILING_DIE} from wordline 0 with "
                      f"stripe 1 the first without it")

    # Check the programs of the failed die
    programs = sorted({entry[3] for entry in env.flash.log
                       if entry[0] == "program" and entry[1:3] == (FAILING_DIE, BLOCK)})
    dut._log.info("wordlines of superblock %d programmed on die %d: %s", BLOCK, FAILING_DIE, programs)
    if programs != [0]:
        errors.append(f"die {FAILING_DIE} programmed wordlines {programs} of superblock {BLOCK}, expected only 0")

    # Log where the rewritten slots went
    rewritten = set(lpns[:SLOTS_PER_DIE_WORDLINE])
    placed = {}
    for lpn in rewritten:
        keys = [key for key in env.flash.find_codewords(lpn, 0) if key[0] != SURVIVOR]
        if keys:
            die, _, page, _, _ = max(keys, key=lambda key: env.flash.tags[key].sequence)
            placed.setdefault((die, page // onfi.LEVELS), []).append(lpn)
    dut._log.info("rewritten slots by (die, wordline): %s", {key: len(value) for key, value in placed.items()})

    # Check both stripes and rebuild a rewritten codeword through stripe 1
    check_parity(env, errors, 0, PARITY_DIE, [SURVIVOR])
    check_parity(env, errors, 1, SURVIVOR, [PARITY_DIE])
    key = (PARITY_DIE, BLOCK, onfi.LEVELS, 0, 0)
    if env.flash.tags.get(key) is None or env.flash.tags[key].lpn not in rewritten:
        errors.append(f"{key} holds no rewritten slot of die {FAILING_DIE}")
    else:
        await rebuild_read(env, errors, key, [SURVIVOR], [FAILING_DIE])
    report(env, errors)
