"""Scheduler rules of anf_top_ci seen from the ports and the die model"""

import collections

import cocotb

from dv.env import die_model, onfi, refmodel
from dv.env.refmodel import OK
from recovery_tests import (MAX_STEP, SOFT_SIGMAS, STEP_ALL, SWEEP_READS, SWEEP_SIGMA, LadderModel, centred_shift,
                            check_counters, check_returned, choose_lpn, codeword_key, counter_changes, level_lpns, log_counters,
                            soft_ready_env, step_counters, written_lpns)
from top_helpers import SLOTS_PER_DIE_WORDLINE, bring_up, stripe_members, write_and_flush

STREAM_COUNTERS = ("LEVEL2_ATTEMPTS", "SWEEP_ATTEMPTS", "SWEEP_SUCCESSES", "SOFT_ATTEMPTS", "SOFT_SUCCESSES",
                   "REBUILD_ATTEMPTS", "REBUILD_SUCCESSES")


# Streaming reads with the host-read class at its minimum
async def stream_shifted_host_read_minimum(dut, shifted_reads=None):
    """Every LPN of one stripe wordline read at once, with the lower pages of one data die
    and the upper pages of another shifted so far that levels 1 and 2 fail, and with
    STAGE_MIN.HOST_READ at 1 and the other minimums taking the remaining 63 slots. Each
    stripe position has at most one shifted member, so every read must return its data,
    and the sweep must run. With shifted_reads given, only that many LPNs on shifted pages
    are read, half from each shifted die, along with every LPN on the other pages."""
    stage_min = dict(HOST_READ=1, HOST_WRITE=31, GC=24, RECOV=8)

    async def policy(env):
        await env.regs.write("STAGE_MIN", env.compose("STAGE_MIN", **stage_min))
        await env.regs.write("RECOVERY", env.compose("RECOVERY", STEP_ENABLE=STEP_ALL, SWEEP_OFFSETS=SWEEP_READS))

    env = await bring_up(dut, before_intake=policy, errors=die_model.ErrorModel(sigma=SWEEP_SIGMA),
                         backpressure=False)
    members = stripe_members(env)
    lpns = env.fresh_lpns((len(members) - 1) * SLOTS_PER_DIE_WORDLINE)
    commands = await write_and_flush(env, lpns)
    writes = {command.lpn: command for command in commands if command.op == refmodel.WRITE}
    await env.wait_quiet(1000)
    value = await env.regs.read("STAGE_MIN")
    dut._log.info("STAGE_MIN %#010x: %s", value, stage_min)

    # Shift one level on each of two data dies
    places = {lpn: codeword_key(env, lpn, 0, members) for lpn in lpns}
    dies = sorted({key[0] for key in places.values()})
    block = places[lpns[0]][1]
    shift = centred_shift(env, SWEEP_READS)
    shifted = {dies[0]: 0, dies[-1]: onfi.LEVELS - 1}
    for die, level in shifted.items():
        shifts = [0] * onfi.LEVELS
        shifts[level] = shift
        env.flash.set_block_shift(die, block, shifts)
    hit = [lpn for lpn, key in places.items() if shifted.get(key[0]) == key[2] % onfi.LEVELS]
    dut._log.info("block %d: level %s shifted by %d steps on dies %s, %d of %d LPNs on shifted pages", block,
                  list(shifted.values()), shift, list(shifted), len(hit), len(lpns))

    # Leave out shifted LPNs beyond the chosen number
    chosen = lpns
    if shifted_reads is not None:
        kept = set()
        for die in shifted:
            kept.update([lpn for lpn in hit if places[lpn][0] == die][:shifted_reads // len(shifted)])
        chosen = [lpn for lpn in lpns if lpn not in hit or lpn in kept]
        dut._log.info("reading %d LPNs, %d of them on shifted pages", len(chosen), len(kept))

    # Read every chosen LPN at once
    before = {name: await env.regs.read(name) for name in STREAM_COUNTERS}
    start = env.cycle()
    reads = [await env.read(lpn) for lpn in chosen]
    await env.wait_done(reads, 6_000_000)
    changes = {name: await env.regs.read(name) - before[name] for name in STREAM_COUNTERS}
    slowest = max(reads, key=lambda read: read.response_cycle - read.accept_cycle)
    dut._log.info("%d reads answered in %d cycles, slowest %s after %d cycles", len(reads), env.cycle() - start,
                  slowest.name(), slowest.response_cycle - slowest.accept_cycle)
    dut._log.info("recovery counters: %s", ", ".join(f"{name} +{change}" for name, change in changes.items()))
    check_returned(env, reads, writes)
    assert changes["SWEEP_ATTEMPTS"] > 0, "the sweep never ran"
    assert changes["LEVEL2_ATTEMPTS"] >= changes["SWEEP_ATTEMPTS"], "more sweeps than level-2 attempts"
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_stream_shifted_host_read_minimum(dut):
    """The stream with 2 of its shifted LPNs read, 1 on each shifted die."""
    await stream_shifted_host_read_minimum(dut, shifted_reads=2)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_stream_shifted_host_read_minimum_long(dut):
    """The stream with every LPN of the wordline read."""
    await stream_shifted_host_read_minimum(dut)


# Each offset read at its own read setting
def setting_at(env, die, level, cycle):
    """Offset value of one level of a die at a cycle, from the set features it received."""
    value = 0
    for record in env.flash.feature_log:
        if record.die == die and record.level == level and record.cycle <= cycle:
            value = record.value
    return value


def expected_offsets(env, outcomes):
    """Offset values of the recovery reads of one slot: every sweep step and the calibrated
    step for each codeword the sweep takes, and the two strobes for each one level 3 takes."""
    values = env.vendor.offset_values
    expected = collections.Counter()
    for outcome in outcomes:
        if outcome.calibrated is None:
            continue
        for step in range(SWEEP_READS):
            expected[values[step]] += 1
        expected[values[outcome.calibrated]] += 1
        if outcome.soft is not None:
            expected[values[max(outcome.calibrated - 1, 0)]] += 1
            expected[values[min(outcome.calibrated + 1, MAX_STEP)]] += 1
    return expected


async def offset_run(dut, env, writes, target, outcomes):
    """Read the target and compare the die model's array reads of its page with the offsets
    that the recovery steps of its codewords need, one array read each."""
    for outcome in outcomes:
        dut._log.info("  lpn %d %s: calibrated step %s, the model delivers at %s", target, outcome.key,
                      outcome.calibrated, outcome.step)
    die, block, page, plane = codeword_key(env, target, 0)[:4]
    level = page % onfi.LEVELS
    before = await step_counters(env)
    started = env.cycle()
    read = await env.read(target)
    await env.wait_done([read], 1_000_000)
    dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    check_returned(env, [read], writes)
    expected_counts = {
        "LEVEL2_ATTEMPTS": sum(1 for outcome in outcomes if not outcome.level1),
        "LEVEL2_SUCCESSES": sum(1 for outcome in outcomes if outcome.step == "level2"),
        "SWEEP_ATTEMPTS": sum(1 for outcome in outcomes if outcome.calibrated is not None),
        "SWEEP_SUCCESSES": sum(1 for outcome in outcomes if outcome.step == "sweep"),
        "SOFT_ATTEMPTS": sum(1 for outcome in outcomes if outcome.soft is not None),
        "SOFT_SUCCESSES": sum(1 for outcome in outcomes if outcome.step == "soft"),
    }
    changes = counter_changes(before, await step_counters(env))
    log_counters(env, changes, expected_counts)
    check_counters(changes, expected_counts)

    records = [record for record in env.flash.reads_of(die, started)
               if (record.block, record.page, record.plane) == (block, page, plane)]
    errors = []
    for record in records:
        setting = setting_at(env, die, level, record.cycle)
        if record.offsets[level] != setting:
            errors.append(f"read at cycle {record.cycle} with offset {record.offsets[level]}, set features "
                          f"before it set {setting}")
    seen = collections.Counter(record.offsets[level] for record in records if record.offsets[level] != 0)
    expected = expected_offsets(env, outcomes)
    dut._log.info("array reads of die %d block %d page %d plane %d by offset: seen %s, expected %s", die, block, page,
                  plane, dict(sorted(seen.items())), dict(sorted(expected.items())))
    if seen != expected:
        errors.append(f"array reads by offset {dict(sorted(seen.items()))}, the recovery steps need "
                      f"{dict(sorted(expected.items()))}, one array read each")
    for text in errors[:6]:
        dut._log.error("%s", text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_sweep_reads_own_setting(dut):
    """Every codeword of a slot on a page shifted past levels 1 and 2: each sweep read and
    each calibrated re-read of every codeword is an array read of its own, at the offset
    that the die's last set features for that level gave."""
    env = await soft_ready_env(dut, SWEEP_SIGMA)
    writes = await written_lpns(env)
    die, block = codeword_key(env, sorted(writes)[0], 0)[:2]
    env.flash.set_block_shift(die, block, [centred_shift(env, SWEEP_READS), 0, 0])
    model = LadderModel(env, SWEEP_READS)
    target, outcomes = choose_lpn(env, model, level_lpns(env, writes, 0),
                                  lambda found: all(outcome.step == "sweep" for outcome in found))
    assert target is not None, "no LPN of the shifted pages that only the sweep recovers"
    await offset_run(dut, env, writes, target, outcomes)


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_soft_reads_own_setting(dut):
    """The same for a slot with a codeword that reaches level 3: its two strobe reads are
    array reads of their own at the steps below and above its calibrated step."""
    env = None
    for sigma in SOFT_SIGMAS:
        if env is None:
            env = await soft_ready_env(dut, sigma)
            writes = await written_lpns(env)
            die, block = codeword_key(env, sorted(writes)[0], 0)[:2]
            env.flash.set_block_shift(die, block, [centred_shift(env, SWEEP_READS)] * onfi.LEVELS)
        else:
            env.flash.error_model.sigma = sigma
            env.llr_entries = env.default_llr_table()
            await env.write_table(env.defs["ANF_TBL_LLR"], [value & env.defs["ANF_LLR_VALUE_MASK"]
                                                            for value in env.llr_entries])
        model = LadderModel(env, SWEEP_READS)
        target, outcomes = choose_lpn(env, model, writes,
                                      lambda found: any(outcome.step == "soft" for outcome in found))
        if target is not None:
            dut._log.info("sigma %.3f", sigma)
            break
    assert target is not None, "no LPN whose codewords the soft re-read recovers"
    await offset_run(dut, env, writes, target, outcomes)
