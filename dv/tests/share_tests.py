"""Staging share and recovery reads at the top level"""

import collections

import numpy as np

import cocotb

from dv.env import die_model, onfi, refmodel
from dv.env.refmodel import UNCORRECTABLE
from dv.models import channel, ldpc_ms
from gc_tests import (RC_HOST, MediaWatch, block_slots, finish, gc_bring_up, place_of, table_entry,
                      wait_commands)
from recovery_tests import check_counters, counter_changes, log_counters, step_counters
from sched_blackbox_tests import COMMAND_PATH, DATA_OUT_COMMAND_WORDS, HOST_READ_MINIMUM, ArrivalProbe, ChannelLog
from staging_tests import SLOTS_PER_GROUP, by_die_in_page_order, check_reads, data_out_cycles
from top_helpers import DIE_TIMEOUT_EVENT, event_count

STAGE_SLOTS = 64
MINIMUM_SHARE = 2
UNCORRECTABLE_EVENT = 2
PENDING_ROW = 1 << 12
STEP_LEVEL2, STEP_SWEEP, STEP_SOFT, STEP_REBUILD = (1 << bit for bit in range(4))

# Dies of channel 0: the die in recovery and two dies that read beside it
RECOVERING_DIE = 2
NEIGHBOUR_DIES = (4, 6)
READ_COMMAND_WORDS = 8
MULTI_PLANE_READ_WORDS = 16
FEATURE_WORDS = 3
# AXI write of the last codeword and the response path, above the 200-cycle last-beat figure
RESPONSE_ALLOWANCE = 1_000
LAST_BEAT_TO_AXI = 200
POLL_CYCLES = 200

# Share run: four host-read slots in all, so each channel holds two
SHARE_STAGE_MIN = dict(HOST_READ=4, HOST_WRITE=24, GC=24, RECOV=12)
SHARE_SWEEP_READS = 8
# Extra busy time of every array read of the recovering die, below TIMEOUT_READ (20 t_R), so
# its recovery lasts far longer than the neighbours' reads
SLOW_READ_CYCLES = 8_800

# Order run
ORDER_SWEEP_READS = 6
ORDER_GROUP_PAGES = (2, 4)
ORDER_PROBE_PAGES = (0, 2, 4)

# Give-way run
GIVE_WAY_SWEEP_READS = 4

# Sweep read timeout run
TIMEOUT_SWEEP_READS = 6
STUCK_STEP = 2


# Set-up
async def bring_up_restored(dut, wordlines, settings):
    """One restored superblock on all eight dies, so that every die of channel 0 but die 0
    holds data in wordline 0. Returns the environment and the LPNs by die in page order."""
    lpns = []

    def drive(env, restored):
        lpns.extend(env.fresh_lpns(block_slots(env, 0, wordlines)))
        restored.superblock(0, lpns, set(lpns), wordlines=wordlines)

    env = await gc_bring_up(dut, good=range(8), drive=drive, settings=settings)
    env.watch = MediaWatch(env, lpns)
    return env, by_die_in_page_order(env, lpns)


def recovery_setting(steps, sweep_reads):
    return lambda env: env.compose("RECOVERY", STEP_ENABLE=steps, SWEEP_OFFSETS=sweep_reads)


def first_codeword(env, lpn):
    """(die, block, page, plane, position) of codeword 0 of a restored LPN."""
    die, block, page, plane, slot = place_of(env, lpn)
    return die, block, page, plane, 4 * slot


def channel_share(env, stage_min):
    others = sum(value for name, value in stage_min.items() if name != "HOST_READ")
    return max(MINIMUM_SHARE, (STAGE_SLOTS - others) // env.geometry.channels)


def slow_array_reads(env, die_number, extra_cycles):
    """Hold ready/busy low for extra_cycles longer after every page read of one die."""
    flash = env.flash
    original = flash.do_read

    def read(die, op, now):
        actions = original(die, op, now)
        if die.number == die_number:
            for action in actions:
                if isinstance(action, die_model.Busy):
                    action.cycles += extra_cycles
            die.array_ready_at += extra_cycles
        return actions

    flash.do_read = read


class CodewordReads:
    """Raw bits and offsets of one codeword at every array read of its page."""

    def __init__(self, env, key):
        self.key = key
        self.reads = []
        flash = env.flash
        original = flash.raw_page
        start = key[4] * onfi.CW_BYTES

        def raw_page(die, block, page, plane):
            data = original(die, block, page, plane)
            if (die.number, block, page, plane) == key[:4]:
                word = np.frombuffer(bytes(data[start:start + onfi.CW_BYTES]), dtype=np.uint8)
                self.reads.append((flash.now, tuple(die.offsets), np.unpackbits(word, bitorder="little")))
            return data

        flash.raw_page = raw_page

    def values(self):
        level = self.key[2] % onfi.LEVELS
        return [offsets[level] for _, offsets, _ in self.reads]


# Bounds from the channel order and die scheduling rules
def feature_cycles(env):
    timing = env.onfi_timing()
    return FEATURE_WORDS + timing["t_adl"] + 8 * timing["t_feat"]


def multi_plane_read_cycles(env):
    timing = env.onfi_timing()
    return MULTI_PLANE_READ_WORDS + 2 * timing["t_wb"] + 8 * timing["t_feat"]


def codeword_data_out_cycles(env):
    """One codeword with its column change and its wait for the frame phase."""
    timing = env.onfi_timing()
    return 2 * onfi.FRAME_CYCLES + DATA_OUT_COMMAND_WORDS + timing["t_ccs"] + timing["t_rhw"]


def recovery_read_cycles(env):
    """Channel time of one recovery read: its set features, the restore before the die's next
    plain read, its page read command and its one codeword."""
    return 2 * feature_cycles(env) + READ_COMMAND_WORDS + env.onfi_timing()["t_wb"] + codeword_data_out_cycles(env)


def group_read_cycles(env):
    """A page read of both planes and the data outs of its eight slots."""
    return multi_plane_read_cycles(env) + env.flash.timing.t_r + env.onfi_timing()["t_rr"] \
        + SLOTS_PER_GROUP * data_out_cycles(env)


def neighbour_bound(env, groups, recovery_reads, peer_reads):
    """Cycles from the neighbours' reads entering the block to their last response, with
    nothing overlapped: their page groups, every recovery read of the failed codeword on the
    channel, and every rebuild peer read with the host page that it makes a neighbour read
    again."""
    peer = recovery_read_cycles(env) + multi_plane_read_cycles(env) + env.flash.timing.t_r
    return groups * group_read_cycles(env) + recovery_reads * recovery_read_cycles(env) + peer_reads * peer \
        + RESPONSE_ALLOWANCE


def short_sequence_cycles(env):
    return max(feature_cycles(env), multi_plane_read_cycles(env))


def page_read_reach(env):
    """Cycles from a read's arrival in the queue of an idle die to its page read on phy_tx:
    the block's own stages, the rest of a running slot with T_RHW, and one short sequence of
    each other die of the channel."""
    timing = env.onfi_timing()
    return COMMAND_PATH + data_out_cycles(env) + timing["t_rhw"] + (env.geometry.ces - 1) * short_sequence_cycles(env)


def give_way_reach(env):
    """Cycles from the last word of a codeword that fails level 1 to the first word of its
    sweep on phy_tx, when its die's data out waits for staging: the level-1 result within the
    last-beat figure, a level-2 decode of 20 iterations, the block's own stages and the rest
    of one running slot."""
    decode = ldpc_ms.MAX_ITERATIONS * ldpc_ms.cycles_per_iteration()
    return LAST_BEAT_TO_AXI + decode + COMMAND_PATH + data_out_cycles(env) + env.onfi_timing()["t_rhw"]


def die_timeline(env, log, die, since):
    """Array reads of a die from the die model's log and its data outs from the PHY, in time order."""
    reads = [(entry.cycle, "read", entry.page, entry.plane, entry.offsets[entry.page % onfi.LEVELS])
             for entry in env.flash.reads_of(die, since)]
    data_outs = [(op.start, "data out", target[1], target[2], op.column() // onfi.SLOT_BYTES)
                 for kind, number, target, op in log.recorder.ops
                 if number == die and kind == "data_out" and target is not None and op.start >= since]
    return sorted(reads + data_outs)


# Shared checks
def report(env, errors):
    for text in errors[:8]:
        env.log.error("%s", text)
    finish(env)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def wait_for(env, condition, what, limit_cycles):
    deadline = env.cycle() + limit_cycles
    while not condition():
        if env.failure:
            raise AssertionError(env.failure)
        assert env.cycle() < deadline, f"{what} not seen within {limit_cycles} cycles"
        await env.cycles(POLL_CYCLES)


def first_feature(log, die, since=0):
    """Start of the first set features of a die since a cycle, which opens its sweep."""
    return next((op.start for op in log.ops_of(die, "feature") if op.start >= since), None)


def page_reads(log, die, since=0):
    """(start, end, (block, page, plane)) of the page reads of a die, one entry per command."""
    return [(op.start, op.end, target) for kind, number, target, op in log.recorder.ops
            if number == die and kind in ("read", "read_queue") and op.start >= since]


# Share of a channel while one die is in recovery
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_share_other_dies_during_sweep(dut):
    """Four host-read staging slots, so channel 0 holds a share of two. Codeword 0 of one slot
    of die 2 fails every decode, and every array read of die 2 is slowed, so its sweep, soft
    re-read and rebuild take most of the run. Once the codeword is in recovery, dies 4 and 6
    read a page group each. Their reads must all return within neighbour_bound of entering
    the block, because the failed slot no longer counts against the share once its last
    codeword went to recovery."""
    settings = {"STAGE_MIN": lambda env: env.compose("STAGE_MIN", **SHARE_STAGE_MIN),
                "RECOVERY": recovery_setting(STEP_LEVEL2 | STEP_SWEEP | STEP_SOFT | STEP_REBUILD,
                                             SHARE_SWEEP_READS)}
    env, by_die = await bring_up_restored(dut, 1, settings)
    log = ChannelLog(env)
    share = channel_share(env, SHARE_STAGE_MIN)
    failing = by_die[RECOVERING_DIE][0]
    key = first_codeword(env, failing)
    env.flash.corrupt_codeword(key)
    slow_array_reads(env, RECOVERING_DIE, SLOW_READ_CYCLES)
    recovery_reads = SHARE_SWEEP_READS + 1 + 3
    peer_reads = len(NEIGHBOUR_DIES) + 1
    bound = neighbour_bound(env, len(NEIGHBOUR_DIES), recovery_reads, peer_reads)
    dut._log.info("share %d of STAGE_MIN %s, lpn %d codeword 0 at %s fails every decode, page reads of die %d "
                  "take %d cycles, neighbour bound %d cycles", share, SHARE_STAGE_MIN, failing, key,
                  RECOVERING_DIE, env.flash.timing.t_r + SLOW_READ_CYCLES, bound)
    before = await step_counters(env)

    # Read the failing slot and wait for its sweep
    started = env.cycle()
    failed_read = await env.read(failing)
    await wait_for(env, lambda: first_feature(log, RECOVERING_DIE, started) is not None,
                   "the first sweep read of die 2", 100_000)
    in_recovery = first_feature(log, RECOVERING_DIE, started)
    dut._log.info("sweep of die %d on phy_tx from cycle %d, %d cycles after the read", RECOVERING_DIE, in_recovery,
                  in_recovery - started)

    # Read a page group on each neighbour
    queued = env.cycle()
    reads = []
    for die in NEIGHBOUR_DIES:
        reads += [await env.read(lpn) for lpn in by_die[die][:SLOTS_PER_GROUP]]
    dut._log.info("%d reads of dies %s queued from cycle %d", len(reads), NEIGHBOUR_DIES, queued)
    await wait_commands(env, reads, 4 * bound)
    last = max(read.response_cycle for read in reads)
    recovering = not failed_read.done.is_set()
    dut._log.info("neighbour reads answered %d cycles after queuing (bound %d), die %d still in recovery: %s",
                  last - queued, bound, RECOVERING_DIE, recovering)
    await wait_commands(env, [failed_read], 2_000_000)
    codewords = {die: sum(1 for start, end in log.codewords[die] if queued <= start <= last) for die in NEIGHBOUR_DIES}
    dut._log.info("%s returned %s %d cycles after it was queued, neighbour codewords meanwhile %s",
                  failed_read.name(), refmodel.STATUS_NAMES[failed_read.status],
                  failed_read.response_cycle - started, codewords)
    changes = counter_changes(before, await step_counters(env))
    expected = {"LEVEL2_ATTEMPTS": 1, "SWEEP_ATTEMPTS": 1, "SOFT_ATTEMPTS": 1}
    log_counters(env, changes, expected)

    errors = []
    check_reads(errors, reads + [failed_read])
    if last - queued > bound:
        errors.append(f"reads of dies {NEIGHBOUR_DIES} answered {last - queued} cycles after queuing, bound {bound}, "
                      f"while die {RECOVERING_DIE} held a slot in recovery")
    if not recovering:
        errors.append(f"die {RECOVERING_DIE} left recovery before its neighbours' reads ended, so the run shows "
                      f"nothing of the share")
    for name, count in expected.items():
        if changes[name] != count:
            errors.append(f"{name} +{changes[name]}, expected +{count}")
    report(env, errors)


# Order and offsets of the recovery reads of one codeword
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_recovery_reads_first_in_order(dut):
    """Codeword 0 of one slot of die 2 fails every decode, with level 2, the sweep and the
    soft re-read enabled. Two page groups of die 2 are queued with it, ahead of the sweep.
    The die model's log of the codeword's page must show the host read, the sweep at steps
    0 to N - 1 in that order, the re-read at the calibrated step that the histogram of those
    reads gives, and the strobes one step below and above it. No host page read of die 2
    starts between the first and the last sweep read, and every page read of idle die 4
    reaches phy_tx within page_read_reach."""
    settings = {"RECOVERY": recovery_setting(STEP_LEVEL2 | STEP_SWEEP | STEP_SOFT, ORDER_SWEEP_READS)}
    env, by_die = await bring_up_restored(dut, 2, settings)
    arrivals = ArrivalProbe(env)
    log = ChannelLog(env)
    die = RECOVERING_DIE
    probe_die = NEIGHBOUR_DIES[0]
    failing = by_die[die][0]
    key = first_codeword(env, failing)
    env.flash.corrupt_codeword(key)
    env.model.declare_uncorrectable(failing, 0)
    reads_of_page = CodewordReads(env, key)
    pages = collections.defaultdict(list)
    for lpn in by_die[die]:
        pages[first_codeword(env, lpn)[2]].append(lpn)
    reach = page_read_reach(env)
    dut._log.info("lpn %d codeword 0 at %s fails every decode, SWEEP_OFFSETS %d, host groups of pages %s queued "
                  "with it, page read reach bound %d cycles", failing, key, ORDER_SWEEP_READS, ORDER_GROUP_PAGES,
                  reach)
    before = await step_counters(env)
    uncorrectable = await event_count(env, UNCORRECTABLE_EVENT)

    # Queue the failing read and two host groups of the die
    started = env.cycle()
    reads = [await env.read(failing)]
    for page in ORDER_GROUP_PAGES:
        reads += [await env.read(lpn) for lpn in pages[page]]
    await wait_for(env, lambda: first_feature(log, die, started) is not None, "the first sweep read of die 2",
                   200_000)
    sweep_start = first_feature(log, die, started)
    dut._log.info("sweep of die %d on phy_tx from cycle %d", die, sweep_start)

    # Read idle die 4 page by page during the recovery
    probes = []
    trials = []
    for page in ORDER_PROBE_PAGES:
        issued = env.cycle()
        lpn = next(lpn for lpn in by_die[probe_die] if first_codeword(env, lpn)[2] == page)
        probe = await env.read(lpn)
        probes.append(probe)
        await wait_commands(env, [probe], 200_000)
        arrival = next(record["cycle"] for record in arrivals.reads
                       if record["die"] == probe_die and record["class"] == RC_HOST and record["cycle"] >= issued)
        command = next(start for start, _, _ in page_reads(log, probe_die, arrival))
        trials.append(command - arrival)
        dut._log.info("die %d page %d: read queued at %d, page read at %d after %d cycles (bound %d), answered "
                      "after %d cycles", probe_die, page, arrival, command, command - arrival, reach,
                      probe.response_cycle - probe.accept_cycle)
    await wait_commands(env, reads, 1_000_000)

    # Match the page log against the steps
    errors = []
    check_reads(errors, probes + reads[1:])
    if reads[0].status != UNCORRECTABLE:
        errors.append(f"{reads[0].name()} returned {refmodel.STATUS_NAMES[reads[0].status]}, expected UNCORRECTABLE")
    values = env.vendor.offset_values
    sweep = reads_of_page.reads[1:1 + ORDER_SWEEP_READS]
    calibrated = channel.sweep_calibrated_step([bits for _, _, bits in sweep])
    expected = [0] + [values[step] for step in range(ORDER_SWEEP_READS)] + [
        values[calibrated], values[max(calibrated - 1, 0)], values[min(calibrated + 1, len(values) - 1)]]
    seen = reads_of_page.values()
    dut._log.info("reads of die %d block %d page %d plane %d at offsets %s, expected %s (calibrated step %d, "
                  "histogram %s)", *key[:4], seen, expected, calibrated,
                  channel.sweep_histogram([bits for _, _, bits in sweep]))
    if seen != expected:
        errors.append(f"array reads of the failed codeword's page at offsets {seen}, expected {expected}")

    # Host page reads of the die while sweep reads waited
    sweep_pages = [entry for entry in page_reads(log, die, sweep_start) if entry[2] == key[1:4]]
    if len(sweep_pages) >= ORDER_SWEEP_READS:
        last_sweep = sweep_pages[ORDER_SWEEP_READS - 1][0]
        host_reads = [entry for entry in page_reads(log, die, started) if entry[2][1] in ORDER_GROUP_PAGES]
        early = [entry for entry in host_reads if sweep_start < entry[0] < last_sweep]
        dut._log.info("sweep reads of die %d from cycle %d to %d, host page reads at %s", die, sweep_pages[0][0],
                      last_sweep, [(start, target[1], target[2]) for start, _, target in host_reads])
        loads = collections.Counter(target[1:] for _, _, target in host_reads)
        dut._log.info("array reads of each host page and plane of die %d: %s", die, dict(sorted(loads.items())))
        dut._log.info("die %d timeline (cycle, kind, page, plane, offset or slot): %s", die,
                      die_timeline(env, log, die, started))
        if early:
            errors.append(f"host page read of die {die} page {early[0][2][1]} at cycle {early[0][0]}, between the "
                          f"first sweep read at {sweep_start} and the last at {last_sweep}")
        last_group = [entry for entry in host_reads if entry[2][1] == ORDER_GROUP_PAGES[-1]]
        if last_group and last_group[0][0] < sweep_start:
            errors.append(f"page {ORDER_GROUP_PAGES[-1]} of die {die} was read at {last_group[0][0]}, before the "
                          f"sweep was queued, so the run shows nothing of the order")
    else:
        errors.append(f"{len(sweep_pages)} page reads of {key[1:4]} on die {die} after the sweep started")
    if any(value > reach for value in trials):
        errors.append(f"page reads of die {probe_die} {trials} cycles after their reads arrived, bound {reach}")

    changes = counter_changes(before, await step_counters(env))
    counts = {"LEVEL2_ATTEMPTS": 1, "SWEEP_ATTEMPTS": 1, "SOFT_ATTEMPTS": 1}
    log_counters(env, changes, counts)
    events = await event_count(env, UNCORRECTABLE_EVENT) - uncorrectable
    if events != 1:
        errors.append(f"{events} uncorrectable events, expected 1")
    try:
        check_counters(changes, counts)
    except AssertionError as error:
        errors.append(str(error))
    report(env, errors)


# A data out that waits for staging gives way to recovery
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_give_way_reread_one_page(dut):
    """One host-read staging slot in all. A page group of die 2 (both planes, eight slots, no
    cache read) is read, and codeword 0 of its first slot fails every decode until the
    rebuild, so that slot holds the staging slot while the sweep reads the codeword on die
    2. The data out of the next slot waits for staging and must give way at once: the first
    sweep read is on phy_tx within give_way_reach of the failed codeword's last word. Every
    slot sent after a recovery read of the die must follow a plain array read of its page
    and plane that came after that recovery read, and all eight reads return their data."""
    settings = {"STAGE_MIN": lambda env: env.compose("STAGE_MIN", **HOST_READ_MINIMUM),
                "SUSPEND_BUDGET": 0,
                "RECOVERY": recovery_setting(STEP_LEVEL2 | STEP_SWEEP | STEP_REBUILD, GIVE_WAY_SWEEP_READS)}
    env, by_die = await bring_up_restored(dut, 1, settings)
    log = ChannelLog(env)
    die = RECOVERING_DIE
    lpns = by_die[die][:SLOTS_PER_GROUP]
    key = first_codeword(env, lpns[0])
    env.flash.corrupt_codeword(key)
    bound = give_way_reach(env)
    data_outs = []

    def on_op(op):
        if op.status_op or not op.cmds or op.cmds[-1] != onfi.COLUMN_END or op.row() is None:
            return
        if env.geometry.die_number(op.channel, op.ce) == die:
            data_outs.append({"start": op.start, "target": env.rows.decode(op.row()),
                              "slot": op.column() // onfi.SLOT_BYTES, "codewords": 0, "ends": []})

    def on_codeword(channel_number, ce, start, end, between):
        if env.geometry.die_number(channel_number, ce) == die and data_outs:
            data_outs[-1]["codewords"] += 1
            data_outs[-1]["ends"].append(end)

    for phy in env.phys:
        phy.listeners.append(on_op)
        phy.codeword_listeners.append(on_codeword)
    dut._log.info("die %d page group %s, lpn %d codeword 0 at %s fails until the rebuild, STAGE_MIN %s, give-way "
                  "reach bound %d cycles", die, sorted({first_codeword(env, lpn)[2:4] for lpn in lpns}), lpns[0],
                  key, HOST_READ_MINIMUM, bound)
    before = await step_counters(env)

    # Read the group
    started = env.cycle()
    reads = [await env.read(lpn) for lpn in lpns]
    await wait_commands(env, reads, 1_000_000)
    errors = []
    check_reads(errors, reads)

    # The first sweep read against the failed codeword's last word
    plain = [record for record in env.flash.reads_of(die, started) if not any(record.offsets)]
    offset_reads = [record for record in env.flash.reads_of(die, started) if any(record.offsets)]
    failed = next((record for record in data_outs if record["target"] == key[1:4]
                   and record["slot"] == key[4] // 4 and record["ends"]), None)
    sweep_start = first_feature(log, die, started)
    if failed is None or sweep_start is None:
        errors.append(f"die {die}: failed slot sent {failed is not None}, sweep on phy_tx at {sweep_start}")
    else:
        last_word = failed["ends"][0]
        sent = sorted({(record["target"][2], record["slot"]) for record in data_outs
                       if record["start"] < sweep_start and record["codewords"] == 4})
        dut._log.info("failed codeword's last word at %d, first sweep command of die %d at %d, %d cycles later "
                      "(bound %d), slots sent before it %s", last_word, die, sweep_start, sweep_start - last_word,
                      bound, sent)
        if sweep_start - last_word > bound:
            errors.append(f"die {die}: sweep on phy_tx {sweep_start - last_word} cycles after the failed codeword, "
                          f"bound {bound} cycles")
        if len(sent) >= SLOTS_PER_GROUP:
            errors.append("every slot was sent before the sweep, so nothing gave way")

    # Each host data out after a recovery read follows a plain read of its page and plane
    reread = 0
    for record in data_outs:
        if record["codewords"] != 4 or not offset_reads or record["start"] < offset_reads[0].cycle:
            continue
        block, page, plane = record["target"]
        last_offset = max((entry.cycle for entry in offset_reads if entry.cycle < record["start"]), default=None)
        fresh = [entry for entry in plain if entry.cycle < record["start"] and entry.cycle > last_offset
                 and (entry.block, entry.page, entry.plane) == (block, page, plane)]
        if not fresh:
            errors.append(f"die {die}: data out of page {page} plane {plane} slot {record['slot']} at "
                          f"{record['start']} without a plain read of its page after the recovery read at "
                          f"{last_offset}")
        reread += 1
    dut._log.info("die %d: %d plain and %d offset array reads, %d data outs after the first offset read",
                  die, len(plain), len(offset_reads), reread)
    dut._log.info("die %d timeline (cycle, kind, page, plane, offset or slot): %s", die,
                  die_timeline(env, log, die, started))

    # A plain read again only after a read that the data out gave way to
    previous = {}
    for entry in plain:
        place = (entry.page, entry.plane)
        if place in previous and not any(previous[place] < other.cycle < entry.cycle for other in offset_reads):
            errors.append(f"die {die}: page {entry.page} plane {entry.plane} read again at {entry.cycle} with no "
                          f"other read of the die since its read at {previous[place]}")
        previous[place] = entry.cycle
    if not reread:
        errors.append(f"die {die}: no host data out after the first recovery read")

    changes = counter_changes(before, await step_counters(env))
    counts = {"LEVEL2_ATTEMPTS": 1, "SWEEP_ATTEMPTS": 1}
    log_counters(env, changes, counts)
    rebuilt = await env.regs.read("REBUILD_SUCCESSES")
    dut._log.info("REBUILD_SUCCESSES %d", rebuilt)
    for name, count in counts.items():
        if changes[name] != count:
            errors.append(f"{name} +{changes[name]}, expected +{count}")
    if rebuilt != 1:
        errors.append(f"REBUILD_SUCCESSES {rebuilt}, expected 1")
    report(env, errors)


# A sweep read that times out
@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_sweep_read_timeout(dut):
    """Codeword 0 of one slot of die 2 fails every decode, and the sweep read at step 2 keeps
    the die busy past TIMEOUT_READ. The die is reset and set in the superblock's pending row,
    the other sweep reads are still sent, the sweep ends without a valley, and the soft
    re-read reads at step 0 twice and at step 1. Every array read of the page must find the
    die at the offset of its step, and the read returns UNCORRECTABLE."""
    settings = {"RECOVERY": recovery_setting(STEP_LEVEL2 | STEP_SWEEP | STEP_SOFT, TIMEOUT_SWEEP_READS)}
    env, by_die = await bring_up_restored(dut, 1, settings)
    log = ChannelLog(env)
    die = RECOVERING_DIE
    failing = by_die[die][0]
    key = first_codeword(env, failing)
    env.flash.corrupt_codeword(key)
    env.model.declare_uncorrectable(failing, 0)
    reads_of_page = CodewordReads(env, key)
    timeouts = await event_count(env, DIE_TIMEOUT_EVENT)
    uncorrectable = await event_count(env, UNCORRECTABLE_EVENT)
    before = await step_counters(env)

    # Arm the stuck read once the reads before it have been sent
    def arm(op):
        if env.geometry.die_number(op.channel, op.ce) != die or op.status_op or not op.cmds:
            return
        if op.cmds[-1] == onfi.READ_END and len(reads_of_page.reads) == 1 + STUCK_STEP \
                and not env.flash.stats["injected_stuck_read"]:
            env.flash.inject("stuck_read", die, key[1], key[2])
            env.log.info("sweep read at step %d of die %d armed to stick at cycle %d", STUCK_STEP, die, env.cycle())

    for phy in env.phys:
        phy.listeners.append(arm)
    dut._log.info("lpn %d codeword 0 at %s fails every decode, SWEEP_OFFSETS %d, TIMEOUT_READ %d", failing, key,
                  TIMEOUT_SWEEP_READS, await env.regs.read("TIMEOUT_READ"))

    started = env.cycle()
    read = await env.read(failing)
    await wait_commands(env, [read], 1_000_000)
    dut._log.info("%s returned %s after %d cycles", read.name(), refmodel.STATUS_NAMES[read.status],
                  read.response_cycle - started)

    errors = []
    if read.status != UNCORRECTABLE:
        errors.append(f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}, expected UNCORRECTABLE")
    if env.flash.stats["injected_stuck_read"] != 1:
        errors.append(f"the sweep read at step {STUCK_STEP} was never sent")
    values = env.vendor.offset_values
    expected = [0] + [values[step] for step in range(TIMEOUT_SWEEP_READS)] + [values[0], values[0], values[1]]
    seen = reads_of_page.values()
    dut._log.info("reads of die %d block %d page %d plane %d at offsets %s, expected %s", *key[:4], seen, expected)
    if seen != expected:
        errors.append(f"array reads of the failed codeword's page at offsets {seen}, expected {expected}")
    resets = [op.start for kind, number, _, op in log.recorder.ops if number == die and kind == "reset"
              and op.start > started]
    stuck_at = next((entry[4] for entry in env.flash.log if entry[0] == "stuck_read"), None)
    dut._log.info("stuck read at %s, resets of die %d at %s", stuck_at, die, resets)
    if stuck_at is None or not any(start > stuck_at for start in resets):
        errors.append(f"die {die}: no reset after the stuck read at {stuck_at} (resets at {resets})")
    repeated = [record for record in env.flash.features_of(die, started) if record.value == record.previous]
    if repeated:
        errors.append(f"die {die}: set features to the offset it already had at cycle {repeated[0].cycle}")

    pending = await table_entry(env, "BAD_DIE", PENDING_ROW | key[1])
    timeout_events = await event_count(env, DIE_TIMEOUT_EVENT) - timeouts
    uncorrectable_events = await event_count(env, UNCORRECTABLE_EVENT) - uncorrectable
    dut._log.info("pending row of superblock %d %#x, die-timeout events +%d, uncorrectable events +%d", key[1],
                  pending, timeout_events, uncorrectable_events)
    if not pending >> die & 1:
        errors.append(f"die {die} not in the pending row of superblock {key[1]} ({pending:#x})")
    if timeout_events != 1:
        errors.append(f"{timeout_events} die-timeout events, expected 1")
    if uncorrectable_events != 1:
        errors.append(f"{uncorrectable_events} uncorrectable events, expected 1")
    changes = counter_changes(before, await step_counters(env))
    counts = {"LEVEL2_ATTEMPTS": 1, "SWEEP_ATTEMPTS": 1, "SOFT_ATTEMPTS": 1}
    log_counters(env, changes, counts)
    for name in changes:
        if changes[name] != counts.get(name, 0):
            errors.append(f"{name} +{changes[name]}, expected +{counts.get(name, 0)}")
    report(env, errors)
