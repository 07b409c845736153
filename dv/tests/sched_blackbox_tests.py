"""Suspend, read grouping and free-pool rules of anf_top_ci at the ports"""

import collections

import cocotb
from cocotb.triggers import ValueChange

from blackbox_tests import expected_offsets
from dv.env import die_model, onfi, refmodel
from dv.env.env import AnfEnv
from dv.env.refmodel import OK
from dv.env.regs import parse_header
from gc_tests import (CLOSED, FREE, OPEN, RC_HOST, Drive, MediaWatch, block_slots, finish, free_count, gc_bring_up,
                      place_of, table_entry, wait_commands, wait_until)
from recovery_tests import (SOFT_SIGMAS, STEP_ALL, SWEEP_READS, SWEEP_SIGMA, LadderModel, centred_shift, check_counters,
                            check_returned, codeword_key, counter_changes, log_counters, soft_ready_env, step_counters,
                            written_lpns)
from top_helpers import (SLOTS_PER_DIE_WORDLINE, OpRecorder, bring_up, located, split_ppa, stripe_members,
                         write_and_flush)

CODEWORDS_PER_SLOT = onfi.CW_PER_PAGE // onfi.SLOTS_PER_PAGE

# Suspend runs. The window is below the specification's minimum, which only bounds read
# waits, and these runs check no read wait.
RESUME_WINDOW = 34_000
REACH_TRIALS = 3
REACH_PROGRAM_CYCLES = 150_000
BUDGET = 3
BUDGET_PROGRAM_CYCLES = 120_000
READ_INTERVAL = 300
BACKGROUND_DEPTH = 6
# Allowance for the block's own stages from the die queue to phy_tx. The suspend figure is
# the specification's. The page read figure borrows the command-to-array-read figure, which
# covers the longer path from cmd_req.
SUSPEND_PIPELINE = 32
COMMAND_PATH = 40
DATA_OUT_COMMAND_WORDS = 7
STATUS_WORDS = 2

# Host-read class at its minimum, the other classes taking every other slot
HOST_READ_MINIMUM = dict(HOST_READ=1, HOST_WRITE=31, GC=24, RECOV=8)

# Join trials
JOIN_TRIGGERS = (0, 6, 8, 11, 12)
JOIN_TRIGGERS_CI = (0, 8, 11, 12)
JOIN_DELAYS = (0, 150)
JOIN_GROUP_SLOTS = (0, 1, 2)
JOIN_POLL_CYCLES = 8

# Offset runs
SOFT_OVERLAP_LPNS = 2
SWEEP_WINDOW = 8_000
SWEEP_PROGRAM_CYCLES = 250_000
SWEEP_SUSPEND_LPNS = 2
SWEEP_PLAIN_LPNS = 2

# Free pool
# Written in this order, so the pool loses superblocks out of order and side by side
RESTORED_BLOCKS = (15, 0, 5, 6, 7, 12)


class ArrivalProbe:
    """Every read taken into anf_dsched, with its cycle, class and address."""

    def __init__(self, env):
        self.env = env
        self.reads = []
        self.listeners = []
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.env.dut
        last = int(dut.dsched_read_seq.value)
        while True:
            await ValueChange(dut.dsched_read_seq)
            seq = int(dut.dsched_read_seq.value)
            if seq == 0:
                last = 0
                continue
            if (seq - last) & 0xFFFFFFFF != 1:
                self.env.errors.append(f"read arrival probe missed {(seq - last - 1) & 0xFFFFFFFF} transfers "
                                       f"before cycle {int(dut.dsched_read_cycle.value)}")
            last = seq
            block, page, plane, slot, die = split_ppa(int(dut.dsched_read_ppa.value))
            record = {"cycle": int(dut.dsched_read_cycle.value), "class": int(dut.dsched_read_class.value),
                      "die": die, "key": (block, page, plane, slot)}
            self.reads.append(record)
            for listener in self.listeners:
                listener(record)

    def host_reads(self, die, since=0):
        return [record for record in self.reads
                if record["die"] == die and record["class"] == RC_HOST and record["cycle"] >= since]


class DataOutStops:
    """Data outs stopped inside a slot and continued by a column change. Only a suspend may
    stop a data out, so a suspend must reach the channel between the stop and the column
    change, and one slot stops at most once."""

    def __init__(self, env):
        self.env = env
        self.current = {}
        self.suspends = collections.defaultdict(list)
        self.stops = 0
        vendor = env.vendor
        self.suspend_opcodes = (vendor.prog_suspend, vendor.erase_suspend)
        for phy in env.phys:
            phy.listeners.append(self.on_op)
            phy.codeword_listeners.append(self.on_codeword)

    def on_codeword(self, channel, ce, start, end, between):
        transfer = self.current.get((channel, ce))
        if transfer is not None:
            transfer["codewords"] += 1
            transfer["last_end"] = end

    def on_op(self, op):
        if op.status_op or not op.cmds:
            return
        if op.cmds[-1] in self.suspend_opcodes:
            self.suspends[op.channel].append(op.start)
        if op.cmds[-1] != onfi.COLUMN_END or op.row() is None:
            return
        key = (op.channel, op.ce)
        transfer = self.current.get(key)
        column = op.column()
        if (transfer is not None and transfer["row"] == op.row() and column % onfi.SLOT_BYTES
                and column == transfer["column"] + transfer["codewords"] * onfi.CW_BYTES):
            self.stops += 1
            slot = column // onfi.SLOT_BYTES
            transfer["stops"][slot] += 1
            stopped = transfer["last_end"]
            if not any(stopped < cycle < op.start for cycle in self.suspends[op.channel]):
                self.env.errors.append(f"ch{op.channel} ce{op.ce}: data out stopped at cycle {stopped} and "
                                       f"continued at {op.start} with no suspend on the channel in between")
            if transfer["stops"][slot] > 1:
                self.env.errors.append(f"ch{op.channel} ce{op.ce}: slot {slot} of a data out stopped "
                                       f"{transfer['stops'][slot]} times")
            return
        self.current[key] = {"row": op.row(), "column": column, "codewords": 0, "stops": collections.Counter(),
                             "last_end": op.end}


class ChannelLog:
    """Codewords of every chip enable with their cycles, and the die operations."""

    def __init__(self, env):
        self.env = env
        self.codewords = collections.defaultdict(list)
        self.listeners = []
        self.recorder = OpRecorder(env)
        for phy in env.phys:
            phy.codeword_listeners.append(self.on_codeword)

    def on_codeword(self, channel, ce, start, end, between):
        die = self.env.geometry.die_number(channel, ce)
        self.codewords[die].append((start, end))
        for listener in self.listeners:
            listener(die, start, end)

    def ops_of(self, die, *kinds):
        return [op for kind, number, _, op in self.recorder.ops if number == die and (not kinds or kind in kinds)]


def reach_bound(env):
    """Cycles from a read's arrival in its die queue, with the suspend allowed, to the suspend
    opcode on phy_tx while the channel moves data: the rest of one codeword, T_RHW and the
    pipeline of the die scheduler and the sequencer. No running short sequence of this run
    is longer (no set features is sent)."""
    return onfi.CW_WORDS + env.onfi_timing()["t_rhw"] + SUSPEND_PIPELINE


async def programming_env(dut, window, budget, program_cycles, settings=None, **options):
    """A drive with one restored superblock on every die, whose programs last program_cycles.
    Returns the environment and the readable LPNs by die in page order."""
    timing = die_model.DieTiming.short()
    timing.t_prog = program_cycles
    pool = []

    def drive(env, restored):
        wordlines = 2
        lpns = env.fresh_lpns(block_slots(env, 0, wordlines))
        restored.superblock(0, lpns, set(lpns), wordlines=wordlines)
        pool.extend(lpns)

    env = await gc_bring_up(dut, good=range(8), timing=timing, drive=drive,
                            settings={"SUSPEND_BUDGET": budget, "RESUME_WINDOW": window, **(settings or {})},
                            **options)
    env.watch = MediaWatch(env, pool)
    by_die = collections.defaultdict(list)
    for lpn in pool:
        by_die[place_of(env, lpn)[0]].append(lpn)
    for lpns in by_die.values():
        lpns.sort(key=lambda lpn: place_of(env, lpn)[1:])
    return env, by_die


async def start_program(env, log):
    """Write two die wordlines and wait for the program confirm on a die of channel 0.
    Returns (die, cycle of its 10h, the writes)."""
    writes = [await env.write(lpn) for lpn in env.fresh_lpns(2 * SLOTS_PER_DIE_WORDLINE)]

    async def confirmed():
        return any(kind == "program" and op.cmds[-1] == onfi.PROGRAM_END and op.channel == 0
                   for kind, _, _, op in log.recorder.ops)

    await wait_until(env, confirmed, "a program confirm on channel 0", limit_cycles=200_000)
    kind, die, _, op = next(entry for entry in log.recorder.ops if entry[0] == "program"
                            and entry[3].cmds[-1] == onfi.PROGRAM_END and entry[3].channel == 0)
    env.log.info("die %d (channel 0) programs from cycle %d for %d cycles", die, op.end, env.flash.timing.t_prog)
    return die, op.end, writes


class Background:
    """Keeps host reads outstanding on chosen dies, slot by slot through their pages, so
    that their data outs queue on the channel."""

    def __init__(self, env, by_die, dies, depth=BACKGROUND_DEPTH):
        self.env = env
        self.by_die = by_die
        self.dies = dies
        self.depth = depth
        self.reads = []
        self.running = True
        self.open = collections.Counter()
        for die in dies:
            cocotb.start_soon(self.feed(die))

    async def feed(self, die):
        index = 0
        lpns = self.by_die[die]
        waiting = []
        while self.running:
            waiting = [read for read in waiting if not read.done.is_set()]
            self.open[die] = len(waiting)
            if len(waiting) < self.depth:
                read = await self.env.read(lpns[index % len(lpns)])
                index += 1
                waiting.append(read)
                self.reads.append(read)
            else:
                await self.env.cycles(100)

    def outstanding(self):
        return {die: self.open[die] for die in self.dies}


def suspensions(log, die, since):
    """(suspend, resume) pairs of a die after a cycle, resume None while still suspended."""
    pairs = []
    for kind, number, _, op in log.recorder.ops:
        if number != die or op.start < since:
            continue
        if kind == "suspend":
            pairs.append([op, None])
        elif kind == "resume" and pairs and pairs[-1][1] is None:
            pairs[-1][1] = op
    return pairs


# Suspend reach
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_suspend_reach(dut):
    """Dies 0, 4 and 6 of channel 0 keep data outs queued while die 2 programs. A read for
    die 2 that arrives after the resume window has passed gets its suspend opcode onto the
    bus within reach_bound cycles of its arrival in the die queue, in every trial."""
    env, by_die = await programming_env(dut, RESUME_WINDOW, 255, REACH_PROGRAM_CYCLES)
    log = ChannelLog(env)
    stops = DataOutStops(env)
    arrivals = ArrivalProbe(env)
    bound = reach_bound(env)
    die, confirm, writes = await start_program(env, log)
    others = [number for number in range(env.geometry.dies) if number != die
              and env.geometry.die_channel(number) == 0 and by_die.get(number)]
    dut._log.info("reads queued on dies %s of channel 0, suspend reach bound %d cycles", others, bound)

    # Keep the other dies streaming from before the window ends
    await env.cycles(max(0, confirm + RESUME_WINDOW - 15_000 - env.cycle()))
    background = Background(env, by_die, others)
    last_resume = confirm
    errors = []
    trials = []
    for trial in range(REACH_TRIALS):
        await env.cycles(max(0, last_resume + RESUME_WINDOW + 1000 - env.cycle()))
        queued = background.outstanding()
        issued = env.cycle()
        read = await env.read(by_die[die][trial])

        async def arrived():
            return bool(arrivals.host_reads(die, issued))

        await wait_until(env, arrived, f"trial {trial}: read of die {die} in its die queue", limit_cycles=20_000,
                         stall_cycles=20_000)
        arrival = arrivals.host_reads(die, issued)[0]["cycle"]

        async def suspended():
            return any(op.start >= arrival for op in log.ops_of(die, "suspend"))

        await wait_until(env, suspended, f"trial {trial}: suspend of die {die}", limit_cycles=100_000,
                         stall_cycles=100_000)
        suspend = next(op for op in log.ops_of(die, "suspend") if op.start >= arrival)
        await wait_commands(env, [read], 200_000)

        async def resumed():
            return any(op.start > suspend.start for op in log.ops_of(die, "resume"))

        await wait_until(env, resumed, f"trial {trial}: resume of die {die}", limit_cycles=200_000)
        last_resume = next(op for op in log.ops_of(die, "resume") if op.start > suspend.start).start
        streamed = sum(1 for number in others for start, end in log.codewords[number]
                       if arrival <= end and start <= suspend.start)
        reach = suspend.start - arrival
        trials.append(reach)
        dut._log.info("trial %d: read arrived at %d with reads outstanding %s, suspend at %d after %d cycles "
                      "(bound %d), %d codewords of other dies in between, resume at %d", trial, arrival, queued,
                      suspend.start, reach, bound, streamed, last_resume)
        if sum(1 for count in queued.values() if count) < 2:
            errors.append(f"trial {trial}: only {queued} reads outstanding on the other dies at the arrival")
        if reach > bound:
            errors.append(f"trial {trial}: suspend {reach} cycles after the read arrived, bound {bound}")

    background.running = False
    await wait_commands(env, background.reads + writes, 2_000_000)
    dut._log.info("suspend reach over %d trials: %s cycles, bound %d, %d data outs stopped for a suspend",
                  len(trials), trials, bound, stops.stops)
    for text in errors:
        dut._log.error("%s", text)
    finish(env)
    assert not errors, errors[0]


# Page read command reach
def command_bound(env):
    """Cycles from a read's arrival in the queue of an idle die to its page read on phy_tx:
    the block's own stages, the data out in progress on the channel at its longest (both
    planes of a page, each with its command and T_CCS, 32 codewords and T_RHW) and one
    status read."""
    timing = env.onfi_timing()
    data_out = (onfi.CW_PER_PAGE * 2 * onfi.CW_WORDS + 2 * (DATA_OUT_COMMAND_WORDS + timing["t_ccs"])
                + timing["t_rhw"])
    status = STATUS_WORDS + timing["t_whr"] + timing["t_rhw"]
    return COMMAND_PATH + data_out + status


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_read_command_reach(dut):
    """Dies 0, 2 and 4 of channel 0 keep data outs queued, and reads arrive for idle die 6.
    Each page read command of die 6 reaches the bus within command_bound cycles of the read's
    arrival in its die queue, because a short command waits at most for the transfer in
    progress, never for transfers queued behind it."""
    env, by_die = await programming_env(dut, RESUME_WINDOW, 255, REACH_PROGRAM_CYCLES)
    log = ChannelLog(env)
    arrivals = ArrivalProbe(env)
    bound = command_bound(env)
    channel_dies = [die for die in range(env.geometry.dies) if env.geometry.die_channel(die) == 0
                    and by_die.get(die)]
    target, others = channel_dies[-1], channel_dies[:-1]
    background = Background(env, by_die, others)
    dut._log.info("reads queued on dies %s of channel 0, reads for die %d, command reach bound %d cycles", others,
                  target, bound)
    await env.cycles(20_000)

    errors = []
    trials = []
    reads = []
    for trial in range(REACH_TRIALS):
        queued = background.outstanding()
        issued = env.cycle()
        # Take a new page each time, so that every read needs its own page read
        reads.append(await env.read(by_die[target][trial * 2 * onfi.SLOTS_PER_PAGE]))

        async def arrived():
            return bool(arrivals.host_reads(target, issued))

        await wait_until(env, arrived, f"trial {trial}: read of die {target} in its die queue",
                         limit_cycles=20_000, stall_cycles=20_000)
        arrival = arrivals.host_reads(target, issued)[0]["cycle"]

        async def page_read():
            return any(op.start >= arrival for op in log.ops_of(target, "read", "read_queue"))

        await wait_until(env, page_read, f"trial {trial}: page read of die {target}", limit_cycles=200_000,
                         stall_cycles=100_000)
        command = next(op for op in log.ops_of(target, "read", "read_queue") if op.start >= arrival)
        await wait_commands(env, reads[-1:], 200_000)
        reach = command.start - arrival
        trials.append(reach)
        streamed = sum(1 for number in others for start, end in log.codewords[number]
                       if arrival <= end and start <= command.start)
        dut._log.info("trial %d: read arrived at %d with reads outstanding %s, page read at %d after %d cycles "
                      "(bound %d), %d codewords of other dies in between", trial, arrival, queued, command.start,
                      reach, bound, streamed)
        if sum(1 for count in queued.values() if count) < 2:
            errors.append(f"trial {trial}: only {queued} reads outstanding on the other dies at the arrival")
        if reach > bound:
            errors.append(f"trial {trial}: page read {reach} cycles after the read arrived, bound {bound}")
        await env.cycles(10_000)

    background.running = False
    await wait_commands(env, background.reads, 2_000_000)
    dut._log.info("page read command reach over %d trials: %s cycles, bound %d", len(trials), trials, bound)
    for text in errors:
        dut._log.error("%s", text)
    finish(env)
    assert not errors, errors[0]


# Resume window and budget under a sooner suspend
async def suspend_window_budget(dut, stage_min=None):
    """Reads for a programming die arrive every READ_INTERVAL cycles while the other dies of
    its channel keep data outs queued. The program is suspended exactly SUSPEND_BUDGET times,
    never during its data in, each suspend at least RESUME_WINDOW after the last resume,
    every suspension serves reads, and no page read reaches the die after the budget is spent
    until the program ends."""
    settings = {"STAGE_MIN": lambda env: env.compose("STAGE_MIN", **stage_min)} if stage_min else None
    env, by_die = await programming_env(dut, RESUME_WINDOW, BUDGET, BUDGET_PROGRAM_CYCLES, settings=settings)
    log = ChannelLog(env)
    stops = DataOutStops(env)
    die, confirm, writes = await start_program(env, log)
    others = [number for number in range(env.geometry.dies) if number != die
              and env.geometry.die_channel(number) == 0 and by_die.get(number)]
    background = Background(env, by_die, others)
    reads = []
    stop = []

    async def flood():
        index = 0
        while not stop:
            if sum(1 for read in reads if not read.done.is_set()) < 4:
                reads.append(await env.read(by_die[die][index % len(by_die[die])]))
                index += 1
            await env.cycles(READ_INTERVAL)

    cocotb.start_soon(flood())
    dut._log.info("reads for die %d every %d cycles from cycle %d, SUSPEND_BUDGET %d, RESUME_WINDOW %d", die,
                  READ_INTERVAL, env.cycle(), BUDGET, RESUME_WINDOW)

    async def program_done():
        return any(op.start > confirm for op in log.ops_of(die, "status"))

    await wait_until(env, program_done, f"end of the program on die {die}",
                     limit_cycles=BUDGET_PROGRAM_CYCLES + 400_000)
    stop.append(True)
    background.running = False
    await wait_commands(env, reads + background.reads + writes, 2_000_000)

    finished = next(op for op in log.ops_of(die, "status") if op.start > confirm).start
    pairs = [pair for pair in suspensions(log, die, 0) if pair[0].start < finished]
    page_reads = log.ops_of(die, "read", "read_queue", "cache_read")
    data_ins = [op for op in log.ops_of(die, "program")]
    errors = []
    previous = None
    for index, (suspend, resume) in enumerate(pairs):
        served = [op for op in page_reads if suspend.start < op.start and (resume is None or op.start < resume.start)]
        late = "" if previous is None else f", {suspend.start - previous - RESUME_WINDOW} cycles after its window"
        dut._log.info("suspend %d at %d, resume at %s, %d page reads inside%s", index, suspend.start,
                      resume.start if resume else None, len(served), late)
        if previous is not None and suspend.start - previous < RESUME_WINDOW:
            errors.append(f"suspend {index} at {suspend.start}, {suspend.start - previous} cycles after the resume "
                          f"at {previous}")
        if any(op.start <= suspend.start <= op.end for op in data_ins):
            errors.append(f"suspend {index} at {suspend.start} inside a program data in")
        if not served:
            errors.append(f"suspend {index} at {suspend.start} served no page read")
        if resume is None:
            errors.append(f"suspend {index} at {suspend.start} has no resume before the program ended")
        previous = resume.start if resume else suspend.start
    if pairs and pairs[0][0].start < confirm:
        errors.append(f"first suspend at {pairs[0][0].start} before the program confirm at {confirm}")
    if len(pairs) != BUDGET:
        errors.append(f"{len(pairs)} suspends of the program, SUSPEND_BUDGET {BUDGET}")
    if pairs and pairs[-1][1] is not None:
        spent = pairs[-1][1].start
        after = [op for op in page_reads if spent < op.start < finished]
        waited = [read for read in reads if read.accept_cycle < finished < read.response_cycle]
        dut._log.info("budget spent at %d, program ended at %d, %d reads waited for its end", spent, finished,
                      len(waited))
        if after:
            errors.append(f"page read at {after[0].start} after the budget was spent")
        if not waited:
            errors.append("no read waited for the end of the program")
    for read in reads + background.reads:
        if read.status != OK:
            errors.append(f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}")
    dut._log.info("%d reads of die %d, %d reads of the other dies, %d data outs stopped for a suspend", len(reads),
                  die, len(background.reads), stops.stops)
    for text in errors[:8]:
        dut._log.error("%s", text)
    finish(env)
    assert not errors, errors[0]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_suspend_window_budget(dut):
    """The window and the budget at the staging minimums of gc_bring_up."""
    await suspend_window_budget(dut)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_suspend_window_budget_host_read_minimum(dut):
    """The same with the host-read class at its minimum, so that the data outs of every die of
    the channel wait for staging and give way between slots."""
    await suspend_window_budget(dut, HOST_READ_MINIMUM)


# Offset reads beside host reads on one die
def page_offset_errors(env, die, block, started, chosen, targets):
    """Array reads of the die since a cycle against the recovery reads that the targets'
    codewords need: by offset on every page that holds a target, and none at an offset on
    a page without one. A page that no codeword of a target needs offsets for must be read
    with every level of the die at its default."""
    errors = []
    by_page = collections.defaultdict(list)
    for lpn in targets:
        by_page[codeword_key(env, lpn, 0)[2:4]].extend(chosen[lpn])
    records = env.flash.reads_of(die, started)
    for (page, plane), page_outcomes in sorted(by_page.items()):
        level = page % onfi.LEVELS
        seen = collections.Counter(record.offsets[level] for record in records
                                   if (record.block, record.page, record.plane) == (block, page, plane)
                                   and record.offsets[level] != 0)
        expected = expected_offsets(env, page_outcomes)
        env.log.info("page %d plane %d: array reads by offset %s, expected %s", page, plane,
                     dict(sorted(seen.items())), dict(sorted(expected.items())))
        if seen != expected:
            errors.append(f"page {page} plane {plane}: array reads by offset {dict(sorted(seen.items()))}, the "
                          f"recovery steps need {dict(sorted(expected.items()))}, one array read each")
    offset_pages = {key for key, outcomes in by_page.items() if expected_offsets(env, outcomes)}
    for record in records:
        if (record.page, record.plane) not in offset_pages and any(record.offsets):
            errors.append(f"read of page {record.page} plane {record.plane} at cycle {record.cycle} with offsets "
                          f"{record.offsets}, no codeword there needs an offset read")
    return errors


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_sweep_overlap_own_setting(dut):
    """Several LPNs of the shifted lower pages of one die need the sweep, and host reads of
    the unshifted middle and upper pages of the same die are read at the same time. Every
    offset read and every calibrated re-read is an array read of its own at its own setting,
    and every read of an unshifted page finds every level of the die at its default."""
    env = await soft_ready_env(dut, SWEEP_SIGMA)
    writes = await written_lpns(env)
    die, block = codeword_key(env, sorted(writes)[0], 0)[:2]
    env.flash.set_block_shift(die, block, [centred_shift(env, SWEEP_READS), 0, 0])
    model = LadderModel(env, SWEEP_READS)

    # Choose the shifted LPNs that only the sweep recovers
    chosen = {}
    plain = []
    for lpn in sorted(writes):
        key = codeword_key(env, lpn, 0)
        if key[2] % onfi.LEVELS:
            plain.append(lpn)
            continue
        outcomes = [model.evaluate(codeword_key(env, lpn, index)) for index in range(4)]
        if all(outcome.step == "sweep" for outcome in outcomes):
            chosen[lpn] = outcomes
    targets = sorted(chosen)[:3]
    assert len(targets) >= 2, f"{len(chosen)} LPNs of the shifted pages that only the sweep recovers"
    for lpn in targets:
        dut._log.info("lpn %d at %s: calibrated steps %s", lpn, codeword_key(env, lpn, 0)[:4],
                      [outcome.calibrated for outcome in chosen[lpn]])

    # Read the targets and the unshifted pages interleaved
    before = await step_counters(env)
    started = env.cycle()
    order = []
    for index, lpn in enumerate(targets):
        order.append(lpn)
        order.extend(plain[4 * index:4 * index + 4])
    reads = [await env.read(lpn) for lpn in order]
    await env.wait_done(reads, 3_000_000)
    dut._log.info("%d reads (%d on shifted pages) answered after %d cycles", len(reads), len(targets),
                  env.cycle() - started)
    check_returned(env, reads, writes)
    outcomes = [outcome for lpn in targets for outcome in chosen[lpn]]
    expected_counts = {
        "LEVEL2_ATTEMPTS": len(outcomes),
        "LEVEL2_SUCCESSES": 0,
        "SWEEP_ATTEMPTS": len(outcomes),
        "SWEEP_SUCCESSES": len(outcomes),
        "SOFT_ATTEMPTS": 0,
        "SOFT_SUCCESSES": 0,
    }
    changes = counter_changes(before, await step_counters(env))
    log_counters(env, changes, expected_counts)

    errors = page_offset_errors(env, die, block, started, chosen, targets)
    records = env.flash.reads_of(die, started)
    dut._log.info("die %d: %d array reads, %d at an offset", die, len(records),
                  sum(1 for record in records if any(record.offsets)))
    for text in errors[:8]:
        dut._log.error("%s", text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
    check_counters(changes, expected_counts)
    env.finish()


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_soft_overlap_own_setting(dut):
    """Every level of one die's block shifted, and the slots whose codewords reach level 3
    read together with slots that the sweep recovers. Each strobe read, each sweep read and
    each calibrated re-read is an array read of its own at its own setting."""
    env = None
    chosen = {}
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
        chosen = {}
        for lpn in sorted(writes):
            outcomes = []
            for index in range(4):
                outcomes.append(model.evaluate(codeword_key(env, lpn, index)))
                if outcomes[-1].step is None:
                    break
            if len(outcomes) == 4 and all(outcome.step is not None for outcome in outcomes):
                chosen[lpn] = outcomes
            soft = [lpn for lpn, found in chosen.items() if any(outcome.step == "soft" for outcome in found)]
            if len(soft) >= SOFT_OVERLAP_LPNS and len(chosen) > len(soft):
                break
        soft = [lpn for lpn, found in chosen.items() if any(outcome.step == "soft" for outcome in found)]
        if len(soft) >= SOFT_OVERLAP_LPNS:
            dut._log.info("sigma %.3f", sigma)
            break
    assert len(soft) >= SOFT_OVERLAP_LPNS, f"{len(soft)} LPNs whose codewords the soft re-read recovers"
    others = [lpn for lpn in chosen if lpn not in soft][:1]
    targets = soft[:SOFT_OVERLAP_LPNS] + others
    for lpn in targets:
        dut._log.info("lpn %d at %s: steps %s, calibrated %s", lpn, codeword_key(env, lpn, 0)[:4],
                      [outcome.step for outcome in chosen[lpn]], [outcome.calibrated for outcome in chosen[lpn]])

    before = await step_counters(env)
    started = env.cycle()
    reads = [await env.read(lpn) for lpn in targets]
    await env.wait_done(reads, 4_000_000)
    dut._log.info("%d reads answered after %d cycles", len(reads), env.cycle() - started)
    check_returned(env, reads, writes)
    outcomes = [outcome for lpn in targets for outcome in chosen[lpn]]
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
    errors = page_offset_errors(env, die, block, started, chosen, targets)
    for text in errors[:8]:
        dut._log.error("%s", text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
    check_counters(changes, expected_counts)
    env.finish()


# Sweep of a page on a programming die
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_sweep_during_program_suspend(dut):
    """Die 2 programs while LPNs of its shifted restored lower pages, which only the sweep
    recovers, and LPNs of its unshifted middle pages are read. Every page read of die 2 comes
    inside a suspension (the die model refuses a read while the program runs), every offset
    read is an array read of its own at its own setting, the unshifted pages are read with
    every level at its default, and every read returns its data."""
    defs = parse_header()
    recovery = (STEP_ALL << defs["ANF_RECOVERY_STEP_ENABLE_SHIFT"] & defs["ANF_RECOVERY_STEP_ENABLE_MASK"]) | \
        (SWEEP_READS << defs["ANF_RECOVERY_SWEEP_OFFSETS_SHIFT"] & defs["ANF_RECOVERY_SWEEP_OFFSETS_MASK"])
    env, by_die = await programming_env(dut, SWEEP_WINDOW, 255, SWEEP_PROGRAM_CYCLES, settings={"RECOVERY": recovery},
                                        errors=die_model.ErrorModel(sigma=SWEEP_SIGMA))
    log = ChannelLog(env)
    die, confirm, writes = await start_program(env, log)
    block = 0
    env.flash.set_block_shift(die, block, [centred_shift(env, SWEEP_READS), 0, 0])
    model = LadderModel(env, SWEEP_READS)

    # Choose sweep-only LPNs of the lower pages and plain LPNs of the middle pages
    chosen = {}
    plain = []
    for lpn in by_die[die]:
        key = codeword_key(env, lpn, 0)
        if key[2] % onfi.LEVELS == 1 and len(plain) < SWEEP_PLAIN_LPNS:
            plain.append(lpn)
        elif key[2] % onfi.LEVELS == 0 and len(chosen) < SWEEP_SUSPEND_LPNS:
            outcomes = [model.evaluate(codeword_key(env, lpn, index)) for index in range(4)]
            if all(outcome.step == "sweep" for outcome in outcomes):
                chosen[lpn] = outcomes
    targets = sorted(chosen)
    assert targets, "no LPN of the shifted lower pages that only the sweep recovers"
    dut._log.info("die %d programs from cycle %d, RECOVERY %#x, reading %s (sweep) and %s (plain)", die, confirm,
                  await env.regs.read("RECOVERY"), targets, plain)

    started = env.cycle()
    reads = [await env.read(lpn) for lpn in targets + plain]
    await wait_commands(env, reads, 2_000_000)
    ended = env.cycle()
    for read in reads:
        if read.status != OK:
            raise AssertionError(f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}")
    pairs = suspensions(log, die, confirm)
    page_reads = [op for op in log.ops_of(die, "read", "read_queue", "cache_read") if started <= op.start <= ended]
    inside = [op for op in page_reads if any(suspend.start < op.start and (resume is None or op.start < resume.start)
                                             for suspend, resume in pairs)]
    dut._log.info("%d reads answered after %d cycles, %d suspends of the program, %d of %d page reads of die %d "
                  "inside a suspension", len(reads), ended - started, len(pairs), len(inside), len(page_reads), die)
    errors = page_offset_errors(env, die, block, started, chosen, targets)
    if len(inside) != len(page_reads):
        errors.append(f"{len(page_reads) - len(inside)} page reads of die {die} outside a suspension")
    await wait_commands(env, writes, 2_000_000)
    for text in errors[:8]:
        dut._log.error("%s", text)
    finish(env)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


# Host reads that land around the last slot of a data out
async def join_around_last_slot(dut, triggers=JOIN_TRIGGERS, delays=JOIN_DELAYS):
    """A read group of slots 0 to 2 of one page is served, and one more host read lands while
    the group's array read runs or in the cycles around the data out of slot 2: for slot 0
    (passed), slot 2 (the last slot), slot 3 (after the last slot) and slot 2 of the other
    plane. Before each trial both page
    registers are loaded with another page, so a read that joins without its plane being read
    returns the wrong page. Every read must answer OK with its own data."""
    env = await bring_up(dut, fill_timeout=0xFFFFFF, backpressure=False)
    members = stripe_members(env)
    lpns = env.fresh_lpns((len(members) - 1) * SLOTS_PER_DIE_WORDLINE)
    commands = await write_and_flush(env, lpns)
    writes = {command.lpn: command for command in commands if command.op == refmodel.WRITE}
    await env.wait_quiet(1000)
    places = {lpn: located(env, lpn, members) for lpn in lpns}
    die = next(place[0] for place in places.values() if env.geometry.die_channel(place[0]) == 0)
    at = {place[2:]: lpn for lpn, place in places.items() if place[0] == die}
    lower, other_page = 0, onfi.LEVELS - 1
    log = ChannelLog(env)
    arrivals = ArrivalProbe(env)
    variants = {"slot 0, passed": (0, 0), "slot 2, last": (0, 2), "slot 3, after the last": (0, 3),
                "slot 2, other plane": (1, 2)}
    dut._log.info("die %d, page %d: group of plane 0 slots %s", die, lower, JOIN_GROUP_SLOTS)

    errors = []
    landed = collections.defaultdict(collections.Counter)
    for name, (plane, slot) in variants.items():
        for trigger in triggers:
            for delay in delays:
                # Load both page registers with another page
                loads = [await env.read(at[(other_page, number, 0)]) for number in range(2)]
                await env.wait_done(loads, 200_000)

                # Start the group and land the extra read after one of its codewords
                seen = len(log.codewords[die])
                issued = env.cycle()
                group = [await env.read(at[(lower, 0, number)]) for number in JOIN_GROUP_SLOTS]

                # Trigger 0 is the group's page read command, while its array read runs
                def triggered():
                    if trigger == 0:
                        return any(op.start >= issued for op in log.ops_of(die, "read", "read_queue"))
                    return len(log.codewords[die]) >= seen + trigger

                deadline = env.cycle() + 100_000
                while not triggered():
                    assert env.cycle() < deadline, f"{name}: trigger {trigger} of the group never came"
                    await env.cycles(JOIN_POLL_CYCLES)
                if delay:
                    await env.cycles(delay)
                extra = await env.read(at[(lower, plane, slot)])
                await env.wait_done(group + [extra], 400_000)

                # Place the arrival against the data out of the last slot
                block = places[at[(lower, 0, 0)]][1]
                matching = [record["cycle"] for record in arrivals.host_reads(die, issued)
                            if record["key"] == (block, lower, plane, slot)]
                arrival = matching[-1] if matching else None
                codewords = log.codewords[die][seen:seen + len(JOIN_GROUP_SLOTS) * CODEWORDS_PER_SLOT]
                last_start = codewords[-CODEWORDS_PER_SLOT][0] if len(codewords) == 12 else None
                last_end = codewords[-1][1] if len(codewords) == 12 else None
                if arrival is None or last_start is None:
                    where = "unplaced"
                elif arrival < codewords[0][0]:
                    where = "before the data out"
                elif arrival < last_start:
                    where = "before"
                elif arrival <= last_end:
                    where = "during"
                else:
                    where = "after"
                landed[name][where] += 1
                for read in group + [extra]:
                    if read.status != OK:
                        errors.append(f"{name}, trigger {trigger}+{delay}: {read.name()} returned "
                                      f"{refmodel.STATUS_NAMES[read.status]}")
                    elif read.read_data != writes[read.lpn].data:
                        errors.append(f"{name}, trigger {trigger}+{delay}: {read.name()} returned other data")
                dut._log.info("%s, after codeword %d + %d cycles: arrival %s, last slot %s-%s (%s), answered "
                              "after %d cycles", name, trigger, delay, arrival, last_start, last_end, where,
                              extra.response_cycle - extra.accept_cycle)
    for name, counts in landed.items():
        dut._log.info("%s: arrivals %s", name, dict(counts))
        if not counts["during"]:
            errors.append(f"{name}: no arrival landed inside the data out of the last slot")
    for text in errors[:8]:
        dut._log.error("%s", text)
    env.finish()
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_join_around_last_slot(dut):
    """The join trials with no added delay, one trigger before, two inside and one after the
    data out of the last slot."""
    await join_around_last_slot(dut, triggers=JOIN_TRIGGERS_CI, delays=(0,))


@cocotb.test(timeout_time=150, timeout_unit="ms")
async def test_join_around_last_slot_long(dut):
    """The join trials at every trigger and delay."""
    await join_around_last_slot(dut)


# Free count after a restore
async def free_count_run(dut, members):
    """Superblocks of the given members restored CLOSED through SB_STATE while intake is
    disabled leave the free pool. STATUS.FREE_COUNT must equal the FREE entries of SB_STATE
    at every read: right after reset, after the restore, after intake is enabled and after
    writes open and fill superblocks of the host stream."""
    env = AnfEnv(dut, backpressure=False, fill_timeout=60_000)
    await env.start()
    await env.reset_dut(8)
    await env.wait_ready()
    blocks = env.geometry.blocks
    everything = (1 << env.geometry.dies) - 1
    bad_row = everything & ~sum(1 << die for die in members)
    env.members = {block: list(members) for block in range(blocks)}
    env.erase_counts = {}
    restored = Drive(env)
    for block in RESTORED_BLOCKS:
        lpns = env.fresh_lpns(block_slots(env, block, 1))
        restored.superblock(block, lpns, set(lpns), wordlines=1)
    errors = []

    async def check(label, expected=None):
        states = [await table_entry(env, "SB_STATE", block) & 0x3 for block in range(blocks)]
        count = await free_count(env)
        free = states.count(FREE)
        dut._log.info("%s: FREE_COUNT %d, %d FREE, %d OPEN, %d CLOSED in SB_STATE%s", label, count, free,
                      states.count(OPEN), states.count(CLOSED), "" if expected is None else f", expected {expected}")
        if count != free:
            errors.append(f"{label}: FREE_COUNT {count}, SB_STATE holds {free} FREE superblocks")
        if expected is not None and count != expected:
            errors.append(f"{label}: FREE_COUNT {count}, expected {expected}")

    async def restore(env):
        await check("after reset", blocks)
        await restored.load_tables(env, [bad_row] * blocks)
        await check(f"after restoring superblocks {list(RESTORED_BLOCKS)} on dies {list(members)}",
                    blocks - len(RESTORED_BLOCKS))

    await env.configure(extra={"GC_WATERMARK": env.compose("GC_WATERMARK", GC_START=0, GC_STOP=1)},
                        restore=restore)
    await check("intake enabled")
    per_stripe = (len(members) - 1) * SLOTS_PER_DIE_WORDLINE
    for round_number in range(2):
        lpns = env.fresh_lpns(per_stripe)
        await write_and_flush(env, lpns)
        await env.wait_quiet(1000)
        await check(f"after {round_number + 1} stripes of writes")
    for text in errors:
        dut._log.error("%s", text)
    env.finish()
    assert not errors, errors[0]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_free_count_after_restore(dut):
    """The free count after a restore of superblocks on every die."""
    await free_count_run(dut, range(onfi.CI_GEOMETRY.dies))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_free_count_after_restore_narrow(dut):
    """The same with every superblock narrowed by its bad-die row to one die per channel, as
    in the release runs."""
    await free_count_run(dut, range(onfi.CI_GEOMETRY.channels))
