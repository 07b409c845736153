"""Padding of open die wordlines by FLUSH and by GC"""

import cocotb

from dv.env import onfi, refmodel
from dv.env.refmodel import OK
from gc_flow_tests import read_back
from gc_tests import (FREE, PAIR, MediaWatch, finish, gc_bring_up, gc_status, start_gc, superblock_state,
                      table_entry, wait_commands)
from top_helpers import SLOTS_PER_DIE_WORDLINE, OpRecorder, bring_up, report

# FILL_TIMEOUT far beyond every bound below, so that a wait for it fails the test
NO_FILL_TIMEOUT = 0xFFFFFF
PAGES_PER_WORDLINE = 6
WORDLINE_CODEWORDS = PAGES_PER_WORDLINE * onfi.CW_PER_PAGE
# Status read, encoder start and release of the next job around each program, and the first
# data fetch, map update and response of a run
PROGRAM_ALLOWANCE = 2_000
RESPONSE_ALLOWANCE = 2_000

# Victim on dies 0 and 1 in two wordlines, so that both dies hold data, and the GC stream on
# dies 2, 3 and 4, whose first data die fails the program of the moves
VICTIM = 0
VICTIM_DIES = PAIR
VICTIM_WORDLINES = 2
LIVE_SLOTS = (0, 1, SLOTS_PER_DIE_WORDLINE, SLOTS_PER_DIE_WORDLINE + 1)
GC_DIES = (2, 3, 4)
FAILING_DIE = 3
FAIL_WAIT_LIMIT = 400_000
# The encoder takes a codeword in an eighth of a frame when it feeds every channel, and the
# XOR-out pass of the failed die wordline runs at that rate without channel transfers
ENCODER_CYCLES = onfi.FRAME_CYCLES // 8
# Map update, valid-count check, epoch advance and erase guard of the victim
RELEASE_ALLOWANCE = 6_000


def program_cycles(env):
    """One die wordline program from its first command to ready/busy rising: six pages of
    data in with their commands, the plane and level busy times, and the program time."""
    timing = env.onfi_timing()
    die = env.flash.timing
    commands = PAGES_PER_WORDLINE * (8 + timing["t_adl"] + timing["t_wb"])
    data_in = WORDLINE_CODEWORDS * onfi.FRAME_CYCLES
    return data_in + commands + 5 * max(die.t_plbsy, die.t_level) + die.t_prog


def erase_cycles(env):
    """Erase of the victim on its dies, which lie on different channels: both planes with
    the gap between them, and the erase time."""
    timing = env.onfi_timing()
    return 2 * (5 + timing["t_wb"]) + 8 * timing["t_feat"] + env.flash.timing.t_bers


def response_errors(commands, accepted, bound, label):
    errors = []
    for command in commands:
        if not command.done.is_set():
            errors.append(f"{label}: {command.name()} not answered {bound} cycles after the FLUSH was accepted")
        elif command.status != OK:
            errors.append(f"{label}: {command.name()} returned {refmodel.STATUS_NAMES[command.status]}")
        elif command.response_cycle - accepted > bound:
            errors.append(f"{label}: {command.name()} answered {command.response_cycle - accepted} cycles after "
                          f"the FLUSH was accepted, bound {bound}")
    return errors


async def flush_behind_writes(env, lpns, bound, label):
    """Send the writes and a FLUSH back to back and wait at most bound cycles past the
    FLUSH's acceptance for every response."""
    recorder = OpRecorder(env)
    commands = [await env.write(lpn) for lpn in lpns]
    flush = await env.flush()
    commands.append(flush)
    env.log.info("%s: %d writes and a FLUSH queued at cycle %d, FILL_TIMEOUT %#x, bound %d cycles", label,
                 len(lpns), env.cycle(), env.fill_timeout, bound)

    # Wait for acceptance, then for the responses within the bound
    deadline = env.cycle() + 20_000
    while flush.seq is None or flush.accept_cycle is None:
        assert env.cycle() < deadline, f"{label}: FLUSH not accepted within 20,000 cycles"
        await env.cycles(100)
    accepted = flush.accept_cycle
    env.log.info("%s: FLUSH accepted at cycle %d, %d cycles after the first write", label, accepted,
                 accepted - commands[0].accept_cycle)
    try:
        await wait_commands(env, commands, bound + 2_000)
    except AssertionError as error:
        env.log.info("%s: %s", label, error)
    programs = [(die, target[0], target[1] // onfi.LEVELS, op.end) for kind, die, target, op
                in recorder.of_kind("program") if op.cmds[-1] == onfi.PROGRAM_END]
    env.log.info("%s: programs (die, block, wordline, cycle of 10h) %s", label, programs)
    for command in commands:
        if command.done.is_set():
            env.log.info("%s: %s %s %d cycles after the FLUSH was accepted", label, command.name(),
                         refmodel.STATUS_NAMES[command.status], command.response_cycle - accepted)
    return commands, accepted


# FLUSH right behind the write that opens a superblock
@cocotb.test(timeout_time=3, timeout_unit="ms")
async def test_flush_opens_superblock(dut):
    """On an idle block after start-up, one WRITE and a FLUSH in the next command cycles. The
    host stream opens a superblock for the write, and the FLUSH must pad that die wordline at
    once, so both respond within one die wordline program of the FLUSH."""
    env = await bring_up(dut, fill_timeout=NO_FILL_TIMEOUT, backpressure=False)
    bound = program_cycles(env) + PROGRAM_ALLOWANCE + RESPONSE_ALLOWANCE
    commands, accepted = await flush_behind_writes(env, env.fresh_lpns(1), bound, "new superblock")
    report(env, response_errors(commands, accepted, bound, "new superblock"))


# FLUSH right behind the write that opens a stripe
@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_flush_opens_stripe(dut):
    """Superblocks of dies 0 and 1, so each stripe has one data die. 25 WRITEs and a FLUSH back
    to back: the 25th write opens stripe 1 on die 0, which programs the parity of stripe 0
    first. The FLUSH must pad die 0's wordline 1 at once, so every command responds within
    the chain of three die wordline programs of the FLUSH."""
    env = await gc_bring_up(dut, good=PAIR, fill_timeout=NO_FILL_TIMEOUT)
    bound = 3 * (program_cycles(env) + PROGRAM_ALLOWANCE) + RESPONSE_ALLOWANCE
    lpns = env.fresh_lpns(SLOTS_PER_DIE_WORDLINE + 1)
    commands, accepted = await flush_behind_writes(env, lpns, bound, "new stripe")
    report(env, response_errors(commands, accepted, bound, "new stripe"))


# GC moves allocated again after a failed program
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_pad_after_program_fail(dut):
    """A restored victim on dies 0 and 1 holds 4 live slots, and the GC stream writes to dies
    2, 3 and 4. The moves fill one padded die wordline of die 3, whose program fails. The
    allocator places the moves again, and GC must pad them at once, so the victim is FREE
    within the XOR-out pass, one die wordline program and one erase of the failure."""
    lpns = []

    def drive(env, restored):
        lpns.extend(env.fresh_lpns(VICTIM_WORDLINES * SLOTS_PER_DIE_WORDLINE))
        restored.superblock(VICTIM, lpns, {lpns[index] for index in LIVE_SLOTS}, wordlines=VICTIM_WORDLINES)

    env = await gc_bring_up(dut, good=GC_DIES, rows={VICTIM: VICTIM_DIES}, drive=drive,
                            fill_timeout=NO_FILL_TIMEOUT)
    env.watch = MediaWatch(env, lpns)
    live = [lpns[index] for index in LIVE_SLOTS]
    bound = WORDLINE_CODEWORDS * ENCODER_CYCLES + program_cycles(env) + erase_cycles(env) + RELEASE_ALLOWANCE
    env.flash.inject("program_fail", FAILING_DIE)
    dut._log.info("victim %d on dies %s with %d live slots, GC stream on dies %s, the first program of die %d "
                  "fails, FILL_TIMEOUT %#x, bound from the failure to the victim's erase %d cycles", VICTIM,
                  VICTIM_DIES, len(live), GC_DIES, FAILING_DIE, env.fill_timeout, bound)
    await start_gc(env)

    # Wait for the failed program to end
    deadline = env.cycle() + FAIL_WAIT_LIMIT
    while not env.flash.stats["injected_program_fail"]:
        assert env.cycle() < deadline, f"no program of die {FAILING_DIE} within {FAIL_WAIT_LIMIT} cycles " \
                                       f"({await gc_status(env)})"
        await env.cycles(500)
    entry = next(entry for entry in env.flash.log if entry[0] == "program" and entry[5])
    failed_at = entry[6] + env.flash.timing.t_prog
    moved = sorted({env.flash.tags[key].lpn for key in env.flash.tags
                    if key[0] == FAILING_DIE and key[1] == entry[2]} & set(live))
    dut._log.info("die %d failed its program of block %d wordline %d, ready at cycle %d, holding live lpns %s",
                  FAILING_DIE, entry[2], entry[3], failed_at, moved)
    assert moved, f"the failed program of die {FAILING_DIE} holds none of the moves"

    # Wait for the victim to become FREE
    deadline = failed_at + bound
    erased_at = None
    while env.cycle() < deadline + 1000:
        if await superblock_state(env, VICTIM) == FREE:
            erased_at = env.cycle()
            break
        await env.cycles(1000)
    valid = await table_entry(env, "VALID_CNT", VICTIM) & 0xFFFFFF
    programs = [(item[1], item[2], item[3], item[6]) for item in env.flash.log
                if item[0] == "program" and item[6] > entry[6]]
    dut._log.info("programs after the failure (die, block, wordline, cycle) %s, erases %s", programs,
                  env.watch.erases)
    dut._log.info("victim valid count %d, %s", valid, await gc_status(env))

    errors = []
    if erased_at is None:
        errors.append(f"victim {VICTIM} not FREE {env.cycle() - failed_at} cycles after the failed program, bound "
                      f"{bound}, valid count {valid}, first program after the failure "
                      f"{programs[0][3] - failed_at if programs else None} cycles after it")
    else:
        dut._log.info("victim %d FREE %d cycles after the failed program, bound %d", VICTIM, erased_at - failed_at,
                      bound)
        if erased_at - failed_at > bound:
            errors.append(f"victim {VICTIM} FREE {erased_at - failed_at} cycles after the failed program, bound "
                          f"{bound}")
    for text in errors:
        dut._log.error("%s", text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"

    await read_back(env, live, "live LPNs after GC")
    finish(env)
