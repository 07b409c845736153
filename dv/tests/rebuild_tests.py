"""Top-level tests of the stripe rebuild and of reads that fail every recovery step"""

import cocotb

from dv.env import onfi, refmodel
from dv.env.refmodel import BUS_ERROR, OK, UNCORRECTABLE
from cocotb.triggers import RisingEdge

from recovery_tests import (STEP_ALL, UNCORRECTABLE_EVENT, ErrorChooser, RecoveryTimer, check_counters,
                            check_returned, codeword_key, counter_changes, log_counters, log_recovery_times)
from top_helpers import DIE_TIMEOUT_EVENT, SLOTS_PER_DIE_WORDLINE, bring_up, delay_programs, event_count, \
    expected_place, on_program, slot_of, stripe_members, write_and_flush

STEP_LEVEL2 = 0x1
STEP_SWEEP = 0x2
STEP_SOFT = 0x4
STEP_REBUILD = 0x8
SHORT_SWEEP = 2
COUNTERS = ("LEVEL2_ATTEMPTS", "LEVEL2_SUCCESSES", "SWEEP_ATTEMPTS", "SWEEP_SUCCESSES", "SOFT_ATTEMPTS",
            "SOFT_SUCCESSES", "REBUILD_ATTEMPTS", "REBUILD_SUCCESSES")
REFRESH_FLAG = 1 << 32
PROGRAM_HOLD = 60_000
LONG_PROGRAM_HOLD = 80_000
SHORT_REBUILD_WAIT = 20_000
RETRY_ROUNDING = 1024
# Longest level-2 decode, first raw beat in to last beat out
LEVEL2_DECODE_MAX = 5080
STRIPE_SETTLE = 50_000
# Dies 4 to 7 are loaded as bad, which leaves stripes of two dies per channel and
# halves the writes needed to close one
BAD_DIES = 0xF0
REFETCH_SLOT_BYTES = 4096
GROWN_TABLE_ENTRIES = 64
GROWN_VALID_BIT = 63


async def rebuild_env(dut, steps, sweep_reads=SHORT_SWEEP, registers=None, **options):
    """Bring-up with the recovery steps, the bad dies and any policy registers written
    before intake. Returns the environment and the stripe members."""
    async def policy(env):
        await env.write_table(env.defs["ANF_TBL_BAD_DIE"], [BAD_DIES] * env.geometry.blocks)
        await env.regs.write("RECOVERY", env.compose("RECOVERY", STEP_ENABLE=steps, SWEEP_OFFSETS=sweep_reads))
        for name, value in (registers or {}).items():
            await env.regs.write(name, value)

    env = await bring_up(dut, before_intake=policy, **options)
    return env, stripe_members(env, BAD_DIES)


async def all_counters(env):
    missing = [name for name in COUNTERS if not env.regs.has(name)]
    assert not missing, f"sw/anf_regs.h defines no {', '.join(missing)}"
    return {name: await env.regs.read(name) for name in COUNTERS}


async def fill_stripe(env, members, extra=0, settle=0):
    """Write the data slots of the stripe of wordline 0 of a fresh superblock and any
    extra LPNs, then wait for the programs, parity included, and settle cycles more."""
    lpns = env.fresh_lpns((len(members) - 1) * SLOTS_PER_DIE_WORDLINE + extra)
    env.log.info("writing %d LPNs, stripe members %s", len(lpns), members)
    commands = await write_and_flush(env, lpns)
    await env.wait_quiet(2000)
    if settle:
        env.log.info("waiting %d cycles after the last program", settle)
        await env.cycles(settle)
    return {command.lpn: command for command in commands if command.op == refmodel.WRITE}


def lpns_on(env, writes, members, die, wordline=0):
    found = []
    for lpn in sorted(writes):
        key = codeword_key(env, lpn, 0, members)
        if key[0] == die and key[2] // onfi.LEVELS == wordline:
            found.append(lpn)
    return found


def peer_reads(env, key, since):
    """Dies that read the page of a codeword position since a cycle."""
    _, block, page, plane, _ = key
    return sorted({record.die for record in env.flash.read_log
                   if record.cycle >= since and (record.block, record.page, record.plane) == (block, page, plane)})


def expected_changes(codewords, steps, delivered_by=None):
    """Counter changes of codewords that fail levels 1 to 3 and reach the rebuild."""
    changes = {}
    if steps & STEP_LEVEL2:
        changes["LEVEL2_ATTEMPTS"] = codewords
    if steps & STEP_SWEEP:
        changes["SWEEP_ATTEMPTS"] = codewords
    if steps & STEP_SOFT:
        changes["SOFT_ATTEMPTS"] = codewords
    if steps & STEP_REBUILD:
        changes["REBUILD_ATTEMPTS"] = codewords
        if delivered_by == "rebuild":
            changes["REBUILD_SUCCESSES"] = codewords
    return changes


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_closed_stripe(dut):
    """Every read of a failed die returns garbage: its codewords fail every step up to
    the rebuild, which reads each other member of the closed stripe and returns the data."""
    env, members = await rebuild_env(dut, STEP_ALL)
    writes = await fill_stripe(env, members)
    dead = members[1]
    target = lpns_on(env, writes, members, dead)[0]
    env.flash.fail_die(dead)
    dut._log.info("die %d returns garbage, reading lpn %d", dead, target)

    # Read the failed die
    timer = RecoveryTimer(env)
    before = await all_counters(env)
    started = env.cycle()
    read = await env.read(target)
    await env.wait_done([read], 600_000)
    dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(4, STEP_ALL, "rebuild")
    log_counters(env, changes, expected)
    if read.status == OK:
        log_recovery_times(env, [("rebuild", timer.elapsed(read, dead))], sweep_reads=SHORT_SWEEP,
                           member_count=len(members))
    check_returned(env, [read], writes)
    check_counters(changes, expected)

    # Check that every peer was read
    key = codeword_key(env, target, 0, members)
    seen = peer_reads(env, key, started)
    peers = [die for die in members if die != dead]
    dut._log.info("dies reading block %d page %d plane %d: %s (peers %s)", *key[1:4], seen, peers)
    assert set(peers) <= set(seen), f"peers {sorted(set(peers) - set(seen))} never read"
    env.finish()


def encoded_peers(env, key, members, dead):
    """Data members other than the failed die whose page at the codeword's position has
    had its data in, so their codewords there are in the stripe accumulator."""
    parity = members[key[2] // onfi.LEVELS % len(members)]
    return [die for die in members if die not in (dead, parity) and (die,) + key[1:4] in env.flash.pages]


async def rebuild_open(dut, data_slots, held=None):
    """Reads of a failed die in the open stripe of wordline 0 after data_slots writes. With
    held, the program of wordline 0 on that member is held for PROGRAM_HOLD cycles and the
    read is issued while it runs."""
    steps = STEP_LEVEL2 | STEP_REBUILD
    env, members = await rebuild_env(dut, steps, fill_timeout=0xFFFFFF)
    dead = members[1]
    parity = members[0]
    delayed = []
    if held is not None:
        delayed = delay_programs(env, lambda die, pages: die == held and pages[0][2] // onfi.LEVELS == 0,
                                 PROGRAM_HOLD)
    lpns = env.fresh_lpns(data_slots)
    env.log.info("writing %d LPNs, stripe members %s, parity die %d%s", len(lpns), members, parity,
                 "" if held is None else f", program of die {held} held for {PROGRAM_HOLD} cycles")
    commands = [await env.write(lpn) for lpn in lpns]
    commands.append(await env.flush())
    writes = {command.lpn: command for command in commands if command.op == refmodel.WRITE}

    # Wait for the programs of the failed die, and for the held program to start
    def placed():
        return [writes[lpn] for lpn in sorted(writes) if (slot_of(env, lpn, members) or (None,))[0] == dead]

    deadline = env.cycle() + 400_000
    while len(placed()) < SLOTS_PER_DIE_WORDLINE or (held is not None and not delayed):
        assert env.cycle() < deadline, "the stripe's programs never started"
        await env.cycles(500)
    own = placed()
    if held is None:
        await env.wait_done(commands, 400_000)
        await env.wait_quiet(2000)
    else:
        await env.wait_done(own, 400_000)
    held_end = None if held is None else env.flash.dies[held].inflight.end

    # Read the failed die
    target = own[0].lpn
    key = codeword_key(env, target, 0, members)
    peers = encoded_peers(env, key, members, dead)
    if held != parity:
        assert (parity,) + key[1:4] not in env.flash.pages, "the parity page is programmed, so the stripe is closed"
    env.flash.fail_die(dead)
    dut._log.info("die %d returns garbage, reading lpn %d at %s, encoded peers %s%s", dead, target, key, peers,
                  "" if held is None else f", die {held} busy until cycle {held_end}")
    timer = RecoveryTimer(env)
    before = await all_counters(env)
    started = env.cycle()
    read = await env.read(target)
    await env.wait_done([read], 600_000)
    dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(4, steps, "rebuild")
    log_counters(env, changes, expected)
    if read.status == OK:
        log_recovery_times(env, [("rebuild", timer.elapsed(read, dead))], sweep_reads=SHORT_SWEEP,
                           member_count=len(members))
    check_returned(env, [read], writes)
    check_counters(changes, expected)

    # Check the peers read: the encoded data members only, never the parity die
    seen = peer_reads(env, key, started)
    dut._log.info("dies reading block %d page %d plane %d: %s", *key[1:4], seen)
    assert seen == sorted([dead] + peers), f"dies {seen} read, expected the failed die and peers {peers}"
    if held is not None and held != parity:
        dut._log.info("read answered %d cycles after the program of die %d ended", read.response_cycle - held_end,
                      held)
        early = [record.cycle for record in env.flash.reads_of(held, started)
                 if (record.block, record.page, record.plane) == key[1:4] and record.cycle < held_end]
        assert not early, f"die {held} read at cycles {early} before its program ended at {held_end}"
    if held == parity:
        assert read.response_cycle < held_end, \
            f"the read waited for the parity program, which ended at cycle {held_end}"
    await env.wait_done(commands, 1_000_000)
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_rebuild_open_stripe(dut):
    """A failed die in an open stripe whose parity die and last data member hold nothing
    yet: the parity term comes from the stream accumulator, only the other data member
    with data is read, and the codewords are rebuilt."""
    await rebuild_open(dut, 2 * SLOTS_PER_DIE_WORDLINE)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_rebuild_open_no_peer(dut):
    """The failed die is the only data member of the open stripe with data: no die is read
    for the rebuild, and the accumulator's sum alone is the codeword."""
    await rebuild_open(dut, SLOTS_PER_DIE_WORDLINE)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_rebuild_open_peer_programming(dut):
    """The other data member of the open stripe is still programming the wordline when the
    read arrives: the rebuild waits for its program to pass before it reads the peer."""
    await rebuild_open(dut, 2 * SLOTS_PER_DIE_WORDLINE, held=2)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_rebuild_open_parity_programming(dut):
    """Every data slot of the stripe is written and its parity program runs when the read
    arrives: the stripe is still open, so the parity term comes from the accumulator, the
    parity die is not read and the read does not wait for its program."""
    await rebuild_open(dut, 3 * SLOTS_PER_DIE_WORDLINE, held=0)


async def hold_retries(env, running):
    """Keep the rebuild's retry timer at zero while running() holds, so that a parked
    rebuild looks at its stripe again only when the encoder waits on its entry."""
    timer = env.dut.u_dut.u_top.u_rebuild.u_start.retry_timer
    while running():
        timer.value = 0
        await RisingEdge(env.dut.clk)


async def open_stripe_wait(dut, scenario):
    """A failed die in the open stripe of wordline 0 whose other data member (die 2 of the
    members) is still programming when the read arrives, so the rebuild waits. Scenarios:
    "limit", the program is held past REBUILD_WAIT; "fails", the program fails after its
    hold; "closes", every data slot is written and the stripe closes during the wait."""
    steps = STEP_LEVEL2 | STEP_REBUILD
    registers = {"REBUILD_WAIT": SHORT_REBUILD_WAIT} if scenario == "limit" else {}
    env, members = await rebuild_env(dut, steps, fill_timeout=0xFFFFFF, registers=registers)
    dead, held, parity = members[1], members[2], members[0]
    hold = LONG_PROGRAM_HOLD if scenario == "limit" else PROGRAM_HOLD
    delayed = delay_programs(env, lambda die, pages: die == held and pages[0][2] // onfi.LEVELS == 0, hold)
    if scenario == "fails":
        env.flash.inject("program_fail", held)
    slots = (3 if scenario == "closes" else 2) * SLOTS_PER_DIE_WORDLINE
    lpns = env.fresh_lpns(slots)
    env.log.info("writing %d LPNs, stripe members %s, program of die %d held for %d cycles%s", len(lpns), members,
                 held, hold, ", then failed" if scenario == "fails" else "")
    commands = [await env.write(lpn) for lpn in lpns]
    commands.append(await env.flush())
    writes = {command.lpn: command for command in commands if command.op == refmodel.WRITE}

    # Wait for the programs of the failed die, and for the held program to start
    def placed():
        return [writes[lpn] for lpn in sorted(writes) if (slot_of(env, lpn, members) or (None,))[0] == dead]

    deadline = env.cycle() + 400_000
    while len(placed()) < SLOTS_PER_DIE_WORDLINE or not delayed:
        assert env.cycle() < deadline, "the stripe's programs never started"
        await env.cycles(500)
    own = placed()
    await env.wait_done(own, 400_000)
    held_end = env.flash.dies[held].inflight.end
    stalled = [scenario == "closes"]
    if stalled[0]:
        cocotb.start_soon(hold_retries(env, lambda: stalled[0]))

    # Read the failed die while the held program runs
    target = own[0].lpn
    key = codeword_key(env, target, 0, members)
    env.flash.fail_die(dead)
    wait_limit = await env.regs.read("REBUILD_WAIT")
    dut._log.info("die %d returns garbage, reading lpn %d at %s, die %d busy until cycle %d, REBUILD_WAIT %d",
                  dead, target, key, held, held_end, wait_limit)
    timer = RecoveryTimer(env)
    before = await all_counters(env)
    started = env.cycle()
    allowed = {UNCORRECTABLE} if scenario == "limit" else None
    read = await env.read(target, allowed=allowed)

    if scenario == "closes":
        # Let the stripe close, then start the next stripe on its accumulator
        passed = await wait_program_passed(env, parity, key[1], key[2] // onfi.LEVELS, limit=600_000)
        assert not read.done.is_set(), f"{read.name()} returned before the stripe closed"
        dut._log.info("parity die %d passed its program at cycle %d with the rebuild still waiting", parity, passed)
        more = env.fresh_lpns(2 * (len(members) - 1) * SLOTS_PER_DIE_WORDLINE)
        commands += [await env.write(lpn) for lpn in more]
        commands.append(await env.flush())
        writes.update({command.lpn: command for command in commands if command.op == refmodel.WRITE})

    await env.wait_done([read], 1_000_000)
    stalled[0] = False
    dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    changes = counter_changes(before, await all_counters(env))
    seen = peer_reads(env, key, started)
    dut._log.info("dies reading block %d page %d plane %d: %s", *key[1:4], seen)

    if scenario == "limit":
        expected = expected_changes(4, steps)
        log_counters(env, changes, expected)
        elapsed = timer.elapsed(read, dead)
        bound = 4 * LEVEL2_DECODE_MAX + wait_limit + RETRY_ROUNDING
        dut._log.info("recovery to UNCORRECTABLE %d cycles, bound %d (level 2 of 4 codewords, REBUILD_WAIT and "
                      "the retry rounding)", elapsed, bound)
        assert read.status == UNCORRECTABLE, f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}"
        assert read.response_cycle < held_end, "the read waited for the held program"
        assert elapsed <= bound, f"recovery took {elapsed} cycles, bound {bound}"
        assert seen == [dead], f"dies {seen} read, expected the failed die only"
        check_counters(changes, expected)

        # Once the program has passed, every context serves the next failure of the slot
        await wait_program_passed(env, held, key[1], key[2] // onfi.LEVELS)
        before = await all_counters(env)
        again = await env.read(target)
        await env.wait_done([again], 600_000)
        dut._log.info("%s after the program: %s after %d cycles", again.name(),
                      refmodel.STATUS_NAMES[again.status], again.response_cycle - again.accept_cycle)
        changes = counter_changes(before, await all_counters(env))
        expected = expected_changes(4, steps, "rebuild")
        log_counters(env, changes, expected)
        check_returned(env, [again], writes)
        check_counters(changes, expected)
    else:
        expected = expected_changes(4, steps, "rebuild")
        log_counters(env, changes, expected)
        check_returned(env, [read], writes)
        check_counters(changes, expected)
        if scenario == "fails":
            assert env.flash.stats["injected_program_fail"] == 1, "the held program did not fail"
            assert held not in seen, f"die {held}, XORed out after its failed program, was read"
        else:
            assert parity in seen, "the stripe closed, but its parity die was not read"
    await env.wait_done(commands, 2_000_000)
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_wait_limit(dut):
    """The data member that an open-stripe rebuild waits for holds its program past
    REBUILD_WAIT: the read returns UNCORRECTABLE within the wait limit, and after the
    program the contexts rebuild the whole slot."""
    await open_stripe_wait(dut, "limit")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_open_member_fails(dut):
    """The data member that an open-stripe rebuild waits for fails its program: it is
    XORed out of the accumulator, never read, and the codewords are rebuilt."""
    await open_stripe_wait(dut, "fails")


@cocotb.test(timeout_time=90, timeout_unit="ms")
async def test_rebuild_open_stripe_closes(dut):
    """The open stripe of a waiting rebuild closes and the next stripe starts on its
    accumulator before the rebuild looks again: the entry is held until the rebuild has
    seen the stripe closed, which then rebuilds it as a closed stripe with its parity die."""
    await open_stripe_wait(dut, "closes")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_peer_programming(dut):
    """The parity die of the stripe is busy programming the next wordline when the
    rebuild reads it: the program is suspended for the peer read, and the read returns
    before the program ends."""
    steps = STEP_LEVEL2 | STEP_REBUILD
    env, members = await rebuild_env(dut, steps, registers={"RESUME_WINDOW": 64})
    writes = await fill_stripe(env, members)
    dead = members[1]
    parity = members[0]
    target = lpns_on(env, writes, members, dead)[0]
    env.flash.fail_die(dead)
    delayed = delay_programs(env, lambda die, pages: die == parity and pages[0][2] // onfi.LEVELS == 1,
                             PROGRAM_HOLD)

    # Start a program of wordline 1 on the parity die of wordline 0
    more = env.fresh_lpns(SLOTS_PER_DIE_WORDLINE)
    pending = [await env.write(lpn) for lpn in more]
    pending.append(await env.flush())
    deadline = env.cycle() + 400_000
    while not delayed:
        assert env.cycle() < deadline, f"die {parity} never started its wordline 1 program"
        await env.cycles(500)
    dut._log.info("die %d programs wordline 1 until about cycle %d, reading lpn %d of die %d",
                  parity, env.flash.dies[parity].inflight.end, target, dead)

    # Read the failed die during the program
    suspends = env.flash.stats["program_suspends"]
    before = await all_counters(env)
    read = await env.read(target)
    await env.wait_done([read], 400_000)
    dut._log.info("%s: %s after %d cycles, program suspends +%d", read.name(),
                  refmodel.STATUS_NAMES[read.status], read.response_cycle - read.accept_cycle,
                  env.flash.stats["program_suspends"] - suspends)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(4, steps, "rebuild")
    log_counters(env, changes, expected)
    check_returned(env, [read], writes)
    check_counters(changes, expected)
    assert env.flash.stats["program_suspends"] > suspends, "the parity die's program was not suspended"
    inflight = env.flash.dies[parity].inflight
    assert inflight is not None and inflight.kind == "program", "the program ended before the read returned"

    # Wait for the held program
    await env.wait_done(pending, 1_000_000)
    env.finish()


async def rebuild_failed_die(dut, lpn_count, peer_error=False, host_reads=False, settle=STRIPE_SETTLE):
    """Reads of lpn_count LPNs of a failed die with level 2 and the rebuild enabled.
    With peer_error, one peer codeword of the first LPN fails level 1 and needs level 2.
    With host_reads, the LPNs of the same page on a peer die are read at the same time.
    The reads start settle cycles after the stripe's last program."""
    steps = STEP_LEVEL2 | STEP_REBUILD
    env, members = await rebuild_env(dut, steps)
    contexts = (await env.regs.read("GEOMETRY0") & env.defs["ANF_GEOMETRY0_RECOV_CONTEXTS_MASK"]) \
        >> env.defs["ANF_GEOMETRY0_RECOV_CONTEXTS_SHIFT"]
    writes = await fill_stripe(env, members, settle=settle)
    dead = members[1]
    targets = lpns_on(env, writes, members, dead)[:lpn_count]
    key = codeword_key(env, targets[0], 0, members)
    peer = members[3]

    # Give one peer codeword errors that only level 2 corrects
    if peer_error:
        chooser = ErrorChooser(env, seed=53)
        peer_key = (peer,) + key[1:]
        dut._log.info("peer codeword %s:", peer_key)
        chooser.inject(peer_key, chooser.level2_pattern(chooser.stored(peer_key))[0])
    env.flash.fail_die(dead)
    others = []
    if host_reads:
        others = [lpn for lpn in lpns_on(env, writes, members, members[2])
                  if codeword_key(env, lpn, 0, members)[1:4] == key[1:4]]
    dut._log.info("die %d returns garbage, %d codewords against %d contexts, reading lpns %s and %s",
                  dead, 4 * len(targets), contexts, targets, others)

    # Read the failed die
    before = await all_counters(env)
    started = env.cycle()
    reads = [await env.read(lpn) for lpn in targets + others]
    await env.wait_done(reads, 1_500_000)
    for read in reads:
        dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                      read.response_cycle - read.accept_cycle)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(4 * len(targets), steps, "rebuild")
    log_counters(env, changes, expected)
    for die in members:
        pages = [record for record in env.flash.reads_of(die, started)
                 if (record.block, record.page, record.plane) == key[1:4]]
        dut._log.info("die %d read block %d page %d plane %d %d times", die, *key[1:4], len(pages))
    check_returned(env, reads, writes)
    check_counters(changes, expected)
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_open_parity_data_in(dut):
    """A read of a failed die as soon as the stripe's writes have returned, while the
    parity program is still in its data in: the stripe is open, so the parity term comes
    from the accumulator and the codewords are rebuilt."""
    await rebuild_failed_die(dut, 1, settle=0)


async def wait_program_passed(env, die, block, wordline, limit=400_000):
    """Wait until the program of one wordline on a die has ended, and return that cycle."""
    deadline = env.cycle() + limit
    while True:
        logged = [entry for entry in env.flash.log
                  if entry[0] == "program" and entry[1:4] == (die, block, wordline)]
        inflight = env.flash.dies[die].inflight
        if logged and (inflight is None or inflight.kind != "program"):
            assert not logged[-1][5], f"the program of die {die} wordline {wordline} failed"
            return env.cycle()
        assert env.cycle() < deadline, f"die {die} never finished its program of wordline {wordline}"
        await env.cycles(50)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_just_closed(dut):
    """A read of a failed die right after the parity program of its stripe has passed:
    the newest stripe record shows the stripe closed, so the rebuild reads every other
    member, the parity die included, and returns the data."""
    steps = STEP_LEVEL2 | STEP_REBUILD
    env, members = await rebuild_env(dut, steps)
    writes = await fill_stripe(env, members)
    dead = members[1]
    parity = members[0]
    target = lpns_on(env, writes, members, dead)[0]
    key = codeword_key(env, target, 0, members)
    passed = await wait_program_passed(env, parity, key[1], key[2] // onfi.LEVELS)
    await env.cycles(300)
    env.flash.fail_die(dead)
    dut._log.info("parity die %d passed its program at cycle %d, reading lpn %d of die %d at cycle %d",
                  parity, passed, target, dead, env.cycle())

    before = await all_counters(env)
    started = env.cycle()
    read = await env.read(target)
    await env.wait_done([read], 600_000)
    dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(4, steps, "rebuild")
    log_counters(env, changes, expected)
    check_returned(env, [read], writes)
    check_counters(changes, expected)
    seen = peer_reads(env, key, started)
    dut._log.info("dies reading block %d page %d plane %d: %s", *key[1:4], seen)
    assert seen == sorted(members), f"dies {seen} read, expected every member {members}"
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_peer_level2(dut):
    """Every recovery context is in a rebuild when a peer codeword fails level 1: its
    level-2 re-read runs in the rebuild's own context, and the read answers."""
    await rebuild_failed_die(dut, 1, peer_error=True)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_queued(dut):
    """Twice as many codewords of a failed die as recovery contexts: the rebuilds run
    side by side and one after another, and every codeword is rebuilt."""
    await rebuild_failed_die(dut, 2)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_peer_host_read(dut):
    """Host reads of the page that a rebuild reads on a peer die arrive with the rebuild,
    so the peer read and the host reads can share a page read: both get their data."""
    await rebuild_failed_die(dut, 1, host_reads=True)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_xored_out(dut):
    """A data member's program fails, so it is XORed out of its stripe. A second member
    then fails: its rebuild leaves the XORed-out member unread and returns the data."""
    steps = STEP_LEVEL2 | STEP_REBUILD
    env, members = await rebuild_env(dut, steps)
    failing = members[3]
    env.flash.inject("program_fail", failing)
    writes = await fill_stripe(env, members, extra=SLOTS_PER_DIE_WORDLINE)
    assert env.flash.stats["injected_program_fail"] == 1, "the failing program was never sent"
    program_fail = await event_count(env, 5)
    dut._log.info("die %d failed its first program, program-fail events %d", failing, program_fail)
    dead = members[2]
    target = lpns_on(env, writes, members, dead)[0]
    env.flash.fail_die(dead)
    key = codeword_key(env, target, 0, members)
    dut._log.info("die %d returns garbage, reading lpn %d at %s", dead, target, key)

    before = await all_counters(env)
    started = env.cycle()
    read = await env.read(target)
    await env.wait_done([read], 600_000)
    dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(4, steps, "rebuild")
    log_counters(env, changes, expected)
    check_returned(env, [read], writes)
    check_counters(changes, expected)
    seen = peer_reads(env, key, started)
    dut._log.info("dies reading block %d page %d plane %d: %s", *key[1:4], seen)
    assert failing not in seen, f"XORed-out die {failing} was read"
    assert set(members) - {failing} <= set(seen), "a peer was never read"
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_refetch_no_parity(dut):
    """A data member's program fails, and the refetch of one of its host slots for the XOR-out
    pass meets SLVERR, so the parity of stripe 0 still holds that slot. A second member then
    fails after the stripe has closed: its rebuild ends at once without a peer read, and the
    read returns UNCORRECTABLE."""
    steps = STEP_LEVEL2 | STEP_REBUILD
    env, members = await rebuild_env(dut, steps)
    failing = members[3]
    env.flash.inject("program_fail", failing)
    lpns = env.fresh_lpns(len(members) * SLOTS_PER_DIE_WORDLINE)
    refetched = next(index for index in range(len(lpns))
                     if expected_place(env, index, members)[0] == failing) + 2
    commands = [await env.write(lpn, allowed={OK, BUS_ERROR} if index == refetched else None)
                for index, lpn in enumerate(lpns)]
    commands.append(await env.flush())

    # Plant the fault once the die has taken its data, so only the refetch meets it
    def plant():
        env.data_ram.read_errors.add(commands[refetched].addr, REFETCH_SLOT_BYTES, 1)

    planted = on_program(env, failing, plant)
    await env.wait_done(commands)
    await env.wait_quiet(2000)
    assert planted, f"die {failing} was never programmed"
    assert env.flash.stats["injected_program_fail"] == 1, "the failing program was never sent"
    assert env.data_ram.read_errors.hits == 1, f"{env.data_ram.read_errors.hits} SLVERR beats, expected 1"
    assert commands[refetched].status == BUS_ERROR, f"{commands[refetched].name()}: {commands[refetched].status}"
    dut._log.info("die %d failed its first program, the refetch of %s met SLVERR", failing,
                  commands[refetched].name())

    # Read a second member of the stripe after it has failed
    writes = {command.lpn: command for command in commands if command.op == refmodel.WRITE}
    dead = members[2]
    target = lpns_on(env, writes, members, dead)[0]
    env.flash.fail_die(dead)
    key = codeword_key(env, target, 0, members)
    dut._log.info("die %d returns garbage, reading lpn %d at %s", dead, target, key)
    before = await all_counters(env)
    started = env.cycle()
    read = await env.read(target, allowed={UNCORRECTABLE})
    await env.wait_done([read], 600_000)
    changes = counter_changes(before, await all_counters(env))
    seen = peer_reads(env, key, started)
    dut._log.info("%s: %s after %d cycles, counter changes %s, dies reading the page %s", read.name(),
                  refmodel.STATUS_NAMES[read.status], read.response_cycle - read.accept_cycle, changes, seen)
    assert read.status == UNCORRECTABLE, f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}"
    assert changes.get("REBUILD_ATTEMPTS", 0) == 4, f"rebuild attempts {changes.get('REBUILD_ATTEMPTS', 0)}"
    assert changes.get("REBUILD_SUCCESSES", 0) == 0
    assert set(seen) <= {dead}, f"peers {sorted(set(seen) - {dead})} were read for a stripe without parity"
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_grown_full_no_parity(dut):
    """The grown-defect table is full when a data member fails its first program, so the
    superblock closes after its open stripes without their parity and GROWN_FULL is set. A
    second member of stripe 0 then fails after the stripe has closed: its rebuild ends at once
    without a peer read, and the read returns UNCORRECTABLE."""
    steps = STEP_LEVEL2 | STEP_REBUILD
    env, members = await rebuild_env(dut, steps)

    # Fill the table with entries of the last superblock that exclude nothing
    last = env.geometry.blocks - 1
    unused = (1 << GROWN_VALID_BIT) | last | env.geometry.wordlines << 32 | env.geometry.wordlines << 48
    await env.write_table(env.defs["ANF_TBL_GROWN"], [unused] * GROWN_TABLE_ENTRIES)
    dut._log.info("grown-defect table filled with %d entries of superblock %d", GROWN_TABLE_ENTRIES, last)

    failing = members[3]
    env.flash.inject("program_fail", failing)
    writes = await fill_stripe(env, members, extra=SLOTS_PER_DIE_WORDLINE)
    assert env.flash.stats["injected_program_fail"] == 1, "the failing program was never sent"
    interrupts = await env.regs.read("INT_STATUS")
    dut._log.info("die %d failed its first program, INT_STATUS %#x", failing, interrupts)
    assert interrupts & env.defs.get("ANF_INT_GROWN_FULL_MASK", 0), "GROWN_FULL was not set"

    # Read a second member of stripe 0 after it has failed
    dead = members[2]
    target = lpns_on(env, writes, members, dead)[0]
    env.flash.fail_die(dead)
    key = codeword_key(env, target, 0, members)
    dut._log.info("die %d returns garbage, reading lpn %d at %s", dead, target, key)
    before = await all_counters(env)
    started = env.cycle()
    read = await env.read(target, allowed={UNCORRECTABLE})
    await env.wait_done([read], 600_000)
    changes = counter_changes(before, await all_counters(env))
    seen = peer_reads(env, key, started)
    dut._log.info("%s: %s after %d cycles, counter changes %s, dies reading the page %s", read.name(),
                  refmodel.STATUS_NAMES[read.status], read.response_cycle - read.accept_cycle, changes, seen)
    assert read.status == UNCORRECTABLE, f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}"
    assert changes.get("REBUILD_ATTEMPTS", 0) == 4, f"rebuild attempts {changes.get('REBUILD_ATTEMPTS', 0)}"
    assert changes.get("REBUILD_SUCCESSES", 0) == 0
    assert set(seen) <= {dead}, f"peers {sorted(set(seen) - {dead})} were read for a stripe without parity"
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_peer_timeout(dut):
    """A rebuild peer read runs into the read timeout and its die is reset: the rebuild takes
    it as a failed peer without a retry, the read returns UNCORRECTABLE, and every recovery
    context is free again for a later rebuild of the whole slot."""
    steps = STEP_LEVEL2 | STEP_REBUILD
    env, members = await rebuild_env(dut, steps)
    writes = await fill_stripe(env, members, settle=STRIPE_SETTLE)
    dead = members[1]
    stuck = members[2]
    target = lpns_on(env, writes, members, dead)[0]
    key = codeword_key(env, target, 2, members)
    chooser = ErrorChooser(env, seed=67)
    dut._log.info("codeword 2 of lpn %d at %s:", target, key)
    chooser.inject(key, chooser.beyond_level2(chooser.stored(key)))
    env.flash.inject("stuck_read", stuck, key[1], key[2])
    timeout_read = await env.regs.read("TIMEOUT_READ")
    dut._log.info("die %d holds ready/busy low in its next read of block %d page %d, TIMEOUT_READ %d", stuck,
                  key[1], key[2], timeout_read)

    # Read the codeword whose peer read times out
    timer = RecoveryTimer(env)
    timeouts = await event_count(env, DIE_TIMEOUT_EVENT)
    before = await all_counters(env)
    started = env.cycle()
    read = await env.read(target, allowed={UNCORRECTABLE})
    await env.wait_done([read], 400_000)
    dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(1, steps)
    log_counters(env, changes, expected)
    timeouts = await event_count(env, DIE_TIMEOUT_EVENT) - timeouts
    stuck_reads = [record.cycle for record in env.flash.reads_of(stuck, started)
                   if (record.block, record.page, record.plane) == key[1:4]]
    dut._log.info("die timeouts +%d, reads of block %d page %d plane %d on die %d at cycles %s, recovery %d "
                  "cycles", timeouts, *key[1:4], stuck, stuck_reads, timer.elapsed(read, dead))
    assert env.flash.stats["injected_stuck_read"] == 1, "the peer read of the stuck die was never sent"
    assert timeouts == 1, f"{timeouts} die timeouts counted"
    assert len(stuck_reads) == 1, f"the timed-out peer was read {len(stuck_reads)} times"
    assert 2 not in read.chunks_written, "the failed codeword's 1 KiB reached the data buffer"
    check_counters(changes, expected)

    # Rebuild every codeword of the slot, which needs every context
    env.flash.fail_die(dead)
    before = await all_counters(env)
    again = await env.read(target)
    await env.wait_done([again], 600_000)
    dut._log.info("%s with die %d failed: %s after %d cycles", again.name(), dead,
                  refmodel.STATUS_NAMES[again.status], again.response_cycle - again.accept_cycle)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(4, steps, "rebuild")
    log_counters(env, changes, expected)
    moved = [end for end in timer.ends.get(dead, []) if end > again.accept_cycle]
    if again.status == OK:
        log_recovery_times(env, [("rebuild", timer.elapsed(again, dead))], sweep_reads=SHORT_SWEEP,
                           member_count=len(members))
    dut._log.info("codewords moved from die %d for the second read: %d", dead, len(moved))
    check_returned(env, [again], writes)
    check_counters(changes, expected)
    assert len(moved) == 4, f"{len(moved)} codewords moved from die {dead}, so a context was still held"
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_rebuild_peer_level2_timeout(dut):
    """A rebuild peer fails level 1, and its level-2 re-read runs into the read timeout:
    the rebuild takes it as a failed peer, the read returns UNCORRECTABLE, and the
    contexts are free again for a later rebuild of the whole slot."""
    steps = STEP_LEVEL2 | STEP_REBUILD
    env, members = await rebuild_env(dut, steps)
    writes = await fill_stripe(env, members, settle=STRIPE_SETTLE)
    dead = members[1]
    stuck = members[2]
    target = lpns_on(env, writes, members, dead)[0]
    key = codeword_key(env, target, 2, members)
    peer_key = (stuck,) + key[1:]
    chooser = ErrorChooser(env, seed=71)
    dut._log.info("codeword 2 of lpn %d at %s:", target, key)
    chooser.inject(key, chooser.beyond_level2(chooser.stored(key)))
    dut._log.info("peer codeword %s:", peer_key)
    chooser.inject(peer_key, chooser.level2_pattern(chooser.stored(peer_key))[0])

    # Hold ready/busy low in the second read of the peer page, its level-2 re-read
    timer = RecoveryTimer(env)
    timeouts = await event_count(env, DIE_TIMEOUT_EVENT)
    before = await all_counters(env)
    started = env.cycle()
    read = await env.read(target, allowed={UNCORRECTABLE})

    def peer_page_reads():
        return [record.cycle for record in env.flash.reads_of(stuck, started)
                if (record.block, record.page, record.plane) == key[1:4]]

    deadline = started + 400_000
    while not peer_page_reads():
        assert env.cycle() < deadline, f"die {stuck} was never read for the rebuild"
        assert not read.done.is_set(), f"{read.name()} returned before its peer reads"
        await env.cycles(20)
    env.flash.inject("stuck_read", stuck, key[1], key[2])
    dut._log.info("die %d read block %d page %d at cycle %d, its next read of the page holds ready/busy low",
                  stuck, key[1], key[2], peer_page_reads()[0])
    await env.wait_done([read], 400_000)
    dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(1, steps)
    log_counters(env, changes, expected)
    timeouts = await event_count(env, DIE_TIMEOUT_EVENT) - timeouts
    reads = peer_page_reads()
    dut._log.info("die timeouts +%d, reads of the peer page at cycles %s, recovery %d cycles", timeouts, reads,
                  timer.elapsed(read, dead))
    assert env.flash.stats["injected_stuck_read"] == 1, "the level-2 re-read of the peer was never sent"
    assert timeouts == 1, f"{timeouts} die timeouts counted"
    assert len(reads) == 2, f"the peer page was read {len(reads)} times, expected a read and one re-read"
    assert read.status == UNCORRECTABLE, f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}"
    assert 2 not in read.chunks_written, "the failed codeword's 1 KiB reached the data buffer"
    check_counters(changes, expected)

    # Rebuild every codeword of the slot, which needs every context
    env.flash.fail_die(dead)
    before = await all_counters(env)
    again = await env.read(target)
    await env.wait_done([again], 600_000)
    dut._log.info("%s with die %d failed: %s after %d cycles", again.name(), dead,
                  refmodel.STATUS_NAMES[again.status], again.response_cycle - again.accept_cycle)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(4, steps, "rebuild")
    log_counters(env, changes, expected)
    check_returned(env, [again], writes)
    check_counters(changes, expected)
    env.finish()


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_out_of_steps(dut):
    """A codeword that fails every step, the rebuild included because a peer at the same
    position is beyond level 2 as well: UNCORRECTABLE without that 1 KiB, one event in
    the counter, INT_STATUS and the log, irq as enabled, and the refresh flag set."""
    env, members = await rebuild_env(dut, STEP_ALL)
    defs = env.defs
    writes = await fill_stripe(env, members)
    target = lpns_on(env, writes, members, members[1])[2]
    key = codeword_key(env, target, 1, members)
    peer_key = (members[2],) + key[1:]
    chooser = ErrorChooser(env, seed=59)
    for place in (key, peer_key):
        dut._log.info("codeword %s:", place)
        chooser.inject(place, chooser.beyond_level2(chooser.stored(place)))
    env.model.declare_uncorrectable(target, 1)
    clean = lpns_on(env, writes, members, members[1])[3]

    # Start from an empty log with the event masked
    await env.regs.write("INT_ENABLE", 0)
    await env.regs.write("INT_STATUS", 0xFFFFFFFF)
    while await env.regs.read("LOG_STATUS") & defs["ANF_LOG_STATUS_COUNT_MASK"]:
        await env.regs.write("LOG_POP", defs["ANF_LOG_POP_POP_MASK"])
    uncorrectable = await event_count(env, UNCORRECTABLE_EVENT)
    before = await all_counters(env)
    block_offset = env.cycle() - await env.regs.read("CYCLE_LO")

    timer = RecoveryTimer(env)
    read = await env.read(target)
    second = await env.read(clean)
    await env.wait_done([read, second], 1_000_000)
    dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    assert read.status == UNCORRECTABLE, f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}"
    assert 1 not in read.chunks_written, "the failed codeword's 1 KiB reached the data buffer"
    check_returned(env, [second], writes)
    changes = counter_changes(before, await all_counters(env))
    expected = expected_changes(1, STEP_ALL)
    log_counters(env, changes, expected)
    log_recovery_times(env, [("uncorrectable", timer.elapsed(read, members[1]))], codewords=1,
                       sweep_reads=SHORT_SWEEP, member_count=len(members))

    count = await event_count(env, UNCORRECTABLE_EVENT) - uncorrectable
    status = await env.regs.read("INT_STATUS")
    masked_irq = int(dut.irq.value)
    entries = await env.regs.read("LOG_STATUS") & defs["ANF_LOG_STATUS_COUNT_MASK"]
    events = await env.regs.read("LOG_EVENTS")
    seen = await env.regs.read("LOG_TIME_LO") + block_offset
    dut._log.info("uncorrectable events +%d, INT_STATUS %#x, irq %d with the event masked, log entries %d, "
                  "oldest events %#x at cycle %d", count, status, masked_irq, entries, events, seen)
    assert count == 1, f"{count} uncorrectable events counted"
    assert status & (1 << UNCORRECTABLE_EVENT), "INT_STATUS bit 2 not set"
    assert masked_irq == 0, "irq high with the event masked"
    assert entries == 1 and events == 1 << UNCORRECTABLE_EVENT, f"log {entries} entries, events {events:#x}"
    assert read.accept_cycle - 8 <= seen <= read.response_cycle + 8, \
        f"log entry at cycle {seen}, read from {read.accept_cycle} to {read.response_cycle}"
    await env.regs.write("INT_ENABLE", 1 << UNCORRECTABLE_EVENT)
    await env.cycles(2)
    assert int(dut.irq.value) == 1, "irq low with bit 2 set and enabled"

    flag = await env.read_table(defs["ANF_TBL_READ_CNT"], key[1])
    dut._log.info("READ_CNT of superblock %d: %s", key[1], None if flag is None else f"{flag:#x}")
    assert flag is not None, "READ_CNT window read got no answer"
    assert flag & REFRESH_FLAG, "superblock not flagged for refresh"
    check_counters(changes, expected)
    env.finish()
