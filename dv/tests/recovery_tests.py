"""Top-level tests of level-1 failures and recovery"""

import time

import numpy as np

import cocotb

from dv.env import onfi, refmodel
from dv.env.refmodel import OK, UNCORRECTABLE
from dv.models import ldpc_bf, ldpc_ms
from top_helpers import SLOTS_PER_DIE_WORDLINE, bring_up, event_count, stripe_members, write_and_flush

CW_BITS = onfi.CW_BYTES * 8
INFORMATION_BITS = 8320
LEVEL2_WEIGHTS = (34, 36, 38)
BEYOND_LEVEL2_WEIGHT = 260
SEARCH_ATTEMPTS = 600
UNCORRECTABLE_EVENT = 2
STEP_LEVEL2_ONLY = 0x1


class ErrorChooser:
    """Chooses raw bit errors for a stored codeword from the bit-exact decoder models:
    patterns that level 1 cannot correct and level 2 can, or that defeat both."""

    def __init__(self, env, seed):
        self.env = env
        self.log = env.log
        self.rng = np.random.default_rng(seed)
        self.table = env.llr_entries
        self.offset = (env.defs["ANF_DECODE_RESET"] & env.defs["ANF_DECODE_MS_OFFSET_MASK"]) \
            >> env.defs["ANF_DECODE_MS_OFFSET_SHIFT"]
        self.level2_limit = (env.defs["ANF_DECODE_RESET"] & env.defs["ANF_DECODE_MS_HARD_MAX_ITER_MASK"]) \
            >> env.defs["ANF_DECODE_MS_HARD_MAX_ITER_SHIFT"]
        self.pool = []

    def stored(self, key):
        page = self.env.flash.pages[key[:4]]
        start = key[4] * onfi.CW_BYTES
        return np.unpackbits(np.frombuffer(page[start:start + onfi.CW_BYTES], dtype=np.uint8), bitorder="little")

    def level1(self, word, positions):
        raw = word.copy()
        raw[positions] ^= 1
        result = ldpc_bf.decode(raw)
        # A decode that stops at its limit is delivered too when its information checks
        return bool((np.ravel(result.word)[:INFORMATION_BITS] == word[:INFORMATION_BITS]).all())

    def level2(self, word, positions):
        raw = word.copy()
        raw[positions] ^= 1
        result = ldpc_ms.decode(raw[None, :], None, None, False, self.table, self.offset, self.level2_limit)
        corrected = bool((result.bits[0][:INFORMATION_BITS] == word[:INFORMATION_BITS]).all())
        return corrected, int(result.iterations[0])

    def level2_pattern(self, word, minimum_iterations=1):
        """Errors that level 1 fails on and level 2 corrects in at least minimum_iterations."""
        started = time.time()
        candidates = [pattern for pattern, iterations in self.pool if iterations >= minimum_iterations]
        for attempt in range(SEARCH_ATTEMPTS + len(candidates)):
            if attempt < len(candidates):
                positions = candidates[attempt]
            else:
                weight = LEVEL2_WEIGHTS[attempt % len(LEVEL2_WEIGHTS)]
                positions = np.sort(self.rng.choice(CW_BITS, weight, replace=False))
            if self.level1(word, positions):
                continue
            corrected, iterations = self.level2(word, positions)
            if corrected and iterations >= minimum_iterations:
                if attempt >= len(candidates):
                    self.pool.append((positions, iterations))
                self.log.info("  %d errors: level-1 model fails, level-2 model corrects in %d iterations "
                              "(%.1f s of search)", len(positions), iterations, time.time() - started)
                return positions, iterations
        raise AssertionError(f"no level-2 pattern found in {SEARCH_ATTEMPTS} attempts")

    def beyond_level2(self, word):
        positions = np.sort(self.rng.choice(CW_BITS, BEYOND_LEVEL2_WEIGHT, replace=False))
        assert not self.level1(word, positions), "level-1 model corrects the uncorrectable pattern"
        corrected, _ = self.level2(word, positions)
        assert not corrected, "level-2 model corrects the uncorrectable pattern"
        self.log.info("  %d errors: level-1 and level-2 models both fail", len(positions))
        return positions

    def inject(self, key, positions):
        page_bits = key[4] * CW_BITS + np.asarray(positions, dtype=np.int64)
        self.env.flash.add_bit_errors(*key[:4], page_bits)


def codeword_key(env, lpn, index):
    """(die, block, page, plane, position) of the latest copy of one codeword of an LPN.
    Parity codewords are left out, because some carry a tag that looks valid."""
    members = stripe_members(env)
    keys = [key for key in env.flash.find_codewords(lpn, index)
            if key[0] != members[key[2] // onfi.LEVELS % len(members)]]
    assert keys, f"lpn {lpn} codeword {index} is not on the media"
    return max(keys, key=lambda key: env.flash.tags[key].sequence)


async def level2_counters(env):
    return await env.regs.read("LEVEL2_ATTEMPTS"), await env.regs.read("LEVEL2_SUCCESSES")


async def written_lpns(env, count=SLOTS_PER_DIE_WORDLINE):
    lpns = env.fresh_lpns(count)
    commands = await write_and_flush(env, lpns)
    await env.wait_quiet(1000)
    return {command.lpn: command for command in commands if command.op == refmodel.WRITE}


def check_returned(env, reads, writes):
    for read in reads:
        assert read.status == OK, f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}"
        assert read.read_data == writes[read.lpn].data, f"{read.name()} returned other data"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_level2_directed(dut):
    """Codewords with chosen errors that level 1 fails on and level 2 corrects: the reads
    return the written data and the level-2 counters count each decode."""
    env = await bring_up(dut)
    writes = await written_lpns(env)
    lpns = sorted(writes)
    chooser = ErrorChooser(env, seed=11)

    # Choose the failing codewords
    failing = [(lpns[0], 1), (lpns[0], 2), (lpns[5], 0)]
    for lpn, index in failing:
        key = codeword_key(env, lpn, index)
        dut._log.info("lpn %d codeword %d at %s:", lpn, index, key)
        positions, _ = chooser.level2_pattern(chooser.stored(key))
        chooser.inject(key, positions)

    attempts, successes = await level2_counters(env)
    uncorrectable = await event_count(env, UNCORRECTABLE_EVENT)
    reads = [await env.read(lpn) for lpn in (lpns[0], lpns[5], lpns[9])]
    await env.wait_done(reads, 400_000)
    for read in reads:
        dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                      read.response_cycle - read.accept_cycle)
    check_returned(env, reads, writes)

    attempts_after, successes_after = await level2_counters(env)
    uncorrectable_after = await event_count(env, UNCORRECTABLE_EVENT)
    dut._log.info("LEVEL2_ATTEMPTS +%d, LEVEL2_SUCCESSES +%d, uncorrectable events +%d (expected %d, %d, 0)",
                  attempts_after - attempts, successes_after - successes, uncorrectable_after - uncorrectable,
                  len(failing), len(failing))
    assert attempts_after - attempts == len(failing), "LEVEL2_ATTEMPTS"
    assert successes_after - successes == len(failing), "LEVEL2_SUCCESSES"
    assert uncorrectable_after == uncorrectable, "uncorrectable event counted"

    dut._log.info("STEP_ENABLE bit 0 clear: a level-1 failure fails without a decode")
    await env.regs.write("RECOVERY", env.compose("RECOVERY", STEP_ENABLE=0, SWEEP_OFFSETS=16))
    env.model.declare_uncorrectable(lpns[5], 0)
    again = await env.read(lpns[5])
    await env.wait_done([again], 400_000)
    attempts_last, _ = await level2_counters(env)
    uncorrectable_last = await event_count(env, UNCORRECTABLE_EVENT)
    dut._log.info("%s: %s, LEVEL2_ATTEMPTS +%d, uncorrectable events +%d", again.name(),
                  refmodel.STATUS_NAMES[again.status], attempts_last - attempts_after,
                  uncorrectable_last - uncorrectable_after)
    assert again.status == UNCORRECTABLE, f"{again.name()} returned {refmodel.STATUS_NAMES[again.status]}"
    assert attempts_last == attempts_after, "level 2 ran with STEP_ENABLE bit 0 clear"
    assert uncorrectable_last - uncorrectable_after == 1, "uncorrectable event count"
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_recovery_contexts_busy(dut):
    """Level-1 failures arrive faster than the recovery contexts free up: every read still
    returns its data or UNCORRECTABLE, nothing hangs and no failing byte reaches AXI."""
    env = await bring_up(dut)
    contexts = (await env.regs.read("GEOMETRY0") & env.defs["ANF_GEOMETRY0_RECOV_CONTEXTS_MASK"]) \
        >> env.defs["ANF_GEOMETRY0_RECOV_CONTEXTS_SHIFT"]
    writes = await written_lpns(env)
    chooser = ErrorChooser(env, seed=23)

    # Every codeword of three LPNs of one page, and one codeword beyond level 2
    by_page = {}
    for lpn in writes:
        by_page.setdefault(codeword_key(env, lpn, 0)[:4], []).append(lpn)
    page, members = max(by_page.items(), key=lambda item: len(item[1]))
    members = sorted(members, key=lambda lpn: codeword_key(env, lpn, 0)[4])
    assert len(members) == onfi.SLOTS_PER_PAGE, f"page {page} holds LPNs {members}"
    correctable, lost = members[:3], members[3]
    failing = 0
    for lpn in correctable:
        for index in range(4):
            key = codeword_key(env, lpn, index)
            dut._log.info("lpn %d codeword %d at %s:", lpn, index, key)
            positions, _ = chooser.level2_pattern(chooser.stored(key))
            chooser.inject(key, positions)
            failing += 1
    key = codeword_key(env, lost, 2)
    dut._log.info("lpn %d codeword 2 at %s:", lost, key)
    chooser.inject(key, chooser.beyond_level2(chooser.stored(key)))
    env.model.declare_uncorrectable(lost, 2)
    failing += 1
    dut._log.info("%d failing codewords in one page against %d recovery contexts", failing, contexts)
    assert failing > contexts

    # Count codewords moved from the die: the host reads need 16, fresh reads add more
    moved = []
    for phy in env.phys:
        phy.codeword_listeners.append(
            lambda channel, ce, start, end, between: moved.append(end)
            if env.geometry.die_number(channel, ce) == page[0] else None)
    attempts, successes = await level2_counters(env)
    reads = [await env.read(lpn) for lpn in members]
    await env.wait_done(reads, 1_000_000)
    for read in reads:
        dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                      read.response_cycle - read.accept_cycle)
    attempts_after, successes_after = await level2_counters(env)
    host_codewords = onfi.CW_PER_PAGE // onfi.SLOTS_PER_PAGE * len(members)
    dut._log.info("codewords moved from die %d: %d (%d for the host reads), LEVEL2_ATTEMPTS +%d, "
                  "LEVEL2_SUCCESSES +%d", page[0], len(moved), host_codewords, attempts_after - attempts,
                  successes_after - successes)
    check_returned(env, reads[:3], writes)
    assert reads[3].status == UNCORRECTABLE, f"{reads[3].name()} returned {refmodel.STATUS_NAMES[reads[3].status]}"
    assert len(moved) > host_codewords, "no fresh read, so the contexts were never all busy"
    assert attempts_after - attempts == failing, "LEVEL2_ATTEMPTS"
    assert successes_after - successes == failing - 1, "LEVEL2_SUCCESSES"
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_level2_uncorrectable(dut):
    """A codeword beyond level 2: the read returns UNCORRECTABLE without that 1 KiB, with one
    uncorrectable event in the counter, INT_STATUS, irq and the error log."""
    env = await bring_up(dut)
    defs = env.defs
    await env.regs.write("RECOVERY", env.compose("RECOVERY", STEP_ENABLE=STEP_LEVEL2_ONLY, SWEEP_OFFSETS=16))
    await env.regs.write("INT_ENABLE", 1 << UNCORRECTABLE_EVENT)
    writes = await written_lpns(env)
    lpns = sorted(writes)
    chooser = ErrorChooser(env, seed=37)
    target = lpns[2]
    key = codeword_key(env, target, 1)
    dut._log.info("lpn %d codeword 1 at %s:", target, key)
    chooser.inject(key, chooser.beyond_level2(chooser.stored(key)))
    env.model.declare_uncorrectable(target, 1)

    # Start from an empty log and clear status
    await env.regs.write("INT_STATUS", 0xFFFFFFFF)
    while await env.regs.read("LOG_STATUS") & defs["ANF_LOG_STATUS_COUNT_MASK"]:
        await env.regs.write("LOG_POP", defs["ANF_LOG_POP_POP_MASK"])
    assert int(dut.irq.value) == 0, "irq high before the read"
    uncorrectable = await event_count(env, UNCORRECTABLE_EVENT)
    attempts, successes = await level2_counters(env)
    before = env.cycle()
    block_before = await env.regs.read("CYCLE_LO")
    block_offset = before - block_before

    read = await env.read(target)
    clean = await env.read(lpns[3])
    await env.wait_done([read, clean], 400_000)
    dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    assert read.status == UNCORRECTABLE, f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}"
    assert 1 not in read.chunks_written, "the failed codeword's 1 KiB reached the data buffer"
    check_returned(env, [clean], writes)

    count = await event_count(env, UNCORRECTABLE_EVENT) - uncorrectable
    status = await env.regs.read("INT_STATUS")
    irq = int(dut.irq.value)
    log_status = await env.regs.read("LOG_STATUS")
    entries = log_status & defs["ANF_LOG_STATUS_COUNT_MASK"]
    events = await env.regs.read("LOG_EVENTS")
    stamp = await env.regs.read("LOG_TIME_LO")
    attempts_after, successes_after = await level2_counters(env)
    dut._log.info("uncorrectable events +%d, INT_STATUS %#x, irq %d, log entries %d, oldest events %#x at "
                  "block cycle %d, LEVEL2_ATTEMPTS +%d, LEVEL2_SUCCESSES +%d", count, status, irq, entries,
                  events, stamp, attempts_after - attempts, successes_after - successes)
    assert count == 1, f"{count} uncorrectable events counted"
    assert status & (1 << UNCORRECTABLE_EVENT), "INT_STATUS bit 2 not set"
    assert irq == 1, "irq low with bit 2 set and enabled"
    assert entries == 1 and events == 1 << UNCORRECTABLE_EVENT, f"log {entries} entries, events {events:#x}"
    seen = stamp + block_offset
    assert read.accept_cycle - 8 <= seen <= read.response_cycle + 8, \
        f"log entry at cycle {seen}, read from {read.accept_cycle} to {read.response_cycle}"
    assert attempts_after - attempts == 1 and successes_after == successes, "level-2 counters"

    dut._log.info("popping the entry and clearing the status")
    await env.regs.write("LOG_POP", defs["ANF_LOG_POP_POP_MASK"])
    await env.regs.write("INT_STATUS", 1 << UNCORRECTABLE_EVENT)
    assert await env.regs.read("LOG_STATUS") & defs["ANF_LOG_STATUS_COUNT_MASK"] == 0
    await env.cycles(2)
    assert int(dut.irq.value) == 0, "irq still high after the status was cleared"
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_reset_mid_level2(dut):
    """Reset while level 2 decodes a codeword, then a read and an APB access in the first
    cycle after reset."""
    env = await bring_up(dut, backpressure=False)
    writes = await written_lpns(env)
    lpns = sorted(writes)
    chooser = ErrorChooser(env, seed=41)
    target = lpns[7]
    key = codeword_key(env, target, 3)
    dut._log.info("lpn %d codeword 3 at %s:", target, key)
    positions, iterations = chooser.level2_pattern(chooser.stored(key), minimum_iterations=8)
    chooser.inject(key, positions)
    span = iterations * ldpc_ms.cycles_per_iteration()
    dut._log.info("level-2 decode expected to take about %d cycles (%d iterations)", span, iterations)

    attempts, _ = await level2_counters(env)
    read = await env.read(target)
    deadline = env.cycle() + 200_000
    while (await level2_counters(env))[0] == attempts:
        assert env.cycle() < deadline, "level 2 never started"
        if read.done.is_set():
            counters = await level2_counters(env)
            raise AssertionError(f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]} after "
                                 f"{read.response_cycle - read.accept_cycle} cycles with level-2 counters "
                                 f"{counters}, before level 2 was seen to start")
    started = env.cycle()
    await env.cycles(span // 3)
    assert not read.done.is_set(), f"{read.name()} returned {env.cycle() - started} cycles into level 2"
    dut._log.info("level 2 started by cycle %d, resetting at cycle %d", started, env.cycle())

    queued = []

    async def first_cycle():
        env.flash.format()
        env.fill_map()
        queued.append(await env.read(env.fresh_lpns(1)[0]))

    await env.reset_dut(8, before_release=first_cycle)
    identifier = await env.regs.read("ID")
    assert identifier == env.defs["ANF_ID_RESET"], f"ID {identifier:#x} in the first access after reset"
    await env.wait_ready()
    counters = await level2_counters(env)
    assert counters == (0, 0), f"level-2 counters {counters} after reset"
    await env.configure()
    fresh = await written_lpns(env, 8)
    await env.wait_done(queued)
    early = queued[0]
    assert early.status == OK and early.read_data == bytes(refmodel.PAGE), f"{early.name()} after reset"
    reads = [await env.read(lpn) for lpn in fresh]
    await env.wait_done(reads)
    check_returned(env, reads, fresh)
    dut._log.info("%d reads after reset returned their data", len(reads))
    env.finish()
