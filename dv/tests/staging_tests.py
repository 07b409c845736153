"""Host-read staging and give-way rules of anf_top_ci at the ports"""

import collections

import cocotb

from dv.env import onfi, refmodel
from dv.env.refmodel import OK
from dv.env.regs import parse_header
from gc_tests import (FREE, RC_GC, MediaWatch, block_slots, finish, free_count, gc_bring_up, parity_die,
                      place_of, set_watermarks, superblock_state, wait_commands)
from recovery_tests import ErrorChooser, codeword_key
from sched_blackbox_tests import HOST_READ_MINIMUM, ArrivalProbe, Background, ChannelLog

CODEWORDS_PER_SLOT = onfi.CW_PER_PAGE // onfi.SLOTS_PER_PAGE
SLOTS_PER_GROUP = 2 * onfi.SLOTS_PER_PAGE
# Words of a data out command (06h, five addresses, E0h) and of an erase of both planes
DATA_OUT_COMMAND_WORDS = 7
ERASE_WORDS = 10
POLL_CYCLES = 2_000
REPORT_CYCLES = 50_000

# Two host-read slots, the per-channel share that lets one die stream its next slot
HOST_READ_PAIR = dict(HOST_READ=2, HOST_WRITE=30, GC=24, RECOV=8)

# GC under host reads
GC_MEMBERS = (0, 1, 2)
GC_LIVE_SLOTS = 8
GC_AGE_LIMIT = 10_000
GC_HOST_DEPTH = 6
# The data port's AW channel is held for HOLD_CYCLES of every HOLD_PERIOD, so host-read slots
# wait for their AXI writes and the host-read class stays full
HOLD_CYCLES = 3_000
HOLD_PERIOD = 4_000
# Decode, map lookup and slot release of one GC group, which the specification does not bound
GC_GROUP_ALLOWANCE = 2_000
# Victim selection, the erase guard's epoch advance and the final table updates
GC_VICTIM_ALLOWANCE = 10_000

# Chains
CHAIN_PAGES = 3
# Cycles a host data out waits for its staging slot before a queued GC read takes its die
STAGE_WAIT = 127
GC_STATES = ("IDLE", "SELECT", "MOVE", "GUARD", "ERASE")
CHAIN_SEED = 61
# Level 2 and the sweep only, so the failed codeword ends after its offset reads on its own die
RECOVERY_STEPS = 0x3
RECOVERY_SWEEP_READS = 4
# One host-read slot, one recovery slot and no shared slots
CHAIN_RECOVERY_STAGE_MIN = dict(HOST_READ=1, HOST_WRITE=38, GC=24, RECOV=1)
# A failing read on die 2 of channel 0 takes the recovery slot first. Its array reads are
# stretched, below TIMEOUT_READ (20 t_R), so that its recovery outlasts the whole chain.
HOLDING_DIE = 2
HOLDING_EXTRA_CYCLES = 14_000
HOLDING_SWEEP_LIMIT = 100_000

# Channel busy with two host-read slots
BUSY_DIES = (2, 4, 6)
BUSY_PAGES = 2
BUSY_READ_LIMIT = 2_000_000

# Sweep on one die while the others of its channel stream
# Four host-read slots give each of the two channels two, the full-size share
HOST_READ_SHARE = dict(HOST_READ=4, HOST_WRITE=28, GC=24, RECOV=8)
SWEEP_WORDLINES = 2
SWEEP_DIE = 2
SWEEP_DIE_PAGES = 3
# The fourth slot moved takes the last of the four host-read slots while AW is held
SWEEP_FAILED_SLOT = 3
SWEEP_START_LIMIT = 200_000
STREAM_PAGES = 2
SWEEP_ARRAY_READ = 30_000
SWEEP_OFFSETS = 16
SWEEP_READ_LIMIT = 1_500_000
LAST_BEAT_LIMIT = 200


def data_out_cycles(env):
    """One slot with its column change and its wait for the frame phase."""
    timing = env.onfi_timing()
    return CODEWORDS_PER_SLOT * onfi.FRAME_CYCLES + onfi.FRAME_CYCLES + DATA_OUT_COMMAND_WORDS + timing["t_ccs"] \
        + timing["t_rhw"]


def group_cycles(env):
    """Array read of both planes of a page and the data outs of its eight slots."""
    return env.flash.timing.t_r + SLOTS_PER_GROUP * data_out_cycles(env)


class HoldWrites:
    """Holds the AW channel of the data port for a share of every period."""

    def __init__(self, env, hold=HOLD_CYCLES, period=HOLD_PERIOD):
        self.env = env
        self.hold = hold
        self.period = period
        self.running = True
        self.held = 0
        cocotb.start_soon(self.run())

    async def run(self):
        channel = self.env.data_ram.write_if.aw_channel
        while self.running:
            channel.pause = True
            await self.env.cycles(self.hold)
            self.held += self.hold
            channel.pause = False
            await self.env.cycles(self.period - self.hold)
        channel.pause = False


class ArrayReads:
    """Pages that each array read of a die loads, from its 30h, 31h and 32h sequences, and
    the data outs of each die with their codeword counts."""

    def __init__(self, env):
        self.env = env
        self.loads = collections.defaultdict(list)
        self.data_outs = collections.defaultdict(list)
        self.queued = {}
        self.last = {}
        self.current = {}
        for phy in env.phys:
            phy.listeners.append(self.on_op)
            phy.codeword_listeners.append(self.on_codeword)

    def on_op(self, op):
        if op.status_op or not op.cmds:
            return
        env = self.env
        die = env.geometry.die_number(op.channel, op.ce)
        closing = op.cmds[-1]
        target = env.rows.decode(op.row()) if op.row() is not None else None
        if closing == onfi.READ_MULTI and target is not None:
            self.queued[die] = target
        elif closing == onfi.READ_END and target is not None:
            pages = {target}
            if die in self.queued:
                pages.add(self.queued.pop(die))
            self.loads[die].append((op.start, "read", pages))
            self.last[die] = pages
        elif closing == onfi.CACHE_SEQ and die in self.last:
            pages = {(block, page + 1, plane) for block, page, plane in self.last[die]}
            self.loads[die].append((op.start, "cache", pages))
            self.last[die] = pages
        elif closing == onfi.COLUMN_END and target is not None:
            record = {"start": op.start, "target": target, "column": op.column(), "codewords": 0}
            self.data_outs[die].append(record)
            self.current[die] = record

    def on_codeword(self, channel, ce, start, end, between):
        record = self.current.get(self.env.geometry.die_number(channel, ce))
        if record is not None:
            record["codewords"] += 1

    def page_loads(self, die, block):
        """Array reads per page and plane of one block of a die that fed a data out of at
        least one whole slot. A data out addresses the latest load of its page before it, so
        the single codewords of recovery reads and a cache read that was never moved are
        left out."""
        served = collections.defaultdict(set)
        for record in self.data_outs[die]:
            target = record["target"]
            if target[0] != block or record["codewords"] < CODEWORDS_PER_SLOT:
                continue
            loads = [index for index, (cycle, _, pages) in enumerate(self.loads[die])
                     if cycle < record["start"] and target in pages]
            if loads:
                served[target[1:]].add(loads[-1])
        return collections.Counter({key: len(indices) for key, indices in served.items()})


def by_die_in_page_order(env, lpns):
    found = collections.defaultdict(list)
    for lpn in lpns:
        found[place_of(env, lpn)[0]].append(lpn)
    for group in found.values():
        group.sort(key=lambda lpn: place_of(env, lpn)[1:])
    return found


async def stop_after_one_victim(env):
    """GC on, stopping once the free pool has one more superblock."""
    free = await free_count(env)
    await set_watermarks(env, gc_start=free, gc_stop=free + 1)


def check_reads(errors, reads):
    for read in reads:
        if read.status != OK:
            errors.append(f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}")


# GC relocation under host reads
def relocation_bound(env, victim_slots, wait):
    """Cycles from GC start to the end of the victim's reads when every GC group waits the
    given cycles before it starts, and nothing overlaps."""
    groups = -(-victim_slots // SLOTS_PER_GROUP)
    return groups * (wait + group_cycles(env) + GC_GROUP_ALLOWANCE) + GC_VICTIM_ALLOWANCE


def erase_cycles(env, wait):
    timing = env.onfi_timing()
    return wait + ERASE_WORDS + 2 * timing["t_wb"] + env.flash.timing.t_bers


def gc_bound(env, victim_slots, wait, live=True):
    """Cycles from GC start to the victim's erase when every GC group, the program of the
    moves and the erase each wait the given cycles before they start, and nothing overlaps."""
    timing = env.onfi_timing()
    program = 0
    if live:
        program = wait + onfi.CW_PER_PAGE * 6 * onfi.FRAME_CYCLES + 6 * (8 + timing["t_adl"] + timing["t_wb"]) \
            + env.flash.timing.t_prog
    return relocation_bound(env, victim_slots, wait) + program + erase_cycles(env, wait)


def give_way_wait(env):
    """Wait of a GC group on a die whose host data out waits for staging: the data out
    already sent, the array read of the handed-back page and the staging wait before the
    die gives way."""
    return data_out_cycles(env) + env.flash.timing.t_r + STAGE_WAIT


async def gc_state(env):
    status = await env.regs.read("GC_STATUS")
    state = (status & env.defs["ANF_GC_STATUS_STATE_MASK"]) >> env.defs["ANF_GC_STATUS_STATE_SHIFT"]
    return state, status & env.defs["ANF_GC_STATUS_VICTIM_MASK"]


async def wait_relocated(env, block, started, bound, arrivals):
    """Poll GC_STATUS until the victim has left MOVE, reporting progress. Returns the cycle,
    or None after bound cycles."""
    next_report = started + REPORT_CYCLES
    while env.cycle() - started <= bound:
        if env.failure:
            raise AssertionError(env.failure)
        state, victim = await gc_state(env)
        if victim == block and GC_STATES[state] in ("GUARD", "ERASE"):
            return env.cycle()
        await env.cycles(POLL_CYCLES)
        if env.cycle() >= next_report:
            gc_reads = sum(1 for record in arrivals.reads if record["class"] == RC_GC and record["cycle"] >= started)
            env.log.info("%d cycles after GC start: GC %s victim %d, %d GC reads taken by the scheduler",
                         env.cycle() - started, GC_STATES[state], victim, gc_reads)
            next_report += REPORT_CYCLES
    return None


def aged_wait(env):
    """Wait of a GC operation behind a host read stream: its age limit, the age scan and one
    host group ahead of it."""
    return GC_AGE_LIMIT + 3 * env.geometry.dies + 2 + group_cycles(env)


async def wait_victim_erased(env, block, started, bound, arrivals, returned):
    """Poll for the erase of the victim on every member, reporting progress. Returns the cycle
    of the erase, or None after bound cycles."""
    next_report = started + REPORT_CYCLES
    while env.cycle() - started <= bound:
        if env.failure:
            raise AssertionError(env.failure)
        if await superblock_state(env, block) == FREE and env.watch.erased_blocks().get(block) == set(GC_MEMBERS):
            return env.cycle()
        await env.cycles(POLL_CYCLES)
        if env.cycle() >= next_report:
            gc_reads = sum(1 for record in arrivals.reads if record["class"] == RC_GC and record["cycle"] >= started)
            env.log.info("%d cycles after GC start: %d GC reads taken by the scheduler, %d host reads returned",
                         env.cycle() - started, gc_reads, returned())
            next_report += REPORT_CYCLES
    return None


def gc_read_errors(env, gc_reads):
    """GC reads of a parity page or of one slot twice, with the GC reads per die."""
    errors = []
    per_block = collections.Counter((record["die"], record["key"][0]) for record in gc_reads)
    slots = collections.Counter((record["die"],) + record["key"] for record in gc_reads)
    env.log.info("GC reads per die and superblock %s, %d distinct slots", dict(sorted(per_block.items())),
                 len(slots))
    for record in gc_reads:
        block, page = record["key"][:2]
        if record["die"] == parity_die(env, block, page):
            errors.append(f"GC read of the parity page of die {record['die']} at {record['key']} at cycle "
                          f"{record['cycle']}")
    repeated = [key for key, count in slots.items() if count > 1]
    if repeated:
        errors.append(f"{len(repeated)} slots read by GC more than once, first {repeated[0]}")
    return errors


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_gc_under_host_read_minimum(dut):
    """Host reads stream on both data dies of a victim, with the host-read class at its
    minimum and the data port's AW channel held most of the time, so host data outs wait for
    staging. GC must read every slot of the victim, move its live slots and erase it within
    gc_bound, and every host read must return its data."""
    victim_lpns = []
    host_lpns = []

    def drive(env, restored):
        victim_lpns.extend(env.fresh_lpns(block_slots(env, 0, 1)))
        host_lpns.extend(env.fresh_lpns(block_slots(env, 1, 1)))
        restored.superblock(0, victim_lpns, set(victim_lpns[:GC_LIVE_SLOTS]), wordlines=1)
        restored.superblock(1, host_lpns, set(host_lpns), wordlines=1)

    env = await gc_bring_up(dut, good=GC_MEMBERS, drive=drive,
                            settings={"STAGE_MIN": lambda env: env.compose("STAGE_MIN", **HOST_READ_MINIMUM),
                                      "AGE_LIMIT": GC_AGE_LIMIT, "SUSPEND_BUDGET": 0})
    env.watch = MediaWatch(env, victim_lpns + host_lpns)
    arrivals = ArrivalProbe(env)
    by_die = by_die_in_page_order(env, host_lpns)
    dies = sorted(by_die)
    bound = gc_bound(env, len(victim_lpns), aged_wait(env))
    dut._log.info("victim superblock 0 with %d slots (%d live), host reads of superblock 1 on dies %s, "
                  "STAGE_MIN %s, GC bound %d cycles", len(victim_lpns), GC_LIVE_SLOTS, dies, HOST_READ_MINIMUM,
                  bound)

    # Stream host reads and hold their AXI writes
    hold = HoldWrites(env)
    background = Background(env, by_die, dies, depth=GC_HOST_DEPTH)
    await env.cycles(20_000)
    dut._log.info("host reads outstanding %s at cycle %d, starting GC", background.outstanding(), env.cycle())

    # Run GC for one victim
    started = env.cycle()
    await stop_after_one_victim(env)
    erased_at = await wait_victim_erased(env, 0, started, bound, arrivals,
                                         lambda: sum(1 for read in background.reads if read.done.is_set()))

    # Stop the host reads and let them finish
    background.running = False
    hold.running = False
    gc_reads = [record for record in arrivals.reads if record["class"] == RC_GC and record["cycle"] >= started]
    await wait_commands(env, background.reads, 2_000_000)
    errors = []
    if erased_at is None:
        errors.append(f"victim not erased within {bound} cycles of GC start, {len(gc_reads)} GC reads taken by "
                      f"the scheduler for {len(victim_lpns)} slots")
    else:
        dut._log.info("victim erased %d cycles after GC start (bound %d), %d GC reads taken by the scheduler for "
                      "%d slots, %d host reads returned meanwhile", erased_at - started, bound, len(gc_reads),
                      len(victim_lpns), sum(1 for read in background.reads if read.done.is_set()
                                            and started <= read.response_cycle <= erased_at))
    errors += gc_read_errors(env, gc_reads)
    check_reads(errors, background.reads)

    # Read back the moved slots
    moved = [await env.read(lpn) for lpn in victim_lpns[:GC_LIVE_SLOTS]]
    await wait_commands(env, moved)
    check_reads(errors, moved)
    dut._log.info("%d host reads during GC, %d moved slots read back, AW held %d cycles", len(background.reads),
                  len(moved), hold.held)
    for text in errors[:8]:
        dut._log.error("%s", text)
    finish(env)
    assert not errors, errors[0]


# Cache-read chains that give way
async def chain_env(dut, victim, settings=None):
    """Superblock 1 restored on dies 0 to 2 for the chain, and superblock 0 as a GC victim
    without live slots when victim is set. The host-read class is at its minimum."""
    chain_lpns = []
    victim_lpns = []

    def drive(env, restored):
        if victim:
            victim_lpns.extend(env.fresh_lpns(block_slots(env, 0, 1)))
            restored.superblock(0, victim_lpns, set(), wordlines=1)
        chain_lpns.extend(env.fresh_lpns(block_slots(env, 1, 1)))
        restored.superblock(1, chain_lpns, set(chain_lpns), wordlines=1)

    values = {"STAGE_MIN": lambda env: env.compose("STAGE_MIN", **HOST_READ_MINIMUM), "SUSPEND_BUDGET": 0}
    values.update(settings or {})
    env = await gc_bring_up(dut, good=GC_MEMBERS, drive=drive, settings=values)
    env.watch = MediaWatch(env, chain_lpns + victim_lpns)
    return env, by_die_in_page_order(env, chain_lpns)


def chain_report(env, loads, die, block, reads, started):
    """Errors of a chain run: a status other than OK, no cache read on the die, or no page of
    the chain read from the array a second time for a data out."""
    errors = []
    check_reads(errors, reads)
    kinds = collections.Counter(kind for cycle, kind, pages in loads.loads[die] if cycle >= started
                                and any(page_block == block for page_block, _, _ in pages))
    counts = loads.page_loads(die, block)
    again = sorted(key for key, count in counts.items() if count > 1)
    env.log.info("die %d, superblock %d: array reads %s, loads that fed a data out per page and plane %s, read "
                 "again %s", die, block, dict(kinds), dict(sorted(counts.items())), again)
    if not kinds["cache"]:
        errors.append(f"die {die}: no cache read in the chain")
    if not again:
        errors.append(f"die {die}: no page of the chain was read again after the chain gave way")
    return errors


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_chain_gives_way_to_gc(dut):
    """A cache-read chain over three pages of one die waits for staging while the data port's
    AW channel is held. GC reads of a victim on the same die must take the die: the victim's
    relocation ends within relocation_bound while AW is still held, each GC group waiting at
    most give_way_wait. The erase guard then waits for the chain's reads, which looked up
    their PPAs before GC started, so the victim is erased only after AW is released, within
    the chain's own reads and one erase. The chain's unsent slots and its next page are read
    again, and every host read returns its data."""
    env, by_die = await chain_env(dut, victim=True)
    loads = ArrayReads(env)
    arrivals = ArrivalProbe(env)
    die = min(by_die)
    block = 1
    lpns = by_die[die][:CHAIN_PAGES * SLOTS_PER_GROUP]
    channel = env.data_ram.write_if.aw_channel

    # Start the chain and hold its AXI writes
    channel.pause = True
    started = env.cycle()
    reads = [await env.read(lpn) for lpn in lpns]

    def chain_started():
        return any(cycle >= started for cycle, kind, _ in loads.loads[die] if kind == "cache") and \
            any(record["start"] >= started for record in loads.data_outs[die])

    deadline = env.cycle() + 100_000
    while not chain_started():
        assert env.cycle() < deadline, f"die {die}: no cache read and data out within 100,000 cycles"
        await env.cycles(200)
    await env.cycles(5_000)
    sent = sum(1 for record in loads.data_outs[die] if record["start"] >= started)
    dut._log.info("die %d: chain of %d reads over %d pages, %d data outs sent before GC starts at cycle %d", die,
                  len(reads), CHAIN_PAGES, sent, env.cycle())

    # Relocate the victim while AW is held
    victim_slots = block_slots(env, 0, 1)
    bound = relocation_bound(env, victim_slots, give_way_wait(env))
    gc_start = env.cycle()
    await stop_after_one_victim(env)
    relocated_at = await wait_relocated(env, 0, gc_start, bound, arrivals)
    gc_reads = sum(1 for record in arrivals.reads if record["class"] == RC_GC and record["cycle"] >= gc_start)
    dut._log.info("victim %s %d cycles after GC start with AW held (bound %d), %d GC reads for %d slots, %d of %d "
                  "chain reads answered", "not relocated" if relocated_at is None else "relocated",
                  env.cycle() - gc_start, bound, gc_reads, victim_slots,
                  sum(1 for read in reads if read.done.is_set()), len(reads))

    # Release AW, finish the chain and erase the victim
    channel.pause = False
    released = env.cycle()
    erase_bound = CHAIN_PAGES * group_cycles(env) + erase_cycles(env, data_out_cycles(env)) + GC_VICTIM_ALLOWANCE
    erased_at = await wait_victim_erased(env, 0, released, erase_bound, arrivals,
                                         lambda: sum(1 for read in reads if read.done.is_set()))
    dut._log.info("victim %s %d cycles after AW was released (bound %d)",
                  "not erased" if erased_at is None else "erased", env.cycle() - released, erase_bound)
    await wait_commands(env, reads, 1_000_000)
    errors = chain_report(env, loads, die, block, reads, started)
    if relocated_at is None:
        errors.append(f"victim not relocated within {bound} cycles of GC start while AW was held ({gc_reads} GC "
                      f"reads taken)")
    if erased_at is None:
        errors.append(f"victim not erased within {erase_bound} cycles of AW release")
    for text in errors[:8]:
        dut._log.error("%s", text)
    finish(env)
    assert not errors, errors[0]


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_chain_gives_way_to_recovery(dut):
    """A cache-read chain over three pages of one die, with one host-read staging slot, one
    recovery slot and no shared slots. A slowed read of die 2 on the other channel fails
    every decode first, and its slot takes the recovery slot for the whole chain. The first
    codeword of the chain's middle page then fails level 2, and because the recovery class is
    full its slot keeps the host-read slot while the sweep reads the codeword at its offsets
    on the chain's die. The chain must give way to those reads and read its unsent slots and
    its next page again. Both failed reads return UNCORRECTABLE and every other host read
    returns its data."""
    # Imported here because share_tests imports this module
    from share_tests import first_feature, slow_array_reads, wait_for

    defs = parse_header()
    recovery = (RECOVERY_STEPS << defs["ANF_RECOVERY_STEP_ENABLE_SHIFT"] & defs["ANF_RECOVERY_STEP_ENABLE_MASK"]) | \
        (RECOVERY_SWEEP_READS << defs["ANF_RECOVERY_SWEEP_OFFSETS_SHIFT"] & defs["ANF_RECOVERY_SWEEP_OFFSETS_MASK"])
    settings = {"RECOVERY": recovery,
                "STAGE_MIN": lambda env: env.compose("STAGE_MIN", **CHAIN_RECOVERY_STAGE_MIN)}
    env, by_die = await chain_env(dut, victim=False, settings=settings)
    loads = ArrayReads(env)
    log = ChannelLog(env)
    die = min(by_die)
    block = 1
    lpns = by_die[die][:CHAIN_PAGES * SLOTS_PER_GROUP]
    assert env.geometry.die_channel(HOLDING_DIE) != env.geometry.die_channel(die), \
        f"die {HOLDING_DIE} shares channel {env.geometry.die_channel(die)} with the chain"

    # Make one codeword of die 2 fail every decode and slow its array reads
    holding = by_die[HOLDING_DIE][0]
    holding_key = codeword_key(env, holding, 0, list(GC_MEMBERS))
    env.flash.corrupt_codeword(holding_key)
    env.model.declare_uncorrectable(holding, 0)
    slow_array_reads(env, HOLDING_DIE, HOLDING_EXTRA_CYCLES)
    dut._log.info("die %d: lpn %d codeword 0 at %s fails every decode, page reads take %d cycles", HOLDING_DIE,
                  holding, holding_key, env.flash.timing.t_r + HOLDING_EXTRA_CYCLES)

    # Make the first codeword of the middle page fail level 1 and level 2 on every read
    failed = lpns[SLOTS_PER_GROUP]
    key = codeword_key(env, failed, 0, list(GC_MEMBERS))
    chooser = ErrorChooser(env, seed=CHAIN_SEED)
    chooser.inject(key, chooser.beyond_level2(chooser.stored(key)))
    env.model.declare_uncorrectable(failed, 0)
    dut._log.info("die %d: chain of %d reads over %d pages, lpn %d codeword 0 at %s fails level 2, RECOVERY %#x, "
                  "STAGE_MIN %s", die, len(lpns), CHAIN_PAGES, failed, key, await env.regs.read("RECOVERY"),
                  CHAIN_RECOVERY_STAGE_MIN)

    # Fill the recovery class with the read of die 2
    started = env.cycle()
    holding_read = await env.read(holding)
    await wait_for(env, lambda: first_feature(log, HOLDING_DIE, started) is not None,
                   f"the first sweep read of die {HOLDING_DIE}", HOLDING_SWEEP_LIMIT)
    dut._log.info("die %d: sweep on phy_tx from cycle %d", HOLDING_DIE, first_feature(log, HOLDING_DIE, started))

    # Read the chain
    chain_started = env.cycle()
    reads = [await env.read(lpn) for lpn in lpns]
    await wait_commands(env, reads + [holding_read], 1_000_000)
    last = max(read.response_cycle for read in reads)
    sweep = [record for record in loads.data_outs[die] if record["start"] >= chain_started
             and record["codewords"] == 1]
    dut._log.info("%d chain reads answered in %d cycles, %d one-codeword data outs of the die, die %d's read "
                  "returned %d cycles after the last chain read", len(reads), last - chain_started, len(sweep),
                  HOLDING_DIE, holding_read.response_cycle - last)
    errors = chain_report(env, loads, die, block, [read for read in reads if read.lpn != failed], chain_started)
    outcome = next(read for read in reads if read.lpn == failed)
    for read in (outcome, holding_read):
        if read.status != refmodel.UNCORRECTABLE:
            errors.append(f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}, expected UNCORRECTABLE")
    if holding_read.response_cycle < last:
        errors.append(f"die {HOLDING_DIE}'s read returned at {holding_read.response_cycle}, before the last chain "
                      f"read at {last}, so the recovery class did not stay full for the whole chain")
    if not sweep:
        errors.append(f"die {die}: no sweep read of the failed codeword")
    for text in errors[:8]:
        dut._log.error("%s", text)
    finish(env)
    assert not errors, errors[0]


# Channel busy with two host-read slots
def busy_bound(env):
    """Bus share of the data outs when every slot pays its column change and its wait for the
    frame phase, and none waits for staging or for its array read."""
    return CODEWORDS_PER_SLOT * onfi.FRAME_CYCLES / data_out_cycles(env)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_channel_busy_host_read_pair(dut):
    """Host reads of two pages on each of three dies of channel 0, with two host-read staging
    slots in all. Every read must return its data, and channel 0 must be busy at least
    busy_bound from its first data beat until the first of the dies has sent its last slot."""
    lpns = []

    def drive(env, restored):
        lpns.extend(env.fresh_lpns(block_slots(env, 0, 1)))
        restored.superblock(0, lpns, set(lpns), wordlines=1)

    env = await gc_bring_up(dut, good=range(8), drive=drive,
                            settings={"STAGE_MIN": lambda env: env.compose("STAGE_MIN", **HOST_READ_PAIR),
                                      "SUSPEND_BUDGET": 0})
    env.watch = MediaWatch(env, lpns)
    log = ChannelLog(env)
    loads = ArrayReads(env)
    by_die = by_die_in_page_order(env, lpns)
    dies = [die for die in BUSY_DIES if die in by_die]
    assert len(dies) == len(BUSY_DIES), f"dies {BUSY_DIES} hold {sorted(by_die)}"
    bound = busy_bound(env)

    # Queue every read, page by page over the dies
    started = env.cycle()
    order = []
    for page in range(BUSY_PAGES):
        for die in dies:
            order += by_die[die][page * SLOTS_PER_GROUP:(page + 1) * SLOTS_PER_GROUP]
    reads = [await env.read(lpn) for lpn in order]
    dut._log.info("%d reads queued on dies %s of channel 0 by cycle %d, STAGE_MIN %s", len(reads), dies,
                  env.cycle(), HOST_READ_PAIR)
    await wait_commands(env, reads, BUSY_READ_LIMIT)

    # Busy share until the first die is done
    spans = sorted(span for die in dies for span in log.codewords[die] if span[0] >= started)
    first = spans[0][0]
    until = min(log.codewords[die][-1][1] for die in dies)
    covered = sum(min(end, until) - start + 1 for start, end in spans if start <= until)
    share = covered / (until - first + 1)
    array_reads = sum(1 for die in dies for load in loads.loads[die] if load[0] >= started)
    dut._log.info("channel 0 busy %.1f%% of %d cycles from cycle %d (bound %.1f%%), %d codewords in all, %d array "
                  "reads for %d pages", 100 * share, until - first + 1, first, 100 * bound, len(spans), array_reads,
                  BUSY_PAGES * len(dies))
    errors = []
    check_reads(errors, reads)
    if share < bound:
        errors.append(f"channel 0 busy {100 * share:.1f}% from its first data beat until the first die ended, "
                      f"bound {100 * bound:.1f}%")
    for text in errors[:8]:
        dut._log.error("%s", text)
    finish(env)
    assert not errors, errors[0]


# Channel streaming around a sweep
def codeword_out_cycles(env):
    """One codeword of a recovery read with its column change and its wait for the frame phase."""
    timing = env.onfi_timing()
    return 2 * onfi.FRAME_CYCLES + DATA_OUT_COMMAND_WORDS + timing["t_ccs"] + timing["t_rhw"]


def streaming_bound(env, pages):
    """Cycles from the first read to the answer of the last read of the given pages when no
    array read overlaps a data out, with the sweep's one-codeword data outs on the same
    channel and the last beat to AXI write of the last codeword."""
    return pages * group_cycles(env) + (SWEEP_OFFSETS + 1) * codeword_out_cycles(env) + LAST_BEAT_LIMIT


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_channel_streams_around_sweep(dut):
    """Host reads of four dies of channel 0 at the full-size array read time, with the
    full-size share of two host-read staging slots per channel. The data port's AW channel
    is held for most of every period at first, so the sweep die streams alone and often
    waits for the grant of its next slot. The fourth slot it moves has a codeword that fails
    level 1 and level 2, and the die gives way to the 17 reads of its sweep. The other three
    dies' reads, queued once the sweep die moves its first slot, must all be answered
    within the rest of the hold and streaming_bound of their pages, because none of them
    waits for the sweep. The failed read returns UNCORRECTABLE and every other read its
    data."""
    defs = parse_header()
    lpns = []

    def drive(env, restored):
        lpns.extend(env.fresh_lpns(block_slots(env, 0, SWEEP_WORDLINES)))
        restored.superblock(0, lpns, set(lpns), wordlines=SWEEP_WORDLINES)

    recovery = (RECOVERY_STEPS << defs["ANF_RECOVERY_STEP_ENABLE_SHIFT"] & defs["ANF_RECOVERY_STEP_ENABLE_MASK"]) | \
        (SWEEP_OFFSETS << defs["ANF_RECOVERY_SWEEP_OFFSETS_SHIFT"] & defs["ANF_RECOVERY_SWEEP_OFFSETS_MASK"])
    env = await gc_bring_up(dut, good=range(8), drive=drive,
                            settings={"STAGE_MIN": lambda env: env.compose("STAGE_MIN", **HOST_READ_SHARE),
                                      "SUSPEND_BUDGET": 0, "RECOVERY": recovery})
    env.watch = MediaWatch(env, lpns)
    log = ChannelLog(env)
    by_die = by_die_in_page_order(env, lpns)
    dies = [die for die in sorted(by_die) if env.geometry.die_channel(die) == 0]
    assert SWEEP_DIE in dies and len(dies) == 4, f"channel 0 data dies {dies}"
    others = [die for die in dies if die != SWEEP_DIE]

    # Set the full-size array read time
    env.flash.timing.t_r = SWEEP_ARRAY_READ
    await env.regs.write("TIMEOUT_READ", 20 * SWEEP_ARRAY_READ)

    # Make the first codeword of the sweep die's fourth slot fail level 1 and level 2 on every read
    sweep_lpns = by_die[SWEEP_DIE][:SWEEP_DIE_PAGES * SLOTS_PER_GROUP]
    failed = sweep_lpns[SWEEP_FAILED_SLOT]
    key = codeword_key(env, failed, 0, list(range(8)))
    chooser = ErrorChooser(env, seed=CHAIN_SEED)
    chooser.inject(key, chooser.beyond_level2(chooser.stored(key)))
    env.model.declare_uncorrectable(failed, 0)
    sweeps_before = await env.regs.read("SWEEP_ATTEMPTS")

    # Queue the sweep die's reads with AW held for most of the time
    holder = HoldWrites(env)
    reads = [await env.read(lpn) for lpn in sweep_lpns]
    dut._log.info("%d reads of die %d queued with AW held %d of every %d cycles, lpn %d codeword 0 at %s fails level "
                  "2, array read %d cycles, STAGE_MIN %s", len(reads), SWEEP_DIE, HOLD_CYCLES, HOLD_PERIOD, failed,
                  key, SWEEP_ARRAY_READ, HOST_READ_SHARE)

    # Queue the other dies' reads once the sweep die moves its first slot
    deadline = env.cycle() + SWEEP_START_LIMIT
    while not log.codewords[SWEEP_DIE]:
        assert env.cycle() < deadline, f"die {SWEEP_DIE}: no data out within {SWEEP_START_LIMIT} cycles"
        await env.cycles(POLL_CYCLES // 10)
    started = env.cycle()
    other_reads = []
    for page in range(STREAM_PAGES):
        for die in others:
            other_reads += [await env.read(lpn) for lpn in by_die[die][page * SLOTS_PER_GROUP:
                                                                       (page + 1) * SLOTS_PER_GROUP]]
    reads += other_reads
    dut._log.info("%d reads of dies %s queued at cycle %d, %d pages each", len(other_reads), others, started,
                  STREAM_PAGES)

    # Release AW once the sweep has started
    while await env.regs.read("SWEEP_ATTEMPTS") == sweeps_before:
        assert env.cycle() < deadline, f"no sweep within {SWEEP_START_LIMIT} cycles"
        await env.cycles(POLL_CYCLES // 10)
    holder.running = False
    held = env.cycle() - started + HOLD_CYCLES
    moved = len(log.codewords[SWEEP_DIE])
    bound = held + streaming_bound(env, STREAM_PAGES * len(others))
    dut._log.info("sweep started, AW released %d cycles after the other dies' reads were queued, %d codewords moved "
                  "by die %d, bound for the other dies %d cycles", held, moved, SWEEP_DIE, bound)

    # Wait for the other dies, reporting progress
    next_report = env.cycle() + REPORT_CYCLES
    while not all(read.done.is_set() for read in other_reads) and env.cycle() - started <= bound:
        if env.failure:
            raise AssertionError(env.failure)
        await env.cycles(POLL_CYCLES)
        if env.cycle() >= next_report:
            sweep_outs = sum(1 for span in log.codewords[SWEEP_DIE] if span[0] >= started)
            dut._log.info("%d cycles: %d of %d reads of dies %s answered, %d codewords moved by die %d",
                          env.cycle() - started, sum(1 for read in other_reads if read.done.is_set()),
                          len(other_reads), others, sweep_outs, SWEEP_DIE)
            next_report += REPORT_CYCLES
    answered = [read for read in other_reads if read.done.is_set()]
    last = max((read.response_cycle for read in answered), default=started) - started
    dut._log.info("%d of %d reads of dies %s answered, the last %d cycles after they were queued (bound %d)",
                  len(answered), len(other_reads), others, last, bound)

    # Finish the sweep die
    await wait_commands(env, reads, SWEEP_READ_LIMIT)
    moved = [span for span in log.codewords[SWEEP_DIE] if span[0] >= started]
    dut._log.info("every read answered %d cycles after the first, die %d moved %d codewords", env.cycle() - started,
                  SWEEP_DIE, len(moved))
    errors = []
    check_reads(errors, [read for read in reads if read.lpn != failed])
    outcome = next(read for read in reads if read.lpn == failed)
    if outcome.status != refmodel.UNCORRECTABLE:
        errors.append(f"{outcome.name()} returned {refmodel.STATUS_NAMES[outcome.status]}, expected UNCORRECTABLE")
    if len(answered) < len(other_reads) or last > bound:
        errors.append(f"{len(answered)} of {len(other_reads)} reads of dies {others} answered within {bound} cycles "
                      f"of their queuing while die {SWEEP_DIE} swept")
    for text in errors[:8]:
        dut._log.error("%s", text)
    finish(env)
    assert not errors, errors[0]
