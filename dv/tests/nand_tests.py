"""Top-level tests of the NAND side of anf_top_ci"""

import collections

import numpy as np

import cocotb

from dv.env import die_model, onfi, refmodel
from dv.env.refmodel import OK
from dv.models import ldpc_bf, ldpc_ms
from gc_tests import block_slots, gc_bring_up, start_gc
from recovery_tests import check_reset_values
from stream_meter import ArrayReadCauses, BusMeter
from top_helpers import (DIE_TIMEOUT_EVENT, PHY_RX_LATENCY, SLOTS_PER_DIE_WORDLINE, OpRecorder,
                         bring_up, clean_walk, event_count, expected_place, map_entries, padding_slots,
                         located, parity_mismatches, ppa_of, resume_intake, slot_of, split_ppa,
                         stripe_members, write_and_flush)

CHANNEL_BUSY_LIMIT = 0.90
LAST_BEAT_LIMIT = 200
CONVERGED_ITERATIONS = 8
STREAM_BER = die_model.STREAM_BER
ARRAY_READ_CYCLES = 30_000
METER_WINDOW = 100_000
DATA_ACCESS_KINDS = ("read", "read_queue", "cache_read", "data_out", "program", "erase")
RESET_PENDING_ROW = 1 << 12

# LLR table entries 0 to 9 after reset
LLR_RESET = [25, 6, 0, 0, 0, -6, 0, -25, 18, -18]


def check_placement(env, commands, members, block, wordline_base=0):
    """Every write of commands, in acceptance order, sits where the allocation order puts it."""
    errors = []
    ordered = sorted(commands, key=lambda command: command.seq)
    for index, command in enumerate(ordered):
        place = slot_of(env, command.lpn, members)
        die, page, plane, slot, _ = expected_place(env, index, members, wordline_base)
        expected = (die, block, page, plane, slot)
        if place != expected:
            errors.append(f"write {index} (lpn {command.lpn}) at {place}, expected {expected}")
    return errors


async def stripe_order(dut, stripes):
    """Sequential host writes over several stripes land in allocation order, and each
    parity page is the XOR of its data members and starts after their programs."""
    env = await bring_up(dut, fill_timeout=0xFFFFFF, backpressure=False)
    recorder = OpRecorder(env)
    members = stripe_members(env)
    per_stripe = (len(members) - 1) * SLOTS_PER_DIE_WORDLINE
    lpns = list(range(stripes * per_stripe))

    dut._log.info("writing %d sequential LPNs, %d stripes of %d slots", len(lpns), stripes, per_stripe)
    commands = await write_and_flush(env, lpns)
    writes = commands[:-1]
    for command in commands:
        assert command.status == OK, f"{command.name()} returned {refmodel.STATUS_NAMES[command.status]}"
    dut._log.info("GC stream not reachable at this size and length, host stream only")

    # Check allocation order in superblock 0
    errors = check_placement(env, writes, members, block=0)
    for text in errors[:8]:
        dut._log.error("%s", text)
    assert not errors, f"{len(errors)} writes out of allocation order"

    # Check parity content once the last parity program has ended
    await env.wait_quiet(30_000, 2_000_000)
    for wordline in range(stripes):
        checked, mismatches = parity_mismatches(env, 0, wordline, members)
        dut._log.info("stripe %d: parity die %d, %d parity codewords checked", wordline,
                      members[wordline % len(members)], checked)
        assert not mismatches, f"stripe {wordline}: parity differs at {mismatches[:4]}"

    # Check parity start against the data members' program completion
    t_prog = env.flash.timing.t_prog
    first_word = {}
    committed = {}
    for kind, die, target, op in recorder.of_kind("program"):
        if target is None or target[0] != 0:
            continue
        wordline = target[1] // onfi.LEVELS
        first_word[(die, wordline)] = min(first_word.get((die, wordline), op.start), op.start)
        if op.cmds[-1] == onfi.PROGRAM_END:
            committed[(die, wordline)] = op.end
    for wordline in range(stripes):
        parity = members[wordline % len(members)]
        data_done = [committed[(die, wordline)] + t_prog for die in members
                     if die != parity and (die, wordline) in committed]
        assert len(data_done) == len(members) - 1, f"stripe {wordline}: data programs missing"
        start = first_word.get((parity, wordline))
        assert start is not None, f"stripe {wordline}: no parity program on die {parity}"
        dut._log.info("stripe %d: last data program done at %d, parity data in from %d",
                      wordline, max(data_done), start)
        assert start > max(data_done), f"stripe {wordline}: parity started before its data members finished"

    reads = [await env.read(lpn) for lpn in lpns[::7]]
    await env.wait_done(reads)
    env.finish()


# The second stripe has its parity on another die and starts behind the first stripe's programs
@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stripe_order_two_streams(dut):
    """The allocation order and parity over two stripes."""
    await stripe_order(dut, stripes=2)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_stripe_order_two_streams_long(dut):
    """The allocation order and parity over three stripes."""
    await stripe_order(dut, stripes=3)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_fill_timeout_pad(dut):
    """Partly filled die wordlines are padded by FILL_TIMEOUT and by FLUSH, and padding
    slots carry LPN 0xFFFF_FFFF and are never mapped."""
    env = await bring_up(dut, fill_timeout=3000, backpressure=False)

    dut._log.info("five writes, then waiting for the fill timeout")
    timed = [await env.write(lpn) for lpn in env.fresh_lpns(5)]
    await env.wait_done(timed, 400_000)
    after_timeout = padding_slots(env)
    dut._log.info("%d padding slots after the fill timeout", len(after_timeout))
    assert len(after_timeout) == SLOTS_PER_DIE_WORDLINE - 5, \
        f"{len(after_timeout)} padding slots, expected {SLOTS_PER_DIE_WORDLINE - 5}"

    dut._log.info("three writes and a FLUSH with the fill timeout out of reach")
    await env.regs.write("FILL_TIMEOUT", 0xFFFFFF)
    flushed = [await env.write(lpn) for lpn in env.fresh_lpns(3)]
    flushed.append(await env.flush())
    await env.wait_done(flushed, 400_000)
    padding = padding_slots(env)
    added = len(padding) - len(after_timeout)
    dut._log.info("%d padding slots added by FLUSH", added)
    assert added == SLOTS_PER_DIE_WORDLINE - 3, f"FLUSH added {added} padding slots, expected 21"

    # Check padding content
    for key, tags in padding.items():
        assert len(tags) == 4, f"padding slot {key} has {len(tags)} padding codewords"
        assert all(tag.user == bytes(1024) for tag in tags), f"padding slot {key} carries user data"

    # Check each written LPN sits in a die wordline with the padding
    for command in timed + flushed[:-1]:
        place = located(env, command.lpn)
        wordline_peers = [key for key in padding if key[0] == place[0] and key[1] == place[1]
                          and key[2] // onfi.LEVELS == place[2] // onfi.LEVELS]
        assert wordline_peers, f"{command.name()} at {place} shares no die wordline with padding"

    dut._log.info("clean walk, then no map entry may point at padding")
    await clean_walk(env)
    padded = {ppa_of(*key) for key in padding}
    for lpn, ppa in enumerate(map_entries(env)):
        assert ppa not in padded, f"lpn {lpn} maps to padding slot {split_ppa(ppa)}"
    for command in timed + flushed[:-1]:
        expected = ppa_of(*located(env, command.lpn))
        assert map_entries(env)[command.lpn] == expected, f"{command.name()} not mapped to its slot"
    await resume_intake(env)
    reads = [await env.read(command.lpn) for command in timed + flushed[:-1]]
    await env.wait_done(reads)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_multiplane_cache_read(dut):
    """Reads of both planes of one page share one array read, and reads walking one
    plane of a die use a cache read."""
    env = await bring_up(dut, fill_timeout=0xFFFFFF, backpressure=False)
    members = stripe_members(env)
    lpns = list(range((len(members) - 1) * SLOTS_PER_DIE_WORDLINE))
    await write_and_flush(env, lpns)
    await env.wait_quiet(1000)
    recorder = OpRecorder(env)

    # Index the slots of the first data die
    die, block = located(env, lpns[0])[:2]
    at = {}
    for lpn in lpns:
        place = located(env, lpn)
        if place[0] == die:
            at[place[2:]] = lpn
    assert len(at) == SLOTS_PER_DIE_WORDLINE, f"die {die} holds {len(at)} slots of the stripe"

    dut._log.info("die %d: a blocker on page 2, then all eight slots of page 0", die)
    reads_before = env.flash.stats["array_reads"]
    multi_before = env.flash.stats["multi_plane_reads"]
    recorder.clear()
    reads = [await env.read(at[(2, 0, 0)])]
    reads += [await env.read(at[(0, plane, slot)]) for plane in range(2) for slot in range(4)]
    await env.wait_done(reads)
    page_reads = [entry for entry in recorder.of_kind("read") if entry[1] == die and entry[2] and entry[2][1] == 0]
    data_outs = [entry for entry in recorder.of_kind("data_out") if entry[1] == die and entry[2] and entry[2][1] == 0]
    array_reads = env.flash.stats["array_reads"] - reads_before
    dut._log.info("page 0: %d page reads, %d data outs, %d array reads in all, %d multi-plane",
                  len(page_reads), len(data_outs), array_reads,
                  env.flash.stats["multi_plane_reads"] - multi_before)
    assert len(page_reads) == 1, f"page 0 read {len(page_reads)} times for eight slots"
    assert env.flash.stats["multi_plane_reads"] > multi_before, "no multi-plane read"
    assert array_reads <= 2, f"{array_reads} array reads for two pages"

    await env.wait_quiet(1000)
    dut._log.info("die %d: a blocker on page 0 plane 1, then pages 1 and 2 of plane 0", die)
    cache_before = env.flash.stats["cache_reads"]
    reads_before = env.flash.stats["array_reads"]
    reads = [await env.read(at[(0, 1, 3)]), await env.read(at[(1, 0, 0)]), await env.read(at[(2, 0, 0)])]
    await env.wait_done(reads)
    cache_reads = env.flash.stats["cache_reads"] - cache_before
    array_reads = env.flash.stats["array_reads"] - reads_before
    dut._log.info("walk: %d array reads, %d cache reads", array_reads, cache_reads)
    assert cache_reads >= 1, "no cache read for the next page of the same plane"
    assert array_reads + cache_reads <= 3, f"{array_reads + cache_reads} array reads for three pages"
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_die_timeout_program(dut):
    """A die that stays busy in a program is reset, set in the pending row, and the
    writes are placed again and return OK."""
    env = await bring_up(dut, fill_timeout=0xFFFFFF, backpressure=False)
    recorder = OpRecorder(env)
    members = stripe_members(env)
    stuck = members[2]
    env.flash.inject("stuck_program", stuck)
    resets_before = env.flash.stats["resets"]

    lpns = env.fresh_lpns((len(members) - 1) * SLOTS_PER_DIE_WORDLINE)
    dut._log.info("die %d holds ready/busy low on its first program, writing %d LPNs", stuck, len(lpns))
    limit = 20 * env.flash.timing.t_prog * 4 + 1_000_000
    commands = [await env.write(lpn) for lpn in lpns]
    commands.append(await env.flush())
    await env.wait_done(commands, limit)
    assert env.flash.stats["injected_stuck_program"] == 1, "the stuck program was never sent"
    for command in commands:
        assert command.status == OK, f"{command.name()} returned {refmodel.STATUS_NAMES[command.status]}"

    timeouts = await event_count(env, DIE_TIMEOUT_EVENT)
    resets = env.flash.stats["resets"] - resets_before
    dut._log.info("die timeouts counted %d, die resets %d", timeouts, resets)
    assert timeouts == 1, f"DIE_TIMEOUT counted {timeouts}"
    assert resets >= 1, "the stuck die was never reset"

    # Check the pending row and that the die gets no further program in the block
    reset_ops = [op.end for kind, die, _, op in recorder.of_kind("reset") if die == stuck]
    stuck_block = next(target[0] for kind, die, target, _ in recorder.of_kind("program") if die == stuck)
    pending = await env.read_table(env.defs["ANF_TBL_BAD_DIE"], stuck_block | env.defs["ANF_BAD_DIE_INDEX_PENDING"])
    frozen = await env.read_table(env.defs["ANF_TBL_BAD_DIE"], stuck_block)
    dut._log.info("superblock %d: pending row %s, frozen row %s", stuck_block,
                  None if pending is None else f"{pending:#x}", None if frozen is None else f"{frozen:#x}")
    assert pending is not None and pending >> stuck & 1, "die not set in the pending row"
    assert frozen == 0, "frozen row changed while the superblock holds data"
    # The first reset of the die is its start-up reset, so take the one after its first program
    first_program = min(op.start for kind, die, _, op in recorder.of_kind("program") if die == stuck)
    timeout_resets = [end for end in reset_ops if end > first_program]
    assert timeout_resets, "no reset of the stuck die after its program started"
    later = [op for kind, die, target, op in recorder.of_kind("program")
             if die == stuck and target[0] == stuck_block and op.start > timeout_resets[0]]
    assert not later, f"{len(later)} programs sent to die {stuck} in block {stuck_block} after its timeout"

    reads = [await env.read(lpn) for lpn in lpns]
    await env.wait_done(reads)
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_bad_die_table(dut):
    """Dies loaded as bad through the BAD_DIE window before intake get no program or
    read, and stripes are formed from the good dies."""
    bad = (3, 6)
    mask = sum(1 << die for die in bad)
    table = {}

    async def load_bad_dies(env):
        env.log.info("loading frozen row %#x for every superblock", mask)
        await env.write_table(env.defs["ANF_TBL_BAD_DIE"], [mask] * env.geometry.blocks)
        table["row"] = await env.read_table(env.defs["ANF_TBL_BAD_DIE"], 0)

    env = await bring_up(dut, before_intake=load_bad_dies, fill_timeout=0xFFFFFF, backpressure=False)
    assert table["row"] == mask, f"BAD_DIE row 0 reads {table['row']}, written {mask:#x}"
    recorder = OpRecorder(env)
    members = stripe_members(env, mask)
    per_stripe = (len(members) - 1) * SLOTS_PER_DIE_WORDLINE
    lpns = list(range(2 * per_stripe))

    dut._log.info("members %s, writing %d LPNs over two stripes", members, len(lpns))
    commands = await write_and_flush(env, lpns)
    errors = check_placement(env, commands[:-1], members, block=0)
    assert not errors, f"{len(errors)} writes out of allocation order, first: {errors[0]}"
    await env.wait_quiet(30_000, 2_000_000)
    for wordline in range(2):
        _, mismatches = parity_mismatches(env, 0, wordline, members)
        assert not mismatches, f"stripe {wordline}: parity differs at {mismatches[:4]}"

    reads = [await env.read(lpn) for lpn in lpns]
    await env.wait_done(reads)
    touched = collections.Counter(kind for kind, die, _, _ in recorder.ops if die in bad and kind in DATA_ACCESS_KINDS)
    dut._log.info("operations on bad dies: %s", dict(touched) or "none")
    assert not touched, f"bad dies got {dict(touched)}"
    env.finish()


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_data_out_backpressure(dut):
    """With the data-buffer writes held, the raw path stops taking codewords, and
    after release every read returns its data."""
    env = await bring_up(dut, fill_timeout=0xFFFFFF, backpressure=False)
    lpns = env.fresh_lpns(96)
    await write_and_flush(env, lpns)
    await env.wait_quiet(1000)

    dut._log.info("holding AW on the data port and queueing %d reads", len(lpns))
    env.data_ram.write_if.aw_channel.pause = True
    codewords_before = sum(phy.codewords for phy in env.phys)
    reads = [await env.read(lpn) for lpn in lpns]
    samples = []
    for _ in range(8):
        await env.cycles(5000)
        samples.append(sum(phy.codewords for phy in env.phys) - codewords_before)
    dut._log.info("codewords moved while held: %s", samples)
    assert samples[-1] == samples[-2], "codewords kept leaving the dies with the data port held"
    assert samples[-1] < 4 * len(lpns), "every codeword moved with the data port held"

    dut._log.info("releasing AW with 70%% stalls on every AXI channel")
    env.set_backpressure(0, 120, 0.7)
    env.data_ram.write_if.aw_channel.pause = False
    await env.wait_done(reads)
    for read in reads:
        assert read.status == OK, f"{read.name()} returned {refmodel.STATUS_NAMES[read.status]}"
    moved = sum(phy.codewords for phy in env.phys) - codewords_before
    dut._log.info("%d codewords moved for %d reads", moved, len(reads))
    env.finish()


async def reset_on_first(env, recorder, kind, closing, before_release, limit_cycles):
    """Reset the block right after the first operation of a kind closes with the given opcode."""
    def seen():
        return any(entry[0] == kind and entry[3].cmds[-1] == closing for entry in recorder.ops)

    deadline = env.cycle() + limit_cycles
    while not seen():
        if env.cycle() > deadline:
            return None
        await env.cycles(20)
    found = next(entry for entry in recorder.ops if entry[0] == kind and entry[3].cmds[-1] == closing)
    await env.reset_dut(8, before_release=before_release)
    return found


async def check_fresh_start(env, early, after_ready=None):
    """First-cycle APB read, the walk, then firmware set-up and a short write and read-back."""
    identifier = await env.regs.read("ID")
    assert identifier == env.defs["ANF_ID_RESET"], f"ID {identifier:#x} in the first access after reset"
    await env.wait_ready()
    if after_ready is not None:
        await after_ready(env)
    await env.configure()
    lpns = env.fresh_lpns(30)
    commands = [await env.write(lpn) for lpn in lpns]
    commands.append(await env.flush())
    await env.wait_done(commands + early)
    for read in early:
        assert read.status == OK and read.read_data == bytes(refmodel.PAGE), f"{read.name()} after reset"
    reads = [await env.read(lpn) for lpn in lpns]
    await env.wait_done(reads)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_reset_mid_program(dut):
    """Reset while a die is busy in a program, with a read and an APB access in the
    first cycle after reset."""
    env = await bring_up(dut, fill_timeout=0xFFFFFF, backpressure=False)
    recorder = OpRecorder(env)
    for lpn in env.fresh_lpns(SLOTS_PER_DIE_WORDLINE * 2):
        await env.write(lpn)
    queued = []

    async def first_cycle():
        env.flash.format()
        env.fill_map()
        queued.append(await env.read(env.fresh_lpns(1)[0]))

    found = await reset_on_first(env, recorder, "program", onfi.PROGRAM_END, first_cycle, 1_000_000)
    assert found is not None, "no program confirm reached a die"
    dut._log.info("reset right after the program confirm on die %d at cycle %d", found[1], found[3].end)
    await check_fresh_start(env, queued)
    aborted = env.flash.stats["programs_aborted"]
    dut._log.info("programs aborted by the start-up die reset: %d", aborted)
    assert aborted >= 1, "the busy die was not reset during its program"
    env.finish()


async def check_reset_state(env):
    """Registers at their reset values, every superblock FREE with zero counts and empty
    rows, the free pool full, and every other table window entry zero."""
    defs = env.defs
    blocks = env.geometry.blocks
    await check_reset_values(env)
    status = await env.regs.read("STATUS")
    free = (status & defs["ANF_STATUS_FREE_COUNT_MASK"]) >> defs["ANF_STATUS_FREE_COUNT_SHIFT"]
    assert free == blocks, f"FREE_COUNT {free} after reset, expected {blocks}"
    tables = {
        "BAD_DIE": list(range(blocks)) + [block | RESET_PENDING_ROW for block in range(blocks)],
        "SB_STATE": range(blocks),
        "SEQ": [0],
        "CHAN_OP": range(64),
        "VALID_CNT": range(blocks),
        "ERASE_CNT": range(blocks),
        "READ_CNT": range(blocks),
        "LLR": range(10),
        "GROWN": range(64),
    }
    # The LLR table resets to the level-3 table of the specification, in 6-bit two's complement
    expected = {("LLR", index): value & 0x3F for index, value in enumerate(LLR_RESET)}
    errors = []
    for table, indices in tables.items():
        for index in indices:
            value = await env.read_table(defs[f"ANF_TBL_{table}"], index)
            want = expected.get((table, index), 0)
            if value != want:
                errors.append(f"{table}[{index:#x}] reads {value if value is None else hex(value)} after reset, "
                              f"expected {want:#x}")
    for text in errors[:10]:
        env.log.error("%s", text)
    assert not errors, f"{len(errors)} table entries not at their reset values, first: {errors[0]}"
    env.log.info("reset state: registers at reset values, %d superblocks FREE, table windows at reset values", free)


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_reset_mid_erase(dut):
    """Reset while a die is busy in the erase of a GC victim, then a read in the first cycle
    after reset."""
    timing = die_model.DieTiming.short()
    timing.t_bers = 60_000
    stale = []

    def drive(env, restored):
        stale.extend(env.fresh_lpns(block_slots(env)))
        restored.superblock(0, stale, set())

    env = await gc_bring_up(dut, timing=timing, drive=drive)
    recorder = OpRecorder(env)
    busy = []
    queued = []

    async def first_cycle():
        # Take the die model's view of the erase before the start-up resets reach it
        for number, die in env.flash.dies.items():
            flight = die.inflight
            if flight is not None and flight.kind == "erase":
                busy.append((number, flight.end, flight.blocks))
        env.flash.format()
        env.fill_map()
        queued.append(await env.read(env.fresh_lpns(1)[0]))

    dut._log.info("superblock 0 restored CLOSED without live slots, starting GC")
    await start_gc(env)
    found = await reset_on_first(env, recorder, "erase", onfi.ERASE_END, first_cycle, 400_000)
    assert found is not None, "no erase reached a die"
    reset_cycle = env.released_at
    erases = [entry for entry in env.flash.log if entry[0] == "erase" and entry[1] == found[1]]
    dut._log.info("reset right after the erase confirm on die %d at cycle %d, die model erases %s, busy at the "
                  "reset: %s", found[1], found[3].end, erases, busy)
    assert erases and erases[-1][2][0][0] == 0, f"the last erase of die {found[1]} is not of superblock 0"
    assert any(number == found[1] and end > reset_cycle for number, end, _ in busy), \
        f"die {found[1]} was not busy in its erase at the reset"
    await check_fresh_start(env, queued, check_reset_state)
    env.finish()


class StreamProbe:
    """Per-codeword bookkeeping of a read stream: bus time, raw bits and AXI stamps."""

    def __init__(self, env, reads_by_lpn):
        self.env = env
        self.reads_by_lpn = reads_by_lpn
        self.spans = collections.defaultdict(list)
        self.pending = collections.defaultdict(collections.deque)
        self.ends = []
        self.stamps = {}
        self.raw = {}
        self.reads = collections.defaultdict(list)
        self.history = collections.defaultdict(list)
        for phy in env.phys:
            phy.listeners.append(self.on_op)
            phy.codeword_listeners.append(self.on_codeword)
        env.aw_listeners.append(self.on_aw)
        flash = env.flash
        original = flash.raw_page

        def capture(die, block, page, plane):
            data = original(die, block, page, plane)
            self.raw[(die.number, block, page, plane)] = data
            self.reads[(die.number, block, page, plane)].append(data)
            self.history[(die.number, block, page, plane)].append(f"array read at {env.cycle()}")
            return data

        flash.raw_page = capture

    def on_op(self, op):
        if op.cmds[-1] != onfi.COLUMN_END or op.row() is None:
            return
        block, page, plane = self.env.rows.decode(op.row())
        die = self.env.geometry.die_number(op.channel, op.ce)
        slot = op.column() // onfi.SLOT_BYTES
        self.history[(die, block, page, plane)].append(
            f"data out of {op.dout_words} words from column {op.column()} at {op.start}")
        tag = self.env.flash.codeword_tag(die, block, page, plane, 4 * slot)
        read = self.reads_by_lpn.get(tag.lpn) if tag is not None else None
        for index in range(4):
            self.pending[(op.channel, op.ce)].append((read, index, (die, block, page, plane, 4 * slot + index)))

    def on_codeword(self, channel, ce, start, end, between):
        self.spans[channel].append((start, end))
        queue = self.pending[(channel, ce)]
        if queue:
            read, index, key = queue.popleft()
            if read is not None:
                self.ends.append((read.addr + 1024 * index, end + PHY_RX_LATENCY, key))

    def on_aw(self, address, stamp):
        self.stamps.setdefault(address, stamp)

    def busy_share(self, channel):
        spans = self.spans[channel]
        if not spans:
            return 0.0, 0
        window = max(end for _, end in spans) - min(start for start, _ in spans) + 1
        return len(spans) * onfi.CW_WORDS / window, window

    def model_outcomes(self, key, table):
        """Per raw read of the codeword's page: (level-1 model corrects, level-2 model corrects)."""
        stored = self.env.flash.pages[key[:4]]
        start = key[4] * onfi.CW_BYTES
        word = np.unpackbits(np.frombuffer(stored[start:start + onfi.CW_BYTES], dtype=np.uint8), bitorder="little")
        outcomes = []
        for data in self.reads.get(key[:4], []):
            raw = np.unpackbits(np.frombuffer(data[start:start + onfi.CW_BYTES], dtype=np.uint8), bitorder="little")
            level1 = ldpc_bf.decode(raw)
            level2 = ldpc_ms.decode(raw[None, :], None, None, False, table, 1, 20)
            # A decode delivers when its information is right, at its limit too
            information = 8320
            outcomes.append((bool((np.ravel(level1.word)[:information] == word[:information]).all()),
                             bool((level2.bits[0][:information] == word[:information]).all())))
        return outcomes

    def iterations(self, key):
        stored = self.raw.get(key[:4])
        if stored is None:
            return None
        start = key[4] * onfi.CW_BYTES
        bits = np.unpackbits(np.frombuffer(stored[start:start + onfi.CW_BYTES], dtype=np.uint8), bitorder="little")
        return ldpc_bf.decode(bits).iterations


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_read_stream_throughput(dut):
    """Both channels read sequentially at the full-size array read time with 0.3% raw
    bit errors: channel busy, array reads per page, iterations and last beat to AXI."""
    errors = die_model.ErrorModel(base_ber=STREAM_BER)
    env = await bring_up(dut, fill_timeout=0xFFFFFF, backpressure=False, errors=errors)
    members = stripe_members(env)
    lpns = list(range(2 * (len(members) - 1) * SLOTS_PER_DIE_WORDLINE))
    dut._log.info("writing %d LPNs, two stripes", len(lpns))
    await write_and_flush(env, lpns)
    await env.wait_quiet(1000)

    dut._log.info("array read set to %d cycles for the read stream", ARRAY_READ_CYCLES)
    timing = die_model.DieTiming.realistic()
    env.flash.timing.t_r = ARRAY_READ_CYCLES
    env.flash.timing.t_rcbsy = timing.t_rcbsy
    await env.regs.write("TIMEOUT_READ", 20 * ARRAY_READ_CYCLES)
    stats_before = dict(env.flash.stats)
    reads_by_lpn = {}
    probe = StreamProbe(env, reads_by_lpn)
    meter = BusMeter(env, METER_WINDOW)
    array_reads = ArrayReadCauses(env, reads_by_lpn, await ArrayReadCauses.sweep_count(env))

    start = env.cycle()
    reads = []
    for lpn in lpns:
        read = await env.read(lpn)
        reads_by_lpn[lpn] = read
        reads.append(read)
    await env.wait_done(reads, 4_000_000)
    dut._log.info("%d reads in %d cycles", len(reads), env.cycle() - start)

    # Channel busy
    shares = {}
    for channel in range(env.geometry.channels):
        share, window = probe.busy_share(channel)
        shares[channel] = share
        dut._log.info("channel %d: data bus busy %.1f%% of %d cycles (limit %.0f%%)", channel,
                      100 * share, window, 100 * CHANNEL_BUSY_LIMIT)

    # Array reads per page moved
    codewords = sum(len(spans) for spans in probe.spans.values())
    array_ops = (env.flash.stats["array_reads"] - stats_before.get("array_reads", 0)
                 + env.flash.stats["cache_reads"] - stats_before.get("cache_reads", 0))
    pages = codewords / onfi.CW_PER_PAGE
    dut._log.info("array reads per page moved: %.3f (%d array reads, %.1f pages)",
                  array_ops / pages if pages else float("nan"), array_ops, pages)
    injected = env.flash.stats["raw_bit_errors"] - stats_before.get("raw_bit_errors", 0)
    dut._log.info("raw bit errors injected: %d", injected)
    meter.log_run("bus cycles by cause, each channel's first data word to its last")
    array_reads.log_table("array reads by cause")

    # Level-1 iterations on a sample, from the bit-exact model on the raw reads
    sample = [key for _, _, key in probe.ends[::max(1, len(probe.ends) // 24)]][:24]
    counts = [value for value in (probe.iterations(key) for key in sample) if value is not None]
    if counts:
        dut._log.info("level-1 iterations (bit-exact model on %d raw codewords of the run): average %.2f, max %d",
                      len(counts), sum(counts) / len(counts), max(counts))
    else:
        dut._log.info("level-1 iterations: no raw codewords captured")

    # Last beat to AXI write
    latencies = []
    slow = []
    for address, ready, key in probe.ends:
        stamp = probe.stamps.get(address)
        if stamp is None:
            continue
        latency = stamp - ready
        if latency > LAST_BEAT_LIMIT:
            iterations = probe.iterations(key)
            if iterations is not None and iterations > CONVERGED_ITERATIONS:
                continue
            slow.append((address, latency, iterations))
        latencies.append(latency)
    if latencies:
        dut._log.info("last beat to AXI write under load: max %d, mean %.1f cycles over %d codewords (limit %d)",
                      max(latencies), sum(latencies) / len(latencies), len(latencies), LAST_BEAT_LIMIT)
    uncorrectable = [read for read in reads if read.status == refmodel.UNCORRECTABLE]
    failed = [read for read in reads if read.status != OK]
    dut._log.info("%d of %d reads returned UNCORRECTABLE (limit 0), %d a status other than OK",
                  len(uncorrectable), len(reads), len(failed))

    # Models on every raw read of the codewords of the failed reads
    for read in uncorrectable[:8]:
        for index in range(4):
            keys = env.flash.find_codewords(read.lpn, index)
            if not keys:
                continue
            key = max(keys, key=lambda key: env.flash.tags[key].sequence)
            outcomes = probe.model_outcomes(key, env.llr_entries)
            if all(first for first, _ in outcomes):
                continue
            dut._log.info("%s (cycles %d to %d) codeword %d at %s: (level-1, level-2) model outcome per raw "
                          "read %s, page history %s", read.name(), read.accept_cycle, read.response_cycle, index,
                          key, outcomes, probe.history[key[:4]])
    assert not uncorrectable, f"{len(uncorrectable)} reads UNCORRECTABLE at 0.3% raw bit errors, " \
                              f"first {uncorrectable[0].name()}"
    assert not failed, f"{failed[0].name()} returned {refmodel.STATUS_NAMES[failed[0].status]}"
    env.finish()
    assert not meter.problems, f"bus meter: {meter.problems[0]}"
    assert latencies, "no codeword matched to its AXI write"
    assert not slow, f"{len(slow)} codewords over {LAST_BEAT_LIMIT} cycles, first {slow[:3]}"
    for channel, share in shares.items():
        assert share >= CHANNEL_BUSY_LIMIT, f"channel {channel} busy {100 * share:.1f}% < 90%"
