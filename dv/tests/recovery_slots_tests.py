"""Staging slots of codewords in recovery"""

import cocotb

from dv.env import refmodel
from dv.env.refmodel import OK, UNCORRECTABLE
from gc_tests import wait_commands
from sched_blackbox_tests import ChannelLog
from share_tests import (STEP_LEVEL2, STEP_SOFT, STEP_SWEEP, bring_up_restored, channel_share, first_codeword,
                         first_feature, group_read_cycles, neighbour_bound, recovery_setting, report,
                         slow_array_reads, wait_for)
from staging_tests import SLOTS_PER_GROUP
from top_helpers import event_count

UNCORRECTABLE_EVENT = 2
SWEEP_READS = 8
SOFT_READS = 3
RECOVERY_READS = SWEEP_READS + SOFT_READS
LADDER = STEP_LEVEL2 | STEP_SWEEP | STEP_SOFT
# Array reads of a failing die are stretched, always below TIMEOUT_READ (20 t_R), so that a
# recovery outlasts the neighbours' reads several times over
SLOW_READ_CYCLES = 8_800
NEIGHBOUR_DIES = (4, 6)
SWEEP_START_LIMIT = 400_000
RUN_LIMIT = 1_500_000
# Level-1 decode and AXI write of one slot before its staging slot comes back
LAST_BEAT_TO_AXI = 200
RESPONSE_ALLOWANCE = 1_000

# Two host-read slots and no shared slots, room for both failing slots in recovery
LEAVE_STAGE_MIN = dict(HOST_READ=2, HOST_WRITE=30, GC=24, RECOV=8)
LEAVE_FAILING_DIES = {2: SLOW_READ_CYCLES, 3: SLOW_READ_CYCLES}

# One recovery slot for three failing slots, all on channel 1. The first slot fails on two
# codewords at full read speed, so that its read returns well before the other two.
ROOM_STAGE_MIN = dict(HOST_READ=2, HOST_WRITE=37, GC=24, RECOV=1)
ROOM_FAILING_DIES = {3: 0, 5: SLOW_READ_CYCLES, 7: SLOW_READ_CYCLES}
ROOM_FAILING_CODEWORDS = {3: 2}


# Set-up
async def failing_env(dut, stage_min, failing_dies, failing_codewords=None):
    """Restored drive with the first codewords of the first slot of each failing die corrupted
    (one unless failing_codewords gives more) and the array reads of that die slowed by its
    cycles. The ladder stops before the rebuild, so each failing read returns UNCORRECTABLE."""
    failing_codewords = failing_codewords or {}
    settings = {"STAGE_MIN": lambda env: env.compose("STAGE_MIN", **stage_min),
                "RECOVERY": recovery_setting(LADDER, SWEEP_READS)}
    env, by_die = await bring_up_restored(dut, 1, settings)
    log = ChannelLog(env)
    failing = []
    for die, extra_cycles in failing_dies.items():
        lpn = by_die[die][0]
        key = first_codeword(env, lpn)
        codewords = failing_codewords.get(die, 1)
        for index in range(codewords):
            env.flash.corrupt_codeword(key[:4] + (key[4] + index,))
            env.model.declare_uncorrectable(lpn, index)
        if extra_cycles:
            slow_array_reads(env, die, extra_cycles)
        failing.append(lpn)
        dut._log.info("die %d: lpn %d codewords 0 to %d from %s fail every decode, page reads take %d cycles", die,
                      lpn, codewords - 1, key, env.flash.timing.t_r + extra_cycles)
    dut._log.info("STAGE_MIN %s, channel share %d, ladder %#x with %d sweep reads", stage_min,
                  channel_share(env, stage_min), LADDER, SWEEP_READS)
    return env, by_die, log, failing


async def wait_for_sweeps(env, log, dies, since):
    for die in dies:
        await wait_for(env, lambda die=die: first_feature(log, die, since) is not None,
                       f"the first sweep read of die {die}", SWEEP_START_LIMIT)
        env.log.info("sweep of die %d on phy_tx from cycle %d", die, first_feature(log, die, since))


async def queue_neighbours(env, by_die):
    reads = []
    for die in NEIGHBOUR_DIES:
        reads += [await env.read(lpn) for lpn in by_die[die][:SLOTS_PER_GROUP]]
    env.log.info("%d reads of dies %s queued at cycle %d", len(reads), NEIGHBOUR_DIES, env.cycle())
    return reads


def check_statuses(errors, reads, failed_reads):
    for read in reads:
        if read.status != OK:
            errors.append(f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}, expected OK")
    for read in failed_reads:
        if read.status != UNCORRECTABLE:
            errors.append(f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}, expected UNCORRECTABLE")


async def check_events(env, errors, before, reads, codewords):
    """At least one uncorrectable event per failing read and at most one per failing codeword."""
    events = await event_count(env, UNCORRECTABLE_EVENT) - before
    env.log.info("uncorrectable events +%d for %d reads of %d failing codewords", events, reads, codewords)
    if not reads <= events <= codewords:
        errors.append(f"{events} uncorrectable events, expected {reads} to {codewords}")


# Slots in recovery free the host-read class
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_recovery_slots_leave_host_class(dut):
    """Two host-read slots and no shared slots. One slot of die 2 and one of die 3 fail every
    decode, so both host-read slots hold codewords in recovery. Once both sweeps run, dies 4
    and 6 read a page group each. The two slots must have moved to the recovery class, so the
    neighbours' reads all return within neighbour_bound of queuing while both failing reads
    are still in recovery."""
    env, by_die, log, failing = await failing_env(dut, LEAVE_STAGE_MIN, LEAVE_FAILING_DIES)
    bound = neighbour_bound(env, len(NEIGHBOUR_DIES), RECOVERY_READS, 0)
    dut._log.info("neighbour bound %d cycles (%d page groups and %d recovery reads on channel 0)", bound,
                  len(NEIGHBOUR_DIES), RECOVERY_READS)
    events = await event_count(env, UNCORRECTABLE_EVENT)

    # Fill both host-read slots with failing reads
    started = env.cycle()
    failed_reads = [await env.read(lpn) for lpn in failing]
    await wait_for_sweeps(env, log, LEAVE_FAILING_DIES, started)

    # Stream the neighbours beside both recoveries
    queued = env.cycle()
    reads = await queue_neighbours(env, by_die)
    await wait_commands(env, reads, RUN_LIMIT)
    last = max(read.response_cycle for read in reads)
    recovering = [read for read in failed_reads if not read.done.is_set()]
    dut._log.info("neighbour reads answered %d cycles after queuing (bound %d), %d of %d failing reads still in "
                  "recovery", last - queued, bound, len(recovering), len(failed_reads))

    # Let the recoveries end
    await wait_commands(env, failed_reads, RUN_LIMIT)
    for read in failed_reads:
        dut._log.info("%s returned %s %d cycles after it was queued", read.name(),
                      refmodel.STATUS_NAMES[read.status], read.response_cycle - started)

    errors = []
    check_statuses(errors, reads, failed_reads)
    if last - queued > bound:
        errors.append(f"reads of dies {NEIGHBOUR_DIES} answered {last - queued} cycles after queuing, bound {bound}, "
                      f"while dies {tuple(LEAVE_FAILING_DIES)} held host-read slots in recovery")
    if len(recovering) != len(failed_reads):
        errors.append(f"{len(failed_reads) - len(recovering)} failing reads returned before the neighbours' reads "
                      f"ended, so the run shows nothing of the move")
    await check_events(env, errors, events, len(failed_reads), len(failed_reads))
    report(env, errors)


# Slots that wait for room in the recovery class
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_recovery_slots_wait_for_room(dut):
    """Two host-read slots, one recovery slot and no shared slots. Two codewords of one slot
    of die 3 fail every decode, and the slot takes the recovery slot once. One slot each of
    dies 5 and 7 then fails, and both wait in the host-read class, which is then full. Dies
    4 and 6 read a page group each. No neighbour codeword leaves its die before die 3's read
    returns. After that the oldest waiting slot moves, and the neighbours' reads all return
    within room_bound. Every read ends without the cycle watchdog."""
    env, by_die, log, failing = await failing_env(dut, ROOM_STAGE_MIN, ROOM_FAILING_DIES, ROOM_FAILING_CODEWORDS)
    dies = list(ROOM_FAILING_DIES)
    bound = room_bound(env)
    dut._log.info("bound from die %d's response to the last neighbour response %d cycles", dies[0], bound)
    events = await event_count(env, UNCORRECTABLE_EVENT)

    # Take the recovery slot
    started = env.cycle()
    failed_reads = [await env.read(failing[0])]
    await wait_for_sweeps(env, log, dies[:1], started)

    # Fill the host-read class with two more failing slots
    failed_reads += [await env.read(lpn) for lpn in failing[1:]]
    await wait_for_sweeps(env, log, dies[1:], started)

    # Queue the neighbours behind the waiting slots
    queued = env.cycle()
    reads = await queue_neighbours(env, by_die)
    await wait_commands(env, reads + failed_reads, RUN_LIMIT)
    released = failed_reads[0].response_cycle
    last = max(read.response_cycle for read in reads)
    early = sorted(start for die in NEIGHBOUR_DIES for start, _ in log.codewords[die] if queued <= start < released)
    dut._log.info("neighbours queued at %d, die %d's read returned at %d, neighbour responses from %d to %d, "
                  "%d neighbour codewords before that return", queued, dies[0], released,
                  min(read.response_cycle for read in reads), last, len(early))
    for read in failed_reads:
        dut._log.info("%s returned %s %d cycles after the first failing read was queued", read.name(),
                      refmodel.STATUS_NAMES[read.status], read.response_cycle - started)

    errors = []
    check_statuses(errors, reads, failed_reads)
    if released < queued:
        errors.append(f"die {dies[0]}'s read returned at {released}, before the neighbours were queued at {queued}, "
                      f"so the run shows nothing of the wait")
    if early:
        errors.append(f"{len(early)} neighbour codewords sent from cycle {early[0]}, before die {dies[0]}'s read "
                      f"returned at {released}, while the host-read class was full")
    if last - released > bound:
        errors.append(f"neighbour reads answered {last - released} cycles after die {dies[0]}'s read returned, "
                      f"bound {bound}")
    if any(read.response_cycle < released for read in failed_reads[1:]):
        errors.append(f"a waiting slot's read returned before die {dies[0]}'s, so the run shows nothing of the move")
    codewords = sum(ROOM_FAILING_CODEWORDS.get(die, 1) for die in ROOM_FAILING_DIES)
    await check_events(env, errors, events, len(failed_reads), codewords)
    report(env, errors)


def room_bound(env):
    """Cycles from the release of the recovery slot to the last neighbour response: both
    page groups through one host-read slot, each slot waiting for the AXI write of the one
    before it, and the allowance for the last response. Channel 0 serves no recovery read."""
    slots = len(NEIGHBOUR_DIES) * SLOTS_PER_GROUP
    return len(NEIGHBOUR_DIES) * group_read_cycles(env) + slots * LAST_BEAT_TO_AXI + RESPONSE_ALLOWANCE
