"""Top-level tests of level-1 failures and recovery"""

import time
from dataclasses import dataclass
from pathlib import Path

import numpy as np

import cocotb

from dv.env import die_model, onfi, refmodel
from dv.env.refmodel import OK, UNCORRECTABLE
from dv.models import channel, ldpc_bf, ldpc_ms, ldpc_ms_float
from gc_tests import (CLOSED, MediaWatch, check_map, finish, gc_bring_up, gc_counts, start_gc,
                      superblock_state, table_entry, wait_commands, wait_until)
from top_helpers import (DIE_TIMEOUT_EVENT, SLOTS_PER_DIE_WORDLINE, bring_up, event_count, stripe_members,
                         write_and_flush)

CW_BITS = onfi.CW_BYTES * 8
INFORMATION_BITS = 8320
LEVEL2_WEIGHTS = (34, 36, 38)
BEYOND_LEVEL2_WEIGHT = 260
SEARCH_ATTEMPTS = 600
UNCORRECTABLE_EVENT = 2
STEP_LEVEL2_ONLY = 0x1
STEP_ALL = 0xF
MAX_STEP = 15
STEP_COUNTERS = ("LEVEL2_ATTEMPTS", "LEVEL2_SUCCESSES", "SWEEP_ATTEMPTS", "SWEEP_SUCCESSES",
                 "SOFT_ATTEMPTS", "SOFT_SUCCESSES")
SWEEP_READS = 6
SWEEP_SIGMA = 0.30
SOFT_SIGMAS = (0.444, 0.43, 0.42, 0.41, 0.40)
SOFT_PAGE_SIGMA = 0.43
SOFT_PAGE_LPNS = 6
SOFT_PAGE_LPNS_CI = 2
SOFT_PAGE_SHARE = 0.95
PATTERN_FILE = Path(__file__).resolve().parent / "cases" / "level2_patterns.txt"


def stored_patterns():
    """Level-2 error patterns kept with the tests, tried before a new search."""
    lines = PATTERN_FILE.read_text().splitlines() if PATTERN_FILE.exists() else []
    return [np.array([int(value) for value in line.split()], dtype=np.int64)
            for line in lines if line.strip() and not line.startswith("#")]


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
        self.pool = [(pattern, ldpc_ms.MAX_ITERATIONS) for pattern in stored_patterns()]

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


def codeword_key(env, lpn, index, members=None):
    """(die, block, page, plane, position) of the latest copy of one codeword of an LPN.
    Parity codewords are left out, because some carry a tag that looks valid."""
    members = members or stripe_members(env)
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


@dataclass
class Ladder:
    """Expected result of every recovery step for one stored codeword."""

    key: tuple
    level1: bool
    level2: bool
    calibrated: int = None
    sweep: bool = None
    soft: bool = None

    @property
    def step(self):
        """The step that delivers the codeword, or None when none of levels 1 to 3 does."""
        for name in ("level1", "level2", "sweep", "soft"):
            if getattr(self, name):
                return name
        return None


class LadderModel:
    """Runs the recovery steps of a codeword on the die model's threshold-voltage reads
    with the bit-exact decoder models, before the design sees the reads."""

    def __init__(self, env, sweep_reads):
        self.env = env
        self.flash = env.flash
        self.sweep_reads = sweep_reads
        self.values = env.vendor.offset_values
        self.table = env.llr_entries
        decode = env.defs["ANF_DECODE_RESET"]
        self.ms_offset = (decode & env.defs["ANF_DECODE_MS_OFFSET_MASK"]) >> env.defs["ANF_DECODE_MS_OFFSET_SHIFT"]
        self.hard_limit = (decode & env.defs["ANF_DECODE_MS_HARD_MAX_ITER_MASK"]) \
            >> env.defs["ANF_DECODE_MS_HARD_MAX_ITER_SHIFT"]
        self.soft_limit = (decode & env.defs["ANF_DECODE_MS_SOFT_MAX_ITER_MASK"]) \
            >> env.defs["ANF_DECODE_MS_SOFT_MAX_ITER_SHIFT"]

    def stored(self, key):
        page = self.flash.pages[key[:4]]
        start = key[4] * onfi.CW_BYTES
        return np.unpackbits(np.frombuffer(page[start:start + onfi.CW_BYTES], dtype=np.uint8), bitorder="little")

    def read(self, key, step=None):
        return self.flash.codeword_bits(key, 0 if step is None else self.values[step])

    def hard_decode(self, bits, word):
        result = ldpc_ms.decode(bits[None, :], None, None, False, self.table, self.ms_offset, self.hard_limit)
        return bool((result.bits[0][:INFORMATION_BITS] == word[:INFORMATION_BITS]).all())

    def evaluate(self, key):
        word = self.stored(key)
        plain = self.read(key)
        level1 = bool((np.ravel(ldpc_bf.decode(plain).word)[:INFORMATION_BITS] == word[:INFORMATION_BITS]).all())
        outcome = Ladder(key, level1, False)
        if level1:
            return outcome
        outcome.level2 = self.hard_decode(plain, word)
        if outcome.level2:
            return outcome
        reads = [self.read(key, step) for step in range(self.sweep_reads)]
        outcome.calibrated = channel.sweep_calibrated_step(reads)
        hard = self.read(key, outcome.calibrated)
        outcome.sweep = self.hard_decode(hard, word)
        if outcome.sweep:
            return outcome
        lower = self.read(key, max(outcome.calibrated - 1, 0))
        upper = self.read(key, min(outcome.calibrated + 1, MAX_STEP))
        result = ldpc_ms.decode(hard[None, :], lower[None, :], upper[None, :], True, self.table, self.ms_offset,
                                self.soft_limit)
        outcome.soft = bool((result.bits[0][:INFORMATION_BITS] == word[:INFORMATION_BITS]).all())
        return outcome


async def step_counters(env):
    return {name: await env.regs.read(name) for name in STEP_COUNTERS}


def counter_changes(before, after):
    return {name: after[name] - before[name] for name in before}


def log_counters(env, changes, expected):
    for name in changes:
        env.log.info("  %-16s +%d (expected +%d)", name, changes[name], expected.get(name, 0))


def check_counters(changes, expected):
    wrong = {name: (changes[name], expected.get(name, 0)) for name in changes
             if changes[name] != expected.get(name, 0)}
    assert not wrong, f"recovery counters (seen, expected): {wrong}"


class RecoveryTimer:
    """Recovery time of a read as seen at the ports: from the end of the fourth codeword
    data out of its die after the read was accepted (its slot), to its response."""

    def __init__(self, env):
        self.env = env
        self.ends = {}
        for phy in env.phys:
            phy.codeword_listeners.append(self.record)

    def record(self, channel_number, ce, start, end, between):
        self.ends.setdefault(self.env.geometry.die_number(channel_number, ce), []).append(end)

    def elapsed(self, read, die):
        after = [end for end in self.ends.get(die, []) if end > read.accept_cycle]
        assert len(after) >= 4, f"{read.name()}: {len(after)} codewords moved from die {die}"
        return read.response_cycle - after[3]


def step_bound(env, step, sweep_reads=SWEEP_READS, member_count=None, codewords=4):
    """Worst case of the recovery steps up to and including one step: each read a set
    features, a page read and one codeword of data out, each step one decode of 20
    iterations. Rebuild peers are decoded at level 1 and, when that fails, read again
    for level 2. The codewords of one slot share their die and the one min-sum decoder,
    so the bound is that of one codeword times their number."""
    timing = env.onfi_timing()
    array = env.flash.timing
    command_words = 12
    read = (8 * timing["t_feat"] + timing["t_wb"] + array.t_r + timing["t_rr"] + timing["t_ccs"]
            + onfi.CW_WORDS + timing["t_rhw"] + onfi.FRAME_CYCLES + command_words)
    decode = ldpc_ms.MAX_ITERATIONS * ldpc_ms.cycles_per_iteration()
    costs = {"level2": decode, "sweep": (sweep_reads + 1) * read + decode, "soft": 2 * read + decode}
    peers = (member_count or env.geometry.dies) - 1
    costs["rebuild"] = peers * read + peers * (read + decode)
    total = 0
    for name in ("level2", "sweep", "soft", "rebuild"):
        total += costs[name]
        if name == step:
            return codewords * total
    raise ValueError(step)


def log_recovery_times(env, times, codewords=4, sweep_reads=SWEEP_READS, member_count=None):
    """times: (step, cycles) of every recovered read, codewords: those of a read that recover."""
    for step in ("level2", "sweep", "soft", "rebuild", "uncorrectable"):
        seen = [cycles for name, cycles in times if name == step]
        if not seen:
            continue
        bound = step_bound(env, "rebuild" if step == "uncorrectable" else step, sweep_reads, member_count,
                           codewords)
        env.log.info("  recovery to %-13s %d reads, longest %d cycles, bound of the steps up to it %d cycles (%s)",
                     step, len(seen), max(seen), bound, "within" if max(seen) <= bound else "over")


def offset_reads(env, die, page_key, since):
    """Signed offset values of the page's level at every read of one page since a cycle."""
    level = page_key[1] % onfi.LEVELS
    return [record.offsets[level] for record in env.flash.reads_of(die, since)
            if (record.block, record.page, record.plane) == page_key]


def check_features(env, die, since):
    """Every set features of the die changes its level, so none repeats a step already set."""
    repeated = [record for record in env.flash.features_of(die, since) if record.value == record.previous]
    assert not repeated, f"die {die}: {len(repeated)} set features without a change, first {repeated[0]}"


async def soft_ready_env(dut, sigma, sweep_reads=SWEEP_READS, **options):
    """Bring-up with the threshold-voltage channel, every step enabled and a short sweep."""
    env = await bring_up(dut, errors=die_model.ErrorModel(sigma=sigma), **options)
    await env.regs.write("RECOVERY", env.compose("RECOVERY", STEP_ENABLE=STEP_ALL, SWEEP_OFFSETS=sweep_reads))
    return env


def centred_shift(env, sweep_reads):
    """Block shift that puts the ideal read level on the last sweep step, so that the
    valley of the filtered histogram falls on the bin below it and the calibrated step
    is the centred one."""
    return env.vendor.offset_values[sweep_reads - 1]


def choose_lpn(env, model, writes, wanted):
    """First LPN whose four codewords all meet wanted(outcomes), with the outcomes."""
    for lpn in sorted(writes):
        outcomes = []
        for index in range(4):
            outcome = model.evaluate(codeword_key(env, lpn, index))
            outcomes.append(outcome)
            if outcome.step is None:
                break
        if len(outcomes) == 4 and wanted(outcomes):
            return lpn, outcomes
    return None, None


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

    # Enable level 2 only, because the rebuild of the open stripe would recover the lost codeword
    recovery = await env.regs.read("RECOVERY")
    step_mask = env.defs["ANF_RECOVERY_STEP_ENABLE_MASK"]
    await env.regs.write("RECOVERY", (recovery & ~step_mask) | (1 << env.defs["ANF_RECOVERY_STEP_ENABLE_SHIFT"]))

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


def level_lpns(env, writes, level):
    return {lpn: command for lpn, command in writes.items() if codeword_key(env, lpn, 0)[2] % onfi.LEVELS == level}


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_read_level_sweep(dut):
    """A page whose read level has shifted so far that levels 1 and 2 fail at offset 0:
    the sweep reads it at every step, finds the valley and delivers it, the die sees each
    offset set before its read and the default restored before the next plain read."""
    env = await soft_ready_env(dut, SWEEP_SIGMA)
    writes = await written_lpns(env)
    die, block = codeword_key(env, sorted(writes)[0], 0)[:2]
    shift = centred_shift(env, SWEEP_READS)
    env.flash.set_block_shift(die, block, [shift, 0, 0])
    dut._log.info("die %d block %d: lower pages shifted by %d steps, sigma %.3f, %d sweep reads",
                  die, block, shift, SWEEP_SIGMA, SWEEP_READS)

    # Choose the LPNs from the models
    model = LadderModel(env, SWEEP_READS)
    target, outcomes = choose_lpn(env, model, level_lpns(env, writes, 0),
                                  lambda found: all(outcome.step == "sweep" for outcome in found))
    assert target is not None, "no LPN of the shifted pages that only the sweep recovers"
    for outcome in outcomes:
        dut._log.info("  lpn %d %s: calibrated step %d, the model delivers at the sweep", target, outcome.key,
                      outcome.calibrated)
    plain, plain_outcomes = choose_lpn(env, model, level_lpns(env, writes, 1),
                                       lambda found: all(outcome.step == "level1" for outcome in found))
    assert plain is not None, "no LPN of the middle pages that level 1 decodes"
    page_key = codeword_key(env, target, 0)[1:4]
    plain_key = codeword_key(env, plain, 0)[1:4]

    # Read the shifted LPN
    timer = RecoveryTimer(env)
    before = await step_counters(env)
    started = env.cycle()
    read = await env.read(target)
    await env.wait_done([read], 600_000)
    dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    check_returned(env, [read], writes)
    changes = counter_changes(before, await step_counters(env))
    expected = {"LEVEL2_ATTEMPTS": 4, "SWEEP_ATTEMPTS": 4, "SWEEP_SUCCESSES": 4}
    log_counters(env, changes, expected)
    log_recovery_times(env, [("sweep", timer.elapsed(read, die))])
    check_counters(changes, expected)

    # Check the offsets the die saw
    values = offset_reads(env, die, page_key, started)
    steps = [env.vendor.offset_values[step] for step in range(SWEEP_READS)]
    calibrated = {env.vendor.offset_values[outcome.calibrated] for outcome in outcomes}
    dut._log.info("reads of block %d page %d plane %d at offsets %s", *page_key, values)
    assert values and values[0] == 0, "the host read of the page was not a plain read"
    assert set(values[1:]) <= set(steps) | calibrated, f"reads at offsets outside the sweep: {values[1:]}"
    assert set(steps) <= set(values[1:]), f"sweep steps {steps} not all read"
    assert len(values) - 1 >= SWEEP_READS + 1, f"{len(values) - 1} recovery reads, a sweep needs at least " \
                                               f"{SWEEP_READS + 1}"
    check_features(env, die, started)

    # Read a plain page of the same die
    restored_from = env.cycle()
    second = await env.read(plain)
    await env.wait_done([second], 200_000)
    check_returned(env, [second], writes)
    plain_reads = [record for record in env.flash.reads_of(die, restored_from)
                   if (record.block, record.page, record.plane) == plain_key]
    dut._log.info("plain read of lpn %d: offsets %s", plain, [record.offsets for record in plain_reads])
    assert plain_reads, "no page read of the plain LPN"
    assert plain_reads[0].offsets == (0, 0, 0), f"plain read with offsets {plain_reads[0].offsets} still set"
    check_features(env, die, started)
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_soft_reread(dut):
    """A page at the level-3 1% point of the threshold-voltage channel: the sweep's
    calibrated read fails level 2, the two strobe reads one step below and above it give
    the soft bits, and level 3 delivers the codeword."""
    env = None
    for sigma in SOFT_SIGMAS:
        if env is None:
            env = await soft_ready_env(dut, sigma)
            writes = await written_lpns(env)
            die, block = codeword_key(env, sorted(writes)[0], 0)[:2]
            shift = centred_shift(env, SWEEP_READS)
            env.flash.set_block_shift(die, block, [shift] * onfi.LEVELS)
        else:
            env.flash.error_model.sigma = sigma
            env.llr_entries = env.default_llr_table()
            await env.write_table(env.defs["ANF_TBL_LLR"], [value & env.defs["ANF_LLR_VALUE_MASK"]
                                                            for value in env.llr_entries])
        dut._log.info("sigma %.3f (hard bit error rate %.2f%%), LLR table %s", sigma,
                      100 * channel.tv_hard_crossover(sigma), env.llr_entries)
        model = LadderModel(env, SWEEP_READS)
        target, outcomes = choose_lpn(env, model, writes,
                                      lambda found: any(outcome.step == "soft" for outcome in found))
        if target is not None:
            break
    assert target is not None, "no LPN whose codewords the soft re-read recovers"
    for outcome in outcomes:
        dut._log.info("  lpn %d %s: calibrated step %s, the model delivers at %s", target, outcome.key,
                      outcome.calibrated, outcome.step)
    page_key = codeword_key(env, target, 0)[1:4]
    counts = {step: sum(1 for outcome in outcomes if outcome.step == step) for step in ("level2", "sweep", "soft")}
    expected = {"LEVEL2_ATTEMPTS": 4 - sum(1 for outcome in outcomes if outcome.level1),
                "LEVEL2_SUCCESSES": counts["level2"],
                "SWEEP_ATTEMPTS": 4 - counts["level2"], "SWEEP_SUCCESSES": counts["sweep"],
                "SOFT_ATTEMPTS": counts["soft"], "SOFT_SUCCESSES": counts["soft"]}

    timer = RecoveryTimer(env)
    before = await step_counters(env)
    started = env.cycle()
    read = await env.read(target)
    await env.wait_done([read], 800_000)
    dut._log.info("%s: %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - read.accept_cycle)
    check_returned(env, [read], writes)
    changes = counter_changes(before, await step_counters(env))
    log_counters(env, changes, expected)
    deepest = "soft" if counts["soft"] else "sweep"
    log_recovery_times(env, [(deepest, timer.elapsed(read, die))])
    check_counters(changes, expected)

    # Check the strobe reads around each calibrated step
    values = offset_reads(env, die, page_key, started)
    dut._log.info("reads of block %d page %d plane %d at offsets %s", *page_key, values)
    for outcome in outcomes:
        if outcome.step != "soft":
            continue
        lower = env.vendor.offset_values[max(outcome.calibrated - 1, 0)]
        upper = env.vendor.offset_values[min(outcome.calibrated + 1, MAX_STEP)]
        centre = env.vendor.offset_values[outcome.calibrated]
        assert lower in values and upper in values, f"strobe reads at {lower} and {upper} missing"
        assert values.index(upper) > values.index(centre), f"upper strobe {upper} before any read at {centre}"
    check_features(env, die, started)
    env.finish()


def float_soft(model, outcome):
    """The floating-point model's level-3 decode of the soft re-read of one codeword."""
    key = outcome.key
    word = model.stored(key)
    reads = [model.read(key, step) for step in
             (outcome.calibrated, max(outcome.calibrated - 1, 0), min(outcome.calibrated + 1, MAX_STEP))]
    result = ldpc_ms_float.decode(*(bits[None, :] for bits in reads), True, model.table, model.ms_offset,
                                  model.soft_limit)
    return bool((result.bits[0][:INFORMATION_BITS] == word[:INFORMATION_BITS]).all())


async def soft_reread_page(dut, count=SOFT_PAGE_LPNS):
    """Codewords of a block whose read levels have shifted and whose raw bit error rate is
    so high that levels 1 and 2 fail even at the calibrated level: with the LLR table at
    its reset values, the soft re-read delivers at least 95% of them, as the
    floating-point model does on the same reads, and the rebuild the rest. The first
    count LPNs of the block are read, and at least 20 of every 24 codewords must reach
    the soft re-read."""
    async def keep_reset_table(env):
        entries = []
        for index in range(channel.TABLE_ENTRIES):
            value = await env.read_table(env.defs["ANF_TBL_LLR"], index)
            assert value is not None, "LLR table read got no answer"
            entries.append(value - (1 << channel.LLR_BITS) if value >> (channel.LLR_BITS - 1) else value)
        env.llr_entries = entries
        await env.regs.write("RECOVERY", env.compose("RECOVERY", STEP_ENABLE=STEP_ALL, SWEEP_OFFSETS=SWEEP_READS))

    env = await bring_up(dut, errors=die_model.ErrorModel(sigma=SOFT_PAGE_SIGMA), before_intake=keep_reset_table)
    dut._log.info("LLR table at reset %s, sigma %.3f (hard bit error rate %.2f%%)", env.llr_entries,
                  SOFT_PAGE_SIGMA, 100 * channel.tv_hard_crossover(SOFT_PAGE_SIGMA))
    writes = await written_lpns(env)
    die, block = codeword_key(env, sorted(writes)[0], 0)[:2]
    lpns = [lpn for lpn in sorted(writes) if codeword_key(env, lpn, 0)[:2] == (die, block)][:count]
    assert len(lpns) == count, f"only {len(lpns)} LPNs on die {die} block {block}"
    shift = centred_shift(env, SWEEP_READS)
    env.flash.set_block_shift(die, block, [shift] * onfi.LEVELS)
    dut._log.info("die %d block %d shifted by %d steps, reading lpns %s", die, block, shift, lpns)

    # Run the ladder of every codeword on the models first
    model = LadderModel(env, SWEEP_READS)
    outcomes = [model.evaluate(codeword_key(env, lpn, index)) for lpn in lpns for index in range(4)]
    reached = [outcome for outcome in outcomes if outcome.step in ("soft", None)]
    floating = sum(1 for outcome in reached if float_soft(model, outcome))
    counts = {step: sum(1 for outcome in outcomes if outcome.step == step)
              for step in ("level1", "level2", "sweep", "soft", None)}
    dut._log.info("bit-exact models: %d codewords, level 1 %d, level 2 %d, sweep %d, soft %d, left to the "
                  "rebuild %d; floating-point level 3 %d of %d", len(outcomes), counts["level1"], counts["level2"],
                  counts["sweep"], counts["soft"], counts[None], floating, len(reached))
    needed = -(-20 * len(outcomes) // 24)
    assert len(reached) >= needed, \
        f"{len(reached)} of {len(outcomes)} codewords fail levels 1 and 2 after the sweep, at least {needed} needed"
    assert floating >= SOFT_PAGE_SHARE * len(reached), \
        f"the floating-point model recovers only {floating} of {len(reached)}, so the error rate is too high"
    expected = {"LEVEL2_ATTEMPTS": len(outcomes) - counts["level1"], "LEVEL2_SUCCESSES": counts["level2"],
                "SWEEP_ATTEMPTS": len(outcomes) - counts["level1"] - counts["level2"],
                "SWEEP_SUCCESSES": counts["sweep"], "SOFT_ATTEMPTS": len(reached), "SOFT_SUCCESSES": counts["soft"],
                "REBUILD_ATTEMPTS": counts[None], "REBUILD_SUCCESSES": counts[None]}

    # Read them all at once
    names = STEP_COUNTERS + ("REBUILD_ATTEMPTS", "REBUILD_SUCCESSES")
    before = {name: await env.regs.read(name) for name in names}
    reads = [await env.read(lpn) for lpn in lpns]
    await env.wait_done(reads, 4_000_000)
    longest = max(read.response_cycle - read.accept_cycle for read in reads)
    check_returned(env, reads, writes)
    changes = counter_changes(before, {name: await env.regs.read(name) for name in names})
    log_counters(env, changes, expected)
    dut._log.info("per step: level 2 %d of %d, sweep %d of %d, soft %d of %d, rebuild %d of %d; longest read "
                  "%d cycles", changes["LEVEL2_SUCCESSES"], changes["LEVEL2_ATTEMPTS"], changes["SWEEP_SUCCESSES"],
                  changes["SWEEP_ATTEMPTS"], changes["SOFT_SUCCESSES"], changes["SOFT_ATTEMPTS"],
                  changes["REBUILD_SUCCESSES"], changes["REBUILD_ATTEMPTS"], longest)
    assert changes["SOFT_SUCCESSES"] >= SOFT_PAGE_SHARE * len(reached), \
        f"the soft re-read delivered {changes['SOFT_SUCCESSES']} of {len(reached)} codewords"
    check_counters(changes, expected)
    env.finish()


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_soft_reread_page(dut):
    """The soft re-read page with 2 LPNs, 8 codewords."""
    await soft_reread_page(dut, count=SOFT_PAGE_LPNS_CI)


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_soft_reread_page_long(dut):
    """The soft re-read page with 6 LPNs, 24 codewords."""
    await soft_reread_page(dut)


async def check_reset_values(env):
    """Every register that has a reset value in the header reads it."""
    defs = env.defs
    for name, value in sorted(defs.items()):
        if not name.endswith("_RESET") or name == "ANF_STATUS_RESET":
            continue
        register = name[len("ANF_"):-len("_RESET")]
        if f"ANF_REG_{register}" not in defs:
            continue
        if register == "INT_STATUS":
            value |= defs["ANF_INT_READY_MASK"]
        got = await env.regs.read(register)
        assert got == value, f"{register} reads {got:#010x} after reset, reset value {value:#010x}"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_reset_mid_level3(dut):
    """Reset while level 3 decodes the codewords of a read and map misses wait on a
    stalled map port: every register reads its reset value, the dies come back without
    offsets, and a read queued for the first cycle after reset completes."""
    env = await soft_ready_env(dut, SOFT_SIGMAS[0], backpressure=False)
    writes = await written_lpns(env)
    die, block = codeword_key(env, sorted(writes)[0], 0)[:2]
    shift = centred_shift(env, SWEEP_READS)
    env.flash.set_block_shift(die, block, [shift] * onfi.LEVELS)

    # Choose a codeword that reaches level 3
    model = LadderModel(env, SWEEP_READS)
    target = None
    for lpn in sorted(writes):
        outcome = model.evaluate(codeword_key(env, lpn, 0))
        if outcome.sweep is False:
            target = lpn
            break
    assert target is not None, "no codeword that the sweep leaves to level 3"
    upper = env.vendor.offset_values[min(outcome.calibrated + 1, MAX_STEP)]
    page_key = outcome.key[1:4]
    dut._log.info("lpn %d %s: sweep fails, upper strobe at offset %d", target, outcome.key, upper)

    # Wait for the upper strobe read, which level 3 follows
    started = env.cycle()
    read = await env.read(target)
    deadline = started + 400_000
    while upper not in offset_reads(env, die, page_key, started):
        assert env.cycle() < deadline, "no strobe read seen"
        assert not read.done.is_set(), f"{read.name()} returned before its strobe reads"
        await env.cycles(100)
    await env.cycles(onfi.CW_WORDS + 300)
    soft = await env.regs.read("SOFT_ATTEMPTS")
    assert soft > 0, "SOFT_ATTEMPTS still zero after the strobe reads"

    # Leave map misses outstanding
    env.dut.cfg_axi_stall.value = 254
    misses = [await env.read(lpn) for lpn in env.fresh_lpns(16)]
    await env.cycles(200)
    outstanding = sum(1 for command in misses if not command.done.is_set())
    dut._log.info("resetting at cycle %d with level 3 running (SOFT_ATTEMPTS %d) and %d of %d map misses "
                  "outstanding", env.cycle(), soft, outstanding, len(misses))
    assert not read.done.is_set(), f"{read.name()} returned before the reset"
    assert outstanding > 0, "no map miss outstanding at the reset"

    queued = []

    async def first_cycle():
        env.dut.cfg_axi_stall.value = 0
        env.flash.format()
        env.flash.error_model.sigma = None
        env.flash.shifts = {}
        env.fill_map()
        queued.append(await env.read(env.fresh_lpns(1)[0]))

    await env.reset_dut(8, before_release=first_cycle)
    released = env.released_at
    identifier = await env.regs.read("ID")
    assert identifier == env.defs["ANF_ID_RESET"], f"ID {identifier:#x} in the first access after reset"
    await env.wait_ready()
    await check_reset_values(env)
    dut._log.info("every register at its reset value, recovery counters zero")
    await env.configure()

    # Check the first commands after reset
    fresh = await written_lpns(env, 8)
    await env.wait_done(queued)
    early = queued[0]
    assert early.status == OK and early.read_data == bytes(refmodel.PAGE), f"{early.name()} after reset"
    reads = [await env.read(lpn) for lpn in fresh]
    await env.wait_done(reads)
    check_returned(env, reads, fresh)
    offsets = {record.offsets for record in env.flash.read_log if record.cycle >= released}
    features = [record for record in env.flash.feature_log if record.cycle >= released]
    dut._log.info("%d reads after reset returned their data, read offsets after reset %s, set features %d",
                  len(reads), sorted(offsets), len(features))
    assert offsets <= {(0, 0, 0)}, f"reads with offsets after reset: {offsets}"
    assert not features, f"set features after reset without recovery: {features[0]}"
    env.finish()


async def displacement_run(dut, stage_min, dies):
    """Host reads of every LPN on a few dies, each codeword failing level 1, with fewer
    host-read staging slots than reads."""
    async def policy(env):
        await env.regs.write("STAGE_MIN", env.compose("STAGE_MIN", **stage_min))

    env = await bring_up(dut, before_intake=policy)
    members = stripe_members(env)
    count = (len(members) - 1) * SLOTS_PER_DIE_WORDLINE if dies > 1 else SLOTS_PER_DIE_WORDLINE
    writes = await written_lpns(env, count)
    chosen = sorted({codeword_key(env, lpn, 0)[0] for lpn in writes})[:dies]
    targets = [lpn for lpn in sorted(writes) if codeword_key(env, lpn, 0)[0] in chosen]
    host_slots = 64 - sum(value for name, value in stage_min.items() if name != "HOST_READ")
    chooser = ErrorChooser(env, seed=61)
    pattern, iterations = chooser.level2_pattern(chooser.stored(codeword_key(env, targets[0], 0)))
    pages = {codeword_key(env, lpn, 0)[:4] for lpn in targets}
    for page in pages:
        bits = np.concatenate([position * CW_BITS + pattern for position in range(onfi.CW_PER_PAGE)])
        env.flash.add_bit_errors(*page, bits)
    dut._log.info("%d reads of dies %s against %d host-read staging slots, every codeword with the same %d "
                  "errors (level 2 in %d iterations)", len(targets), chosen, host_slots, len(pattern), iterations)

    reads_before = {die: len(env.flash.reads_of(die)) for die in chosen}
    attempts, successes = await level2_counters(env)
    reads = [await env.read(lpn) for lpn in targets]
    await env.wait_done(reads, 3_000_000)
    attempts_after, successes_after = await level2_counters(env)
    latest = max(read.response_cycle - read.accept_cycle for read in reads)
    page_reads = {die: len(env.flash.reads_of(die)) - reads_before[die] for die in chosen}
    dut._log.info("%d reads answered, longest %d cycles, page reads per die %s for %d pages, LEVEL2_ATTEMPTS +%d, "
                  "LEVEL2_SUCCESSES +%d", len(reads), latest, page_reads, len(pages), attempts_after - attempts,
                  successes_after - successes)
    check_returned(env, reads, writes)
    assert attempts_after - attempts == 4 * len(targets), "LEVEL2_ATTEMPTS"
    assert successes_after - successes == 4 * len(targets), "LEVEL2_SUCCESSES"
    env.finish()


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_displacement(dut):
    """Host reads of one die hold every host-read staging slot while their codewords wait
    for recovery contexts, and more host pages of the die wait in its page register: the
    fresh reads of recovery must displace them, and every read answers with its data."""
    await displacement_run(dut, dict(HOST_READ=4, HOST_WRITE=20, GC=20, RECOV=16), dies=1)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_displacement_full_staging(dut):
    """The same with the minimum share of every class at 1, so host reads hold 61 of the
    64 staging slots, over the data dies of a whole stripe."""
    await displacement_run(dut, dict(HOST_READ=1, HOST_WRITE=1, GC=1, RECOV=1), dies=3)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_gc_read_timeout(dut):
    """A die stays busy in the page read of a GC read and is reset at the read timeout: the
    read's codewords start the ladder with fresh reads, every live slot is moved, the
    victim is erased without that die, and GC goes on with the next victim."""
    good = (0, 1, 2)
    stuck_die, victim, stuck_page = 1, 0, 0
    groups = {}

    # Restore two superblocks with one written wordline each and half of its slots live, so the
    # moves fill whole GC die wordlines
    def drive(env, restored):
        for block in (0, 1):
            lpns = env.fresh_lpns((len(good) - 1) * SLOTS_PER_DIE_WORDLINE)
            groups[block] = lpns
            restored.superblock(block, lpns, set(lpns[1::2]), wordlines=1)

    # Leave only level 2 enabled, which is all that a fresh read of a clean page needs
    recovery = {"RECOVERY": STEP_LEVEL2_ONLY}
    env = await gc_bring_up(dut, good=good, drive=drive, settings=recovery)
    lpns = groups[0] + groups[1]
    env.watch = MediaWatch(env, lpns)
    timeout_read = await env.regs.read("TIMEOUT_READ")
    env.flash.inject("stuck_read", stuck_die, victim, stuck_page)
    live_stuck = [lpn for lpn in groups[victim] if env.model.expected_content(lpn) is not None
                  and codeword_key(env, lpn, 0, good)[:3] == (stuck_die, victim, stuck_page)]
    dut._log.info("die %d holds ready/busy low in its first read of block %d page %d (%d live slots there), "
                  "TIMEOUT_READ %d", stuck_die, victim, stuck_page, len(live_stuck), timeout_read)
    assert live_stuck, "no live slot in the page of the stuck read"
    await check_map(env, lpns, "before GC")

    names = STEP_COUNTERS + ("REBUILD_ATTEMPTS", "REBUILD_SUCCESSES")
    before = {name: await env.regs.read(name) for name in names}
    timeouts = await event_count(env, DIE_TIMEOUT_EVENT)
    erased_before, parked_before = await gc_counts(env)
    await start_gc(env)

    # Wait for the timeout and the die reset
    async def timed_out():
        return await event_count(env, DIE_TIMEOUT_EVENT) > timeouts

    await wait_until(env, timed_out, "die timeout")
    stuck_at = next(entry[4] for entry in env.flash.log if entry[0] == "stuck_read")
    resets = [op.end for kind, die, _, op in env.watch.recorder.of_kind("reset") if die == stuck_die
              and op.end > stuck_at]
    assert resets, f"die {stuck_die} timed out without a reset"
    reset_at = resets[0]
    dut._log.info("stuck read confirmed at cycle %d, die reset at %d (%d cycles later)", stuck_at, reset_at,
                  reset_at - stuck_at)
    assert reset_at - stuck_at >= timeout_read, f"die reset {reset_at - stuck_at} cycles after the read"
    pending = await table_entry(env, "BAD_DIE", victim | env.defs["ANF_BAD_DIE_INDEX_PENDING"])
    dut._log.info("pending row of superblock %d %#x", victim, pending)

    # Wait for both victims to be erased
    def erased(count):
        async def check():
            return (await gc_counts(env))[0] >= erased_before + count
        return check

    # Report GC reads past the written wordline even when the erases never come
    unfinished = None
    try:
        await wait_until(env, erased(1), f"erase of superblock {victim}")
        first_erased = env.cycle()
        await wait_until(env, erased(2), "erase of the second victim")
    except AssertionError as error:
        unfinished = error
    beyond = [entry for entry in env.watch.page_reads() if entry[2] in groups and entry[3] >= onfi.LEVELS]
    assert not beyond, f"{len(beyond)} GC page reads beyond the written wordline, first (cycle, die, block, page, " \
                       f"plane) {beyond[0]}"
    if unfinished is not None:
        raise unfinished
    erased_dies = env.watch.erased_blocks()
    frozen = await table_entry(env, "BAD_DIE", victim)
    states = [await superblock_state(env, block) for block in groups]
    dut._log.info("erased dies per superblock %s, frozen row of superblock %d %#x, states %s",
                  {block: sorted(dies) for block, dies in erased_dies.items()}, victim, frozen, states)
    assert erased_dies.get(1) == set(good), f"superblock 1 erased on dies {sorted(erased_dies.get(1, ()))}"
    assert CLOSED not in states, f"superblock states {states} after both erases"
    erased_count, parked = await gc_counts(env)
    assert (erased_count - erased_before, parked - parked_before) == (2, 0), \
        f"GC_COUNT +{erased_count - erased_before} erased, +{parked - parked_before} parked"

    # Check the recovery of the failed read
    changes = counter_changes(before, {name: await env.regs.read(name) for name in names})
    failed = changes["LEVEL2_ATTEMPTS"]
    expected = {"LEVEL2_ATTEMPTS": failed, "LEVEL2_SUCCESSES": failed}
    log_counters(env, changes, expected)
    fresh = [record.cycle for record in env.flash.reads_of(stuck_die, reset_at)
             if (record.block, record.page) == (victim, stuck_page)]
    dut._log.info("%d codewords of the failed read recovered, page reads of block %d page %d after the reset at "
                  "cycles %s, victim erased %d cycles after the reset", failed, victim, stuck_page,
                  fresh[:8], first_erased - reset_at)
    assert failed and failed % 4 == 0 and failed <= 4 * onfi.SLOTS_PER_PAGE * env.geometry.planes, \
        f"{failed} codewords went to recovery, expected whole slots of one page"
    assert fresh, "no read of the failed page after the die reset"
    check_counters(changes, expected)

    # Check that no data was lost
    await check_map(env, lpns, "after GC")
    reads = [await env.read(lpn) for lpn in lpns if env.model.expected_content(lpn) is not None]
    await wait_commands(env, reads)

    # Check the bad-die rows of the victim last, so the checks above still run when they fail
    if not pending >> stuck_die & 1:
        env.errors.append(f"die {stuck_die} not set in the pending row of superblock {victim} after its timeout")
    if erased_dies.get(victim) != set(good) - {stuck_die}:
        env.errors.append(f"superblock {victim} erased on dies {sorted(erased_dies.get(victim, ()))}, expected "
                          f"{sorted(set(good) - {stuck_die})}")
    if not frozen >> stuck_die & 1:
        env.errors.append(f"die {stuck_die} not in the new frozen row of superblock {victim}")
    finish(env)

