"""Garbage collection, erase and read-wait tests of anf_top_ci"""

import collections
import struct

import numpy as np

import cocotb
from cocotb.triggers import ValueChange

from dv.env import codeword, die_model, onfi, refmodel
from dv.env.env import MAP_BASE, AnfEnv
from dv.env.refmodel import OK, READ, UNCORRECTABLE, WRITE
from dv.models import ldpc_enc
from dv.models import ldpc_matrix as matrix
from top_helpers import (SLOTS_PER_DIE_WORDLINE, OpRecorder, clean_walk, delay_programs, map_entries, resume_intake,
                         ppa_of, split_ppa)

PAIR = (0, 1)
FREE, OPEN, CLOSED, RETIRED = range(4)
FLAGGED_BIT = 32
PARKED_BIT = 33
POLL_CYCLES = 4000
GC_WAIT_CYCLES = 1_000_000
STALL_CYCLES = 150_000
REPORT_CYCLES = 100_000
RC_HOST, RC_GC, RC_RECOV = range(3)
DAMAGED_BITS = 700
CODEWORDS_PER_SLOT = 4


# Encoding of restored pages
def encode_batch(infos):
    """LDPC codewords of many randomized 1,040-byte information blocks at once."""
    count = len(infos)
    bits = np.unpackbits(np.frombuffer(b"".join(infos), dtype=np.uint8).reshape(count, -1), axis=1,
                         bitorder="little")
    columns = bits.reshape(count, matrix.INFO_COLUMNS, matrix.CIRCULANT)
    partial = np.zeros((count, matrix.ROWS, matrix.CIRCULANT), dtype=np.uint8)
    for column in range(matrix.INFO_COLUMNS):
        for row in range(matrix.ROWS):
            shift = matrix.BASE[row][column]
            if shift >= 0:
                partial[:, row] ^= np.roll(columns[:, column], -shift, axis=1)
    first = np.bitwise_xor.reduce(partial, axis=1)
    parity = [first]
    for row in range(matrix.ROWS - 1):
        following = partial[:, row] ^ parity[row] if row else partial[:, row].copy()
        shift = matrix.BASE[row][matrix.INFO_COLUMNS]
        if shift >= 0:
            following ^= np.roll(first, -shift, axis=1)
        parity.append(following)
    words = np.concatenate([bits, np.stack(parity, axis=1).reshape(count, -1)], axis=1)
    return np.packbits(words, axis=1, bitorder="little")


class Drive:
    """Closed superblocks written by the testbench, as firmware restores a drive: pages in the
    die model, map entries in DRAM and writes in the reference model, and the superblock tables
    through the window before intake."""

    def __init__(self, env):
        self.env = env
        self.sequence = 1
        self.write_id = 1 << 20
        self.closed = {}
        self.written = {}
        self.retired = set()
        self.valid = collections.Counter()

    def superblock(self, block, lpns, live, wordlines=None):
        """Fill every data slot of the first wordlines of a superblock (all by default) in
        allocation order. LPNs in live are mapped there, the others are stale copies."""
        env = self.env
        members = env.members[block]
        wordlines = env.geometry.wordlines if wordlines is None else wordlines
        pages = collections.defaultdict(dict)
        infos = []
        places = []
        index = 0
        for wordline in range(wordlines):
            parity = members[wordline % len(members)]
            for die in [member for member in members if member != parity]:
                for position in range(SLOTS_PER_DIE_WORDLINE):
                    level, plane, slot = position // 8, position // 4 % 2, position % 4
                    page = onfi.LEVELS * wordline + level
                    lpn = lpns[index]
                    index += 1
                    data = refmodel.make_write_data(self.write_id, lpn, env.rng)
                    if lpn in live:
                        command = refmodel.Command(WRITE, lpn=lpn, data=data, write_id=self.write_id, status=OK,
                                                   seq=-1, accept_cycle=-1, response_cycle=-1)
                        env.model.writes[self.write_id] = command
                        env.model.updates.setdefault(lpn, []).insert(0, command)
                        env.map_ram.write(MAP_BASE + 4 * lpn, struct.pack("<I", ppa_of(die, block, page, plane, slot)))
                        self.valid[block] += 1
                    self.write_id += 1
                    for cw_index in range(4):
                        user = data[1024 * cw_index:1024 * (cw_index + 1)]
                        plain = user + ldpc_enc.make_tag(user, lpn, cw_index, self.sequence)
                        pages[(die, page, plane)][4 * slot + cw_index] = plain
                    self.sequence += 1
        assert index == len(lpns), f"{len(lpns)} LPNs for {index} slots"

        # Parity pages hold the XOR of the data members' plain information
        for wordline in range(wordlines):
            parity = members[wordline % len(members)]
            for level in range(onfi.LEVELS):
                page = onfi.LEVELS * wordline + level
                for plane in range(env.geometry.planes):
                    for position in range(onfi.CW_PER_PAGE):
                        total = np.zeros(codeword.INFO_BYTES, dtype=np.uint8)
                        for die in members:
                            if die != parity:
                                total ^= np.frombuffer(pages[(die, page, plane)][position], dtype=np.uint8)
                        pages[(parity, page, plane)][position] = total.tobytes()

        for (die, page, plane), content in pages.items():
            for position in range(onfi.CW_PER_PAGE):
                infos.append(codeword.randomize(content[position], codeword.seed(die, block, page, plane, position)))
                places.append((die, page, plane, position))
        words = encode_batch(infos)
        check = ldpc_enc.encode(np.unpackbits(np.frombuffer(infos[0], dtype=np.uint8), bitorder="little"))
        assert (np.packbits(check, bitorder="little") == words[0]).all(), "batch encoder differs from ldpc_enc"
        stored = collections.defaultdict(lambda: bytearray(b"\xff" * onfi.PAGE_BYTES))
        for (die, page, plane, position), word in zip(places, words):
            stored[(die, page, plane)][position * onfi.CW_BYTES:(position + 1) * onfi.CW_BYTES] = word.tobytes()
        flash = env.flash
        for (die, page, plane), data in stored.items():
            key = (die, block, page, plane)
            flash.pages[key] = bytes(data)
            flash.generation[key] += 1
            flash.record_tags(die, block, page, plane, bytes(data))
        for die in members:
            for plane in range(env.geometry.planes):
                flash.next_wordline[(die, block, plane)] = wordlines
        self.closed[block] = len(lpns)
        self.written[block] = wordlines
        env.log.info("restored superblock %d: %d slots in %d wordlines on dies %s, %d live", block, len(lpns),
                     wordlines, members, self.valid[block])

    async def load_tables(self, env, bad_rows):
        """Bad-die rows, superblock states, counts and the sequence number, in restore order."""
        await env.write_table(env.defs["ANF_TBL_BAD_DIE"], bad_rows)
        for block in self.closed:
            await env.write_table(env.defs["ANF_TBL_SB_STATE"], [CLOSED | self.written[block] << 16],
                                  start_index=block)
        for block in sorted(self.retired):
            await env.write_table(env.defs["ANF_TBL_SB_STATE"], [RETIRED], start_index=block)
        for block in self.closed:
            await env.write_table(env.defs["ANF_TBL_VALID_CNT"], [self.valid[block]], start_index=block)
        for block, count in env.erase_counts.items():
            await env.write_table(env.defs["ANF_TBL_ERASE_CNT"], [count], start_index=block)
        await env.write_table(env.defs["ANF_TBL_SEQ"], [self.sequence])


# Bring-up with narrow superblocks
async def gc_bring_up(dut, good=PAIR, rows=None, erase_counts=None, settings=None, drive=None, **options):
    """Reset and configure with every superblock made of the dies in good (or rows[block]),
    GC held off until a test raises GC_START, and a GC staging share of a full die wordline.
    drive(env, Drive) may restore closed superblocks before intake."""
    options.setdefault("backpressure", False)
    options.setdefault("fill_timeout", 60_000)
    env = AnfEnv(dut, **options)
    await env.start()
    await env.reset_dut(8)
    await env.wait_ready()
    geometry = env.geometry
    everything = (1 << geometry.dies) - 1
    env.members = {}
    bad_rows = []
    for block in range(geometry.blocks):
        members = sorted(rows.get(block, good) if rows else good)
        env.members[block] = members
        bad_rows.append(everything & ~sum(1 << die for die in members))
    env.log.info("superblock members: %s", {block: env.members[block] for block in (0, 1, 2)})
    env.erase_counts = dict(erase_counts or {})
    restored = Drive(env)
    if drive is not None:
        drive(env, restored)

    async def load(env):
        await restored.load_tables(env, bad_rows)

    values = {
        "GC_WATERMARK": env.compose("GC_WATERMARK", GC_START=0, GC_STOP=1),
        "STAGE_MIN": env.compose("STAGE_MIN", HOST_READ=16, HOST_WRITE=16, GC=SLOTS_PER_DIE_WORDLINE, RECOV=8),
    }
    # A setting may depend on the geometry and timing of the build
    values.update({name: value(env) if callable(value) else value for name, value in (settings or {}).items()})
    await env.configure(extra=values, restore=load)
    return env


def block_slots(env, block=0, wordlines=None):
    wordlines = env.geometry.wordlines if wordlines is None else wordlines
    return wordlines * (len(env.members[block]) - 1) * SLOTS_PER_DIE_WORDLINE


def parity_die(env, block, page):
    members = env.members[block]
    return members[page // onfi.LEVELS % len(members)]


def place_of(env, lpn):
    """(die, block, page, plane, slot) of the LPN's latest data slot, parity pages left out."""
    keys = [key for key in env.flash.find_codewords(lpn, 0)
            if key[0] != parity_die(env, key[1], key[2])]
    if not keys:
        return None
    die, block, page, plane, position = max(keys, key=lambda key: env.flash.tags[key].sequence)
    return die, block, page, plane, position // 4


async def write_and_flush(env, lpns, limit_cycles=2_000_000):
    commands = [await env.write(lpn) for lpn in lpns]
    commands.append(await env.flush())
    await wait_commands(env, commands, limit_cycles)
    return commands


async def wait_commands(env, commands, limit_cycles=2_000_000):
    """Wait for every command to respond, reporting progress every REPORT_CYCLES."""
    start = env.cycle()
    next_report = start + REPORT_CYCLES
    while True:
        waiting = [command for command in commands if not command.done.is_set()]
        if not waiting:
            return
        if env.failure:
            raise AssertionError(env.failure)
        if env.cycle() - start > limit_cycles:
            raise AssertionError(f"{len(waiting)} of {len(commands)} commands without response after "
                                 f"{limit_cycles} cycles, first {waiting[0].name()}")
        if env.cycle() >= next_report:
            env.log.info("%d of %d commands responded after %d cycles, %s", len(commands) - len(waiting),
                         len(commands), env.cycle() - start, await gc_status(env))
            next_report += REPORT_CYCLES
        await env.cycles(1000)


# Table windows
async def table_entry(env, table, index):
    value = await env.read_table(env.defs[f"ANF_TBL_{table}"], index)
    assert value is not None, f"{table} window read of entry {index} got no answer (TBL_STATUS.TIMEOUT)"
    return value


async def superblock_state(env, block):
    return await table_entry(env, "SB_STATE", block) & 0x3


async def gc_status(env):
    """GC_STATUS, GC_COUNT and the free count as one line for progress reports."""
    defs = env.defs
    try:
        status = await env.regs.read("GC_STATUS")
        counts = await env.regs.read("GC_COUNT")
        attempts = await env.regs.read("LEVEL2_ATTEMPTS")
    except Exception as error:  # a diagnostic line must not end the test
        return f"GC_STATUS not readable ({error})"
    states = ("IDLE", "SELECT", "MOVE", "GUARD", "ERASE")
    state = (status & defs["ANF_GC_STATUS_STATE_MASK"]) >> defs["ANF_GC_STATUS_STATE_SHIFT"]
    return (f"GC {states[state] if state < len(states) else state} victim "
            f"{status & defs['ANF_GC_STATUS_VICTIM_MASK']} running {status >> 16 & 1}, "
            f"{counts & 0xFFFF} erased, {counts >> 16} parked, free count {await free_count(env)}, "
            f"{attempts} level-2 attempts, "
            f"die model {env.flash.stats['array_reads']} array reads, {env.flash.stats['data_outs']} data outs, "
            f"{env.flash.stats['programs']} programs, {env.flash.stats['erases']} erases")


async def free_count(env):
    status = await env.regs.read("STATUS")
    return (status & env.defs["ANF_STATUS_FREE_COUNT_MASK"]) >> env.defs["ANF_STATUS_FREE_COUNT_SHIFT"]


async def set_watermarks(env, gc_start=None, gc_stop=None, host_stall=None, gc_reserved=None):
    """Change watermarks with intake disabled for the write, as firmware must."""
    control = await env.regs.read("CTRL")
    await env.regs.write("CTRL", 0)
    if gc_start is not None:
        await env.regs.write("GC_WATERMARK", env.compose("GC_WATERMARK", GC_START=gc_start, GC_STOP=gc_stop))
    if host_stall is not None:
        await env.regs.write("HOST_WATERMARK", env.compose("HOST_WATERMARK", HOST_STALL=host_stall,
                                                           GC_RESERVED=gc_reserved))
    await env.regs.write("CTRL", control)
    env.log.info("watermarks set at cycle %d: GC %s-%s, host stall %s, reserved %s", env.cycle(), gc_start,
                 gc_stop, host_stall, gc_reserved)


async def start_gc(env):
    await set_watermarks(env, gc_start=env.geometry.blocks - 1, gc_stop=env.geometry.blocks)


async def wait_until(env, condition, what, limit_cycles=GC_WAIT_CYCLES, stall_cycles=STALL_CYCLES):
    """Poll an async condition until it holds, logging progress. Fail early when neither the
    command port nor any die has moved for stall_cycles."""
    start = env.cycle()
    next_report = start + REPORT_CYCLES
    progress = env.progress_count()
    moved_at = start
    while not await condition():
        if env.failure:
            raise AssertionError(env.failure)
        if env.cycle() - start > limit_cycles:
            raise AssertionError(f"{what} not reached within {limit_cycles} cycles")
        if env.progress_count() != progress:
            progress = env.progress_count()
            moved_at = env.cycle()
        elif env.cycle() - moved_at > stall_cycles:
            raise AssertionError(f"{what} not reached, and nothing moved for {stall_cycles} cycles "
                                 f"({await gc_status(env)})")
        if env.cycle() >= next_report:
            env.log.info("waiting for %s, %d cycles so far, %s, %s", what, env.cycle() - start, await gc_status(env),
                         env.watch.read_summary())
            next_report += REPORT_CYCLES
        await env.cycles(POLL_CYCLES)
    env.log.info("%s after %d cycles", what, env.cycle() - start)


async def wait_erased(env, block, limit_cycles=GC_WAIT_CYCLES):
    async def erased():
        return await superblock_state(env, block) == FREE and env.watch.erased_blocks().get(block) == \
            set(env.members[block])

    await wait_until(env, erased, f"erase of superblock {block}", limit_cycles)


# Map and valid counts
async def check_map(env, lpns, label, blocks=None, walk_limit=4000):
    """Clean walk, then every mapped PPA holds its LPN's expected content, no PPA is mapped
    twice, and VALID_CNT equals the map population of each superblock (of blocks when given,
    together with every superblock the map points into). Intake is resumed."""
    await clean_walk(env, walk_limit)
    tracked = set(lpns)
    entries = map_entries(env)
    population = collections.Counter()
    owners = {}
    errors = []
    for lpn, ppa in enumerate(entries):
        expected = env.model.expected_content(lpn) if lpn in tracked else None
        if ppa == 0xFFFFFFFF:
            if expected is not None:
                errors.append(f"lpn {lpn} unmapped, expected write id {expected.write_id}")
            continue
        if lpn not in tracked or expected is None:
            errors.append(f"lpn {lpn} mapped to {ppa:#010x}, expected unmapped")
            continue
        if ppa in owners:
            errors.append(f"PPA {ppa:#010x} mapped by LPNs {owners[ppa]} and {lpn}")
        owners[ppa] = lpn
        block, page, plane, slot, die = split_ppa(ppa)
        population[block] += 1
        data = b""
        for index in range(4):
            tag = env.flash.codeword_tag(die, block, page, plane, 4 * slot + index)
            if tag is None or not tag.crc_ok or tag.lpn != lpn or tag.cw_index != index:
                errors.append(f"lpn {lpn}: PPA {ppa:#010x} codeword {index} holds {tag and (tag.lpn, tag.cw_index)}")
                break
            data += tag.user
        else:
            if data != expected.data:
                errors.append(f"lpn {lpn}: PPA {ppa:#010x} does not hold write id {expected.write_id}")
    checked = range(env.geometry.blocks) if blocks is None else sorted(set(blocks) | set(population))
    for block in checked:
        count = await table_entry(env, "VALID_CNT", block) & 0xFFFFFF
        if count != population[block]:
            errors.append(f"superblock {block}: VALID_CNT {count}, map holds {population[block]}")
    for text in errors[:10]:
        env.log.error("%s: %s", label, text)
    assert not errors, f"{label}: {len(errors)} map errors, first: {errors[0]}"
    env.log.info("%s: %d LPNs mapped, population per superblock %s, VALID_CNT matches", label, len(owners),
                 dict(sorted(population.items())))
    await resume_intake(env)
    return population


def expected_victims(env, candidates, population, weight):
    """Candidates in the specified order: lowest valid count plus weighted erase count, then
    lowest number."""
    def score(block):
        return population.get(block, 0) + weight * env.erase_counts.get(block, 0)

    return sorted(candidates, key=lambda block: (score(block), block))


class MediaWatch:
    """Erases and page reads seen on the PHY, and erases that would lose the only copy of an
    LPN's expected content."""

    def __init__(self, env, lpns):
        self.env = env
        self.lpns = lpns
        self.errors = []
        self.erases = []
        self.recorder = OpRecorder(env)
        flash = env.flash
        original = flash.do_erase

        def erase(die, op, now):
            if op.cmds[-1] == onfi.ERASE_END:
                blocks = {block for block, _ in die.erase_queue}
                if len(op.addrs) == 3:
                    blocks.add(env.rows.decode(op.addrs[0] | op.addrs[1] << 8 | op.addrs[2] << 16)[0])
                for block in blocks:
                    self.check_erase(die.number, block, now)
            return original(die, op, now)

        flash.do_erase = erase

    def check_erase(self, die, block, now):
        self.erases.append((now, die, block))
        self.env.log.info("erase of block %d on die %d at cycle %d", block, die, now)
        model = self.env.model
        for lpn in self.lpns:
            updates = model.updates.get(lpn, [])
            waiting = [update for update in updates if update.status is None and not update.lost]
            for update in waiting:
                if update.op == WRITE and self.only_copy(lpn, update.data, die, block):
                    self.errors.append(f"erase of block {block} on die {die} at cycle {now} removes the "
                                       f"uncommitted slot of write id {update.write_id} (lpn {lpn})")
            if waiting:
                continue
            content = model.expected_content(lpn)
            if content is None:
                continue
            copies = [key for key in self.env.flash.find_codewords(lpn, 0)
                      if (key[0], key[1]) != (die, block) and self.env.flash.tags[key].user == content.data[:1024]]
            if not copies:
                self.errors.append(f"erase of block {block} on die {die} at cycle {now} removes the only copy "
                                   f"of lpn {lpn} (write id {content.write_id})")

    def only_copy(self, lpn, data, die, block):
        """True when the erased block holds a copy of the data and no other place does."""
        places = {(key[0], key[1]) for key in self.env.flash.find_codewords(lpn, 0)
                  if self.env.flash.tags[key].user == data[:1024]}
        return places == {(die, block)}

    def erased_blocks(self):
        found = collections.defaultdict(set)
        for _, die, block in self.erases:
            found[block].add(die)
        return found

    def read_summary(self):
        """Page reads per superblock and the page read most often, for progress reports."""
        counts = collections.Counter(entry[1:] for entry in self.page_reads())
        blocks = collections.Counter()
        for (die, block, page, plane), count in counts.items():
            blocks[block] += count
        if not counts:
            return "no page reads"
        (die, block, page, plane), most = counts.most_common(1)[0]
        return (f"page reads per superblock {dict(sorted(blocks.items()))}, die {die} block {block} page {page} "
                f"plane {plane} read {most} times")

    def first_erase(self, after=0):
        return next((entry for entry in self.erases if entry[0] >= after), None)

    def page_reads(self, after=0):
        """(cycle, die, block, page, plane) of every page read since a cycle."""
        found = []
        for kind, die, target, op in self.recorder.ops:
            if kind in ("read", "read_queue") and target is not None and op.start >= after:
                found.append((op.start, die) + tuple(target))
        return found


def finish(env):
    env.errors += env.watch.errors
    env.finish()


async def counter(env, name):
    return await env.regs.read(name)


async def gc_counts(env):
    value = await env.regs.read("GC_COUNT")
    defs = env.defs
    return ((value & defs["ANF_GC_COUNT_ERASED_MASK"]) >> defs["ANF_GC_COUNT_ERASED_SHIFT"],
            (value & defs["ANF_GC_COUNT_PARKED_MASK"]) >> defs["ANF_GC_COUNT_PARKED_SHIFT"])


def damage_codeword(env, key, count, seed):
    """Flip count bits of one stored codeword in every read of its page."""
    rng = np.random.default_rng(seed)
    base = key[4] * onfi.CW_BYTES * 8
    positions = base + rng.choice(onfi.CW_BYTES * 8, count, replace=False)
    env.flash.add_bit_errors(*key[:4], positions)


# GC basics
async def gc_basic(dut, wordlines, kept, thinned):
    """Three restored closed superblocks, thinned by host overwrites and trims: GC serves the
    one flagged for refresh first, then the others in score order with the wear weight deciding,
    moves every live LPN, erases each victim and returns it to the free pool."""
    worn = {0: 100, 2: 200}
    disturb_limit = 6
    groups = []

    def drive(env, restored):
        for block, keep in enumerate(kept):
            group = env.fresh_lpns(block_slots(env, wordlines=wordlines))
            groups.append(group)
            restored.superblock(block, group, set(group[:keep + 2 * thinned]), wordlines=wordlines)

    env = await gc_bring_up(dut, erase_counts=worn, settings={"GC_POLICY": 1, "READ_DISTURB_LIMIT": disturb_limit},
                            drive=drive)
    lpns = [lpn for group in groups for lpn in group]
    env.watch = MediaWatch(env, lpns)
    blocks = [0, 1, 2]

    dut._log.info("overwriting %d and trimming %d live LPNs of each superblock", thinned, thinned)
    updates = []
    for group, keep in zip(groups, kept):
        updates += [await env.write(lpn) for lpn in group[keep:keep + thinned]]
        updates += [await env.trim(lpn) for lpn in group[keep + thinned:keep + 2 * thinned]]
    updates.append(await env.flush())
    await wait_commands(env, updates)
    readback = [await table_entry(env, "ERASE_CNT", block) & 0xFFFF for block in worn]
    assert readback == list(worn.values()), f"ERASE_CNT reads {readback}, written {list(worn.values())}"

    dut._log.info("reading one LPN of superblock %d %d times to flag it for refresh", blocks[2], disturb_limit)
    reads = [await env.read(groups[2][0]) for _ in range(disturb_limit)]
    await wait_commands(env, reads)
    flags = [await table_entry(env, "READ_CNT", block) for block in blocks]
    dut._log.info("READ_CNT entries %s", [hex(value) for value in flags])
    assert [value >> FLAGGED_BIT & 1 for value in flags] == [0, 0, 1], "only the disturbed superblock is flagged"
    assert flags[2] & 0xFFFFFF == disturb_limit, f"READ_CNT {flags[2] & 0xFFFFFF}, {disturb_limit} reads"

    population = await check_map(env, lpns, "before GC")
    states = {block: await superblock_state(env, block) for block in range(env.geometry.blocks)}
    candidates = [block for block, state in states.items() if state == CLOSED]
    assert sorted(candidates) == blocks, f"closed superblocks {candidates}, expected {blocks}"
    order = [blocks[2]] + expected_victims(env, blocks[:2], population, weight=1)
    dut._log.info("scores %s, expected victim order %s (flagged first)",
                  {block: population.get(block, 0) + env.erase_counts.get(block, 0) for block in candidates}, order)
    assert order == [2, 1, 0], "the flag and the wear weight must each decide one choice"

    trigger = env.cycle()
    await start_gc(env)
    for victim in order:
        await wait_erased(env, victim)
    page_reads = env.watch.page_reads(trigger)
    dut._log.info("first GC page read %s", page_reads[0] if page_reads else None)
    assert page_reads and page_reads[0][2] == order[0], f"first GC read is of superblock {page_reads[0][2]}"
    first_erases = {}
    for cycle, die, block in env.watch.erases:
        first_erases.setdefault(block, cycle)
    seen = sorted(first_erases, key=first_erases.get)
    dut._log.info("superblocks in erase order %s", seen)
    assert seen == order, f"victims erased in the order {seen}, expected {order}"

    for victim in order:
        count = await table_entry(env, "ERASE_CNT", victim) & 0xFFFF
        reads_since = await table_entry(env, "READ_CNT", victim)
        expected = env.erase_counts.get(victim, 0) + 1
        dut._log.info("superblock %d: ERASE_CNT %d (expected %d), READ_CNT %#x", victim, count, expected,
                      reads_since)
        assert count == expected, f"superblock {victim}: ERASE_CNT {count}, expected {expected}"
        assert reads_since == 0, f"superblock {victim}: READ_CNT {reads_since:#x} after its erase"
    erased, parked = await gc_counts(env)
    dut._log.info("GC_COUNT: %d erased, %d parked", erased, parked)
    assert (erased, parked) == (len(order), 0), f"GC_COUNT {erased} erased, {parked} parked"
    states = [await superblock_state(env, block) for block in range(env.geometry.blocks)]
    free = await free_count(env)
    dut._log.info("superblock states %s, FREE_COUNT %d", states, free)
    assert free == states.count(FREE), f"FREE_COUNT {free}, {states.count(FREE)} superblocks FREE"

    dut._log.info("reading back every LPN of the three superblocks")
    reads = [await env.read(lpn) for lpn in lpns]
    await wait_commands(env, reads)
    await check_map(env, lpns, "after GC")
    finish(env)


# The written wordlines must hold every live LPN, and more would only repeat the moves
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_basic(dut):
    """GC order and moves over one written wordline per superblock."""
    await gc_basic(dut, wordlines=1, kept=(7, 14, 10), thinned=3)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_basic_long(dut):
    """GC order and moves over three written wordlines per superblock."""
    await gc_basic(dut, wordlines=3, kept=(22, 40, 30), thinned=8)


# Compare-and-swap lost to the host
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_cas_loses(dut):
    """Host writes and trims of moved LPNs respond while the GC program of their copies is held
    busy, so each move's compare-and-swap must be dropped and the host update must stay."""
    host_rows = {0: PAIR, 1: PAIR}
    rows = {block: host_rows.get(block, (2, 3)) for block in range(16)}
    # Three wordlines fill the held GC program and two more, which is all the test needs
    wordlines = 3
    victim_lpns = []

    def drive(env, restored):
        victim_lpns.extend(env.fresh_lpns(block_slots(env, wordlines=wordlines)))
        restored.superblock(0, victim_lpns, set(victim_lpns), wordlines=wordlines)

    env = await gc_bring_up(dut, rows=rows, drive=drive)
    filler = env.fresh_lpns(SLOTS_PER_DIE_WORDLINE)
    env.watch = MediaWatch(env, victim_lpns + filler)

    dut._log.info("writing one die wordline to the host superblock, so that GC takes one on dies 2 and 3")
    await write_and_flush(env, filler)
    victim = 0
    host_block = place_of(env, filler[0])[1]
    assert host_block == 1, f"host superblock {host_block}, expected 1"

    # Hold the first GC program busy, so its moves commit long after the host updates
    extra = 80_000
    held = []

    def first_gc_program(die, pages):
        if held or pages[0][1] in (victim, host_block):
            return False
        held.append(die)
        return True

    delayed = delay_programs(env, first_gc_program, extra)
    programs = []
    for phy in env.phys:
        phy.listeners.append(lambda op: programs.append(op) if op.cmds[-1] == onfi.PROGRAM_END else None)

    trigger = env.cycle()
    await start_gc(env)

    async def held_program():
        return bool(delayed)

    await wait_until(env, held_program, "first GC program")
    die, gc_block, at = delayed[0]
    confirm = next(op for op in programs if env.geometry.die_number(op.channel, op.ce) == die and op.end == at)
    released = at + env.flash.timing.t_prog + extra
    moved = sorted({tag.lpn for key, tag in env.flash.tags.items()
                    if key[0] == die and key[1] == gc_block and tag.crc_ok and tag.lpn in set(victim_lpns)})
    dut._log.info("GC program on die %d superblock %d confirmed at %d, held busy until about %d, %d LPNs moved",
                  die, gc_block, at, released, len(moved))
    assert len(moved) >= 2, f"{len(moved)} victim LPNs in the held GC program"
    assert confirm.start > trigger

    updates = []
    for index, lpn in enumerate(moved):
        updates.append(await (env.write(lpn) if index % 2 == 0 else env.trim(lpn)))
    updates.append(await env.flush())
    await wait_commands(env, updates)
    lost = {"write": 0, "trim": 0}
    for command in updates[:-1]:
        if command.accept_cycle > at and command.response_cycle < released:
            lost["write" if command.op == WRITE else "trim"] += 1
    dut._log.info("host updates that responded while the GC copy was still programming: %s", lost)
    assert lost["trim"] > 0, "no trim responded before the held GC program finished"
    assert lost["write"] > 0, "no host write responded before the held GC program finished"

    await wait_erased(env, victim)
    reads = [await env.read(lpn) for lpn in victim_lpns + filler]
    await wait_commands(env, reads)
    for read, lpn in zip(reads, victim_lpns + filler):
        expected = env.model.expected_content(lpn)
        assert read.read_data == (bytes(refmodel.PAGE) if expected is None else expected.data), \
            f"{read.name()} did not return the host's content"
    await check_map(env, victim_lpns + filler, "after GC")
    finish(env)


# Victim selection with commits held on map misses
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_victim_pending_commits(dut):
    """The commits of the last die wordline of a superblock wait on map misses while the rest
    of it is trimmed: the superblock must not be erased before they commit, and no write is lost."""
    env = await gc_bring_up(dut)
    size = block_slots(env)
    lpns = list(range(size))
    body, tail = lpns[:-SLOTS_PER_DIE_WORDLINE], lpns[-SLOTS_PER_DIE_WORDLINE:]
    env.watch = MediaWatch(env, lpns)

    dut._log.info("writing %d LPNs, all of superblock 0 but its last wordline", len(body))
    await write_and_flush(env, body)

    dut._log.info("holding map reads, then writing the last wordline to LPNs on lines not in the cache")
    map_reads = env.map_ram.reads
    env.map_ram.read_if.ar_channel.pause = True
    writes = [await env.write(lpn) for lpn in tail]
    flush = await env.flush()
    trims = [await env.trim(lpn) for lpn in body]
    await wait_commands(env, trims, 300_000)

    async def closed():
        return await superblock_state(env, 0) == CLOSED

    await wait_until(env, closed, "superblock 0 closed")

    async def programmed():
        return all((die, 0, onfi.LEVELS * (env.geometry.wordlines - 1) + 2, 1) in env.flash.pages
                   for die in env.members[0] if die != parity_die(env, 0, onfi.LEVELS * (env.geometry.wordlines - 1)))

    await wait_until(env, programmed, "last wordline programmed")
    await start_gc(env)
    await env.cycles(80_000)
    waiting = [command for command in writes if command.status is None]
    dut._log.info("%d of %d writes still wait on their commits, %d erases of superblock 0, %d map reads",
                  len(waiting), len(writes), len(env.watch.erased_blocks().get(0, ())), env.map_ram.reads - map_reads)
    assert waiting, "the writes of the last wordline committed with map reads held, so no commit waited"
    assert not env.watch.erased_blocks().get(0), "superblock 0 was erased with commits outstanding"

    dut._log.info("releasing map reads")
    env.map_ram.read_if.ar_channel.pause = False
    await wait_commands(env, writes + [flush])
    await wait_erased(env, 0)
    reads = [await env.read(lpn) for lpn in lpns]
    await wait_commands(env, reads)
    await check_map(env, lpns, "after GC")
    finish(env)


# Even number of data members
async def even_members(dut, good, live_share, wordlines=None):
    lpns = []

    def drive(env, restored):
        lpns.extend(env.fresh_lpns(block_slots(env, wordlines=wordlines)))
        restored.superblock(0, lpns, set(lpns[::int(1 / live_share)]), wordlines=wordlines)

    env = await gc_bring_up(dut, good=good, drive=drive)
    env.watch = MediaWatch(env, lpns)
    data_members = len(good) - 1
    dut._log.info("%d data members per stripe", data_members)
    assert data_members % 2 == 0
    victim = 0
    live = lpns[::int(1 / live_share)]
    await check_map(env, lpns, "before GC")
    counters = [name for name in ("LEVEL2_ATTEMPTS", "LEVEL2_SUCCESSES", "REBUILD_ATTEMPTS", "REBUILD_SUCCESSES")
                if f"ANF_REG_{name}" in env.defs]
    before = {name: await counter(env, name) for name in counters}

    trigger = env.cycle()
    await start_gc(env)

    # Check the parity pages even when the erase never comes
    unfinished = None
    try:
        await wait_erased(env, victim, 2_000_000)
    except AssertionError as error:
        unfinished = error
    reads = [entry for entry in env.watch.page_reads(trigger) if entry[2] == victim]
    parity_reads = [entry for entry in reads if entry[1] == parity_die(env, victim, entry[3])]
    dut._log.info("GC page reads of the victim: %d, of parity pages: %d", len(reads), len(parity_reads))
    assert reads, "GC read no page of the victim"
    assert not parity_reads, f"GC read parity pages, first {parity_reads[:3]}"
    if unfinished is not None:
        raise unfinished
    after = {name: await counter(env, name) for name in counters}
    dut._log.info("recovery counters before %s, after %s", before, after)
    assert after == before, f"recovery ran during GC: {before} -> {after}"

    reads = [await env.read(lpn) for lpn in live]
    await wait_commands(env, reads)
    await check_map(env, lpns, "after GC")
    finish(env)


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_even_members(dut):
    """GC of a superblock of three dies, two data members per stripe: no parity page is read
    and no codeword goes to recovery."""
    # Three written wordlines put the parity on each member once
    await even_members(dut, good=(0, 1, 2), live_share=0.2, wordlines=3)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_gc_even_members_full(dut):
    """The same with one bad die, six data members per stripe."""
    await even_members(dut, good=(0, 1, 2, 3, 4, 5, 7), live_share=0.1)


# Erase guard with reads behind stalled writes
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_epoch_cam_wait(dut):
    """Reads wait behind writes of their LPN while the host stream waits at the host-stall
    watermark for a victim erase: the erase must not wait for those reads."""
    filled = []
    wordlines = 2

    def drive(env, restored):
        filled.extend(env.fresh_lpns(block_slots(env, wordlines=wordlines)))
        restored.superblock(0, filled, set(), wordlines=wordlines)

    env = await gc_bring_up(dut, drive=drive)
    free = await free_count(env)
    await set_watermarks(env, host_stall=free, gc_reserved=1)
    stalled = env.fresh_lpns(SLOTS_PER_DIE_WORDLINE)
    env.watch = MediaWatch(env, filled + stalled)
    dut._log.info("superblock 0 restored without live slots, FREE_COUNT %d and the host stall at %d", free, free)

    dut._log.info("writes to %d fresh LPNs, each followed by two reads of it", len(stalled))
    writes = []
    reads = []
    for lpn in stalled:
        writes.append(await env.write(lpn))
        reads += [await env.read(lpn), await env.read(lpn)]
    reads += [await env.read(lpn) for lpn in filled[:8]]
    await env.cycles(30_000)
    assert not any(command.done.is_set() for command in writes), "host writes did not wait for a superblock"

    trigger = env.cycle()
    await start_gc(env)
    await wait_commands(env, writes + reads, 1_500_000)
    erase = env.watch.first_erase(trigger)
    first_response = min(command.response_cycle for command in writes)
    dut._log.info("erase of superblock 0 at %s, first stalled write responded at %d", erase, first_response)
    assert erase is not None and erase[2] == 0 and erase[0] < first_response
    await check_map(env, filled + stalled, "after GC")
    finish(env)


# Victim with a live slot that no step can decode
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_undecodable_victim(dut):
    """A live slot of the victim fails every recovery step: the victim is parked and not erased,
    and a trim of that LPN makes it a candidate again."""
    lpns = []

    # Two written wordlines hold every live slot, and GC reads the whole written part
    wordlines = 2

    def drive(env, restored):
        lpns.extend(env.fresh_lpns(block_slots(env, wordlines=wordlines)))
        restored.superblock(0, lpns, set(lpns[:12] + lpns[30:31]), wordlines=wordlines)

    env = await gc_bring_up(dut, drive=drive)
    env.watch = MediaWatch(env, lpns)

    broken = lpns[30]
    die, block, page, plane, slot = place_of(env, broken)
    parity = parity_die(env, block, page)
    dut._log.info("damaging codeword 0 of lpn %d at die %d block %d page %d plane %d slot %d and the parity "
                  "codeword of die %d at the same position", broken, die, block, page, plane, slot, parity)
    damage_codeword(env, (die, block, page, plane, 4 * slot), DAMAGED_BITS, 1)
    damage_codeword(env, (parity, block, page, plane, 4 * slot), DAMAGED_BITS, 2)
    env.model.declare_uncorrectable(broken, 0)
    live = lpns[:12] + [broken]
    await check_map(env, lpns, "before GC")
    await start_gc(env)

    async def parked():
        return await table_entry(env, "READ_CNT", block) >> PARKED_BIT & 1

    await wait_until(env, parked, f"superblock {block} parked")
    await env.cycles(60_000)
    state = await superblock_state(env, block)
    valid = await table_entry(env, "VALID_CNT", block) & 0xFFFFFF
    erased, parked_count = await gc_counts(env)
    dut._log.info("parked superblock %d: state %d, VALID_CNT %d, GC_COUNT %d erased, %d parked", block, state,
                  valid, erased, parked_count)
    assert not env.watch.erased_blocks().get(block), "the parked victim was erased"
    assert state == CLOSED and valid == 1, f"state {state}, VALID_CNT {valid}, expected CLOSED with 1"
    assert (erased, parked_count) == (0, 1), f"GC_COUNT {erased} erased, {parked_count} parked"

    reads = [await env.read(lpn) for lpn in live]
    await wait_commands(env, reads)
    assert reads[-1].status == UNCORRECTABLE

    dut._log.info("trimming lpn %d, which brings the valid count to zero", broken)
    trim = await env.trim(broken)
    await wait_commands(env, [trim])
    env.model.lost_codewords.discard((broken, 0))
    await wait_erased(env, block)
    entry = await table_entry(env, "READ_CNT", block)
    erased, parked_count = await gc_counts(env)
    dut._log.info("READ_CNT after the erase %#x, GC_COUNT %d erased, %d parked", entry, erased, parked_count)
    assert entry == 0, f"READ_CNT {entry:#x} after the erase, expected zero"
    assert (erased, parked_count) == (1, 1), f"GC_COUNT {erased} erased, {parked_count} parked"
    reads = [await env.read(lpn) for lpn in live]
    await wait_commands(env, reads)
    await check_map(env, lpns, "after GC")
    finish(env)


# Erase suspend budget
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_erase_suspend_budget(dut):
    """Reads keep arriving during a victim erase: the erase is suspended exactly SUSPEND_BUDGET
    times, no sooner than RESUME_WINDOW apart, and reads after that wait for the erase."""
    budget = 2
    window = 3000
    timing = die_model.DieTiming.short()
    timing.t_bers = 40_000
    filled = []
    readable = []

    def drive(env, restored):
        filled.extend(env.fresh_lpns(block_slots(env)))
        readable.extend(env.fresh_lpns(block_slots(env)))
        restored.superblock(0, filled, set())
        restored.superblock(1, readable, set(readable))

    env = await gc_bring_up(dut, timing=timing, settings={"SUSPEND_BUDGET": budget, "RESUME_WINDOW": window},
                            drive=drive)
    env.watch = MediaWatch(env, filled + readable)
    by_die = collections.defaultdict(list)
    for lpn in readable:
        by_die[place_of(env, lpn)[0]].append(lpn)
    dut._log.info("readable LPNs per die: %s", {die: len(group) for die, group in by_die.items()})

    reads = []

    async def reader(die):
        index = 0
        while not done[die]:
            waiting = [read for read in reads if read.lpn in by_die[die] and not read.done.is_set()]
            if len(waiting) < 2:
                reads.append(await env.read(by_die[die][index % len(by_die[die])]))
                index += 1
            await env.cycles(400)

    done = {die: False for die in by_die}
    ops = env.watch.recorder.ops
    started = set()

    async def watch_erases():
        while len(started) < len(by_die):
            for kind, die, target, op in list(ops):
                if kind == "erase" and op.cmds[-1] == onfi.ERASE_END and die in by_die and die not in started:
                    started.add(die)
                    cocotb.start_soon(reader(die))
            await env.cycles(200)

    cocotb.start_soon(watch_erases())

    # Stop GC after the empty victim, so the full superblock stays readable
    free = await free_count(env)
    await set_watermarks(env, gc_start=free, gc_stop=free + 1)

    async def erase_finished():
        finished = True
        for die in by_die:
            erase = next((op for kind, number, _, op in ops if kind == "erase" and number == die
                          and op.cmds[-1] == onfi.ERASE_END), None)
            status = erase and next((op for kind, number, _, op in ops if kind == "status" and number == die
                                     and op.start > erase.end), None)
            done[die] = status is not None
            finished = finished and done[die]
        return finished

    await wait_until(env, erase_finished, "both erases finished")
    await wait_commands(env, reads)

    errors = []
    for die in by_die:
        timeline = [(kind, op) for kind, number, _, op in ops if number == die]
        erases = [op for kind, op in timeline if kind == "erase"]
        position = next(index for index, op in enumerate(erases) if op.cmds[-1] == onfi.ERASE_END)
        erase = erases[position]
        first_60 = erases[position - 1] if position and erases[position - 1].cmds[-1] == onfi.ERASE_MULTI else erase
        finished = next(op for kind, op in timeline if kind == "status" and op.start > erase.end)
        during = [(kind, op) for kind, op in timeline if erase.end < op.start < finished.start]
        suspends = [op for kind, op in during if kind == "suspend"]
        resumes = [op for kind, op in during if kind == "resume"]
        page_reads = [op for kind, op in during if kind in ("read", "read_queue")]
        late = [read for read in reads if read.lpn in by_die[die]
                and read.accept_cycle < finished.start < read.response_cycle]
        dut._log.info("die %d: erase %d-%d, %d suspends, %d resumes, %d page reads inside, %d reads waited "
                      "for the end of the erase", die, erase.end, finished.start, len(suspends), len(resumes),
                      len(page_reads), len(late))
        if len(suspends) != budget:
            errors.append(f"die {die}: {len(suspends)} suspends of the erase, budget {budget}")
        previous = first_60.start
        for suspend, resume in zip(suspends, resumes + [None]):
            if suspend.start - previous < window:
                errors.append(f"die {die}: suspend at {suspend.start}, {suspend.start - previous} cycles after "
                              f"the last start or resume")
            previous = resume.end if resume else previous
        if resumes:
            after = [op for op in page_reads if op.start > resumes[-1].end]
            if after:
                errors.append(f"die {die}: page read at {after[0].start} after the budget was spent")
        if not late:
            errors.append(f"die {die}: no read waited for the end of the erase")
    for text in errors:
        dut._log.error("%s", text)
    assert not errors, errors[0]
    finish(env)


# Read wait at a die
class ReadWaitProbe:
    """Per read: arrival in anf_dsched, start of the page read that served it and its last DOUT."""

    def __init__(self, env):
        self.env = env
        self.arrivals = collections.defaultdict(collections.deque)
        self.reads = []
        self.array_reads = collections.defaultdict(list)
        self.last_array = {}
        self.current = {}
        self.programs = collections.defaultdict(list)
        self.queued_plane = {}
        for phy in env.phys:
            phy.listeners.append(self.on_op)
            phy.codeword_listeners.append(self.on_codeword)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.env.dut
        while True:
            await ValueChange(dut.dsched_read_seq)
            if int(dut.dsched_read_seq.value) == 0:
                continue
            ppa = int(dut.dsched_read_ppa.value)
            block, page, plane, slot, die = split_ppa(ppa)
            record = {"arrival": int(dut.dsched_read_cycle.value), "class": int(dut.dsched_read_class.value),
                      "die": die, "key": (block, page, plane, slot), "start": None, "end": None}
            self.reads.append(record)
            self.arrivals[(die, block, page, plane, slot)].append(record)

    def on_op(self, op):
        env = self.env
        die = env.geometry.die_number(op.channel, op.ce)
        if self.continues(op):
            return
        self.settle(op.channel, op.ce)
        closing = op.cmds[-1]
        target = env.rows.decode(op.row()) if op.row() is not None else None
        if closing == onfi.READ_MULTI and target is not None:
            self.queued_plane[die] = (op.start, target)
        elif closing == onfi.READ_END and target is not None:
            start = op.start
            pages = {target}
            queued = self.queued_plane.pop(die, None)
            if queued is not None:
                start = queued[0]
                pages.add(queued[1])
            self.array_reads[die].append((start, pages))
            self.last_array[die] = pages
        elif closing == onfi.CACHE_SEQ and die in self.last_array:
            pages = {(block, page + 1, plane) for block, page, plane in self.last_array[die]}
            self.array_reads[die].append((op.start, pages))
            self.last_array[die] = pages
        elif closing == onfi.COLUMN_END and target is not None:
            self.current[(op.channel, op.ce)] = {"die": die, "target": target, "start": op.start,
                                                 "column": op.column(), "slot": op.column() // onfi.SLOT_BYTES,
                                                 "codewords": []}
        elif onfi.PROGRAM in op.cmds:
            self.programs[die].append((op.start, op.end))

    def continues(self, op):
        """A column change that resumes a data out stopped between its codewords for another
        die's suspend, which the data out keeps as its own."""
        data_out = self.current.get((op.channel, op.ce))
        if op.cmds[-1] != onfi.COLUMN_END or op.row() is None or data_out is None:
            return False
        done = len(data_out["codewords"])
        return (done % CODEWORDS_PER_SLOT != 0 and self.env.rows.decode(op.row()) == data_out["target"]
                and op.column() == data_out["column"] + done * onfi.CW_BYTES)

    def on_codeword(self, channel, ce, start, end, between):
        data_out = self.current.get((channel, ce))
        if data_out is not None:
            data_out["codewords"].append((start, end))

    def settle(self, channel, ce):
        """Match the slots of the last data out of a chip enable to the oldest read of each. Slots
        of one page may stream in one data out, and a data out of one codeword is a recovery
        read, which enters anf_dsched on another port."""
        data_out = self.current.pop((channel, ce), None)
        if data_out is None or len(data_out["codewords"]) % CODEWORDS_PER_SLOT:
            return
        block, page, plane = data_out["target"]
        die = data_out["die"]
        codewords = data_out["codewords"]
        for index in range(len(codewords) // CODEWORDS_PER_SLOT):
            first = codewords[CODEWORDS_PER_SLOT * index][0]
            queue = self.arrivals.get((die, block, page, plane, data_out["slot"] + index))
            if not queue or queue[0]["arrival"] > first:
                continue
            record = queue.popleft()
            record["start"] = max((start for start, pages in self.array_reads[die]
                                   if start <= data_out["start"] and (block, page, plane) in pages), default=None)
            record["end"] = codewords[CODEWORDS_PER_SLOT * index + CODEWORDS_PER_SLOT - 1][1]

    def during_data_in(self, record):
        return any(start <= record["arrival"] <= end for start, end in self.programs[record["die"]])

    def waits(self, suspend_latency, window):
        """(wait, bound, record) for every host read, by the definition of the read-wait figure."""
        for channel, ce in list(self.current):
            self.settle(channel, ce)
        served = [record for record in self.reads if record["start"] is not None and record["end"] is not None]
        by_die = collections.defaultdict(list)
        for record in served:
            by_die[record["die"]].append(record)
        results = []
        for record in served:
            if record["class"] != RC_HOST:
                continue
            others = [other["end"] - other["start"] for other in by_die[record["die"]]
                      if other is not record and record["arrival"] < other["start"] < record["start"]]
            longest = max(others, default=0)
            wait = max(0, record["start"] - record["arrival"]) - (sum(others) - longest)
            results.append((wait, suspend_latency + window + longest, record))
        return results


def resume_window_minimum(env):
    """Minimum of RESUME_WINDOW by the terms of the interface specification."""
    timing = env.onfi_timing()
    data_out = CODEWORDS_PER_SLOT * onfi.FRAME_CYCLES + onfi.FRAME_CYCLES + 7 + timing["t_ccs"] + timing["t_rhw"]
    short = 29 + timing["t_whr"] + timing["t_rhw"] + 7 * timing["t_wb"] + 8 * timing["t_feat"]
    return (96 * onfi.FRAME_CYCLES + 6 * (8 + timing["t_adl"] + timing["t_wb"]) + 3 * data_out + 8 * data_out
            + (env.geometry.ces - 1) * short)


async def read_wait(dut, commands, restored_blocks):
    pool = []

    def drive(env, restored):
        for block in range(restored_blocks):
            lpns = env.fresh_lpns(block_slots(env))
            restored.superblock(block, lpns, set(lpns))
            pool.extend(lpns)

    env = await gc_bring_up(dut, good=range(8), settings={"SUSPEND_BUDGET": 255,
                                                          "RESUME_WINDOW": resume_window_minimum}, drive=drive)
    window = resume_window_minimum(env)
    env.watch = MediaWatch(env, pool)
    probe = ReadWaitProbe(env)
    await start_gc(env)
    issued = []
    in_flight_limit = 48
    writes = 0
    for index in range(commands):
        while sum(1 for command in issued[-2 * in_flight_limit:] if not command.done.is_set()) >= in_flight_limit:
            if env.failure:
                raise AssertionError(env.failure)
            await env.cycles(200)
        lpn = pool[int(env.rng.integers(len(pool)))]
        if env.rng.random() < 0.7:
            issued.append(await env.read(lpn))
        else:
            issued.append(await env.write(lpn))
            writes += 1
        if index % 100 == 99:
            dut._log.info("%d commands issued (%d writes), %d responded, %d erases so far", index + 1, writes,
                          env.frontend.responses, len(env.watch.erases))
    issued.append(await env.flush())

    # Report the figure of the reads that were served even when the run does not finish
    unfinished = None
    try:
        await wait_commands(env, issued, 1_000_000)
    except AssertionError as error:
        unfinished = error
    results = probe.waits(env.flash.timing.t_susp, window)
    gc_reads = [record for record in probe.reads if record["class"] == RC_GC]
    during = [record for _, _, record in results if probe.during_data_in(record)]
    worst = max(results, key=lambda item: item[0] - item[1], default=(0, 0, None))
    slowest = max(results, key=lambda item: item[0], default=(0, 0, None))
    over = [item for item in results if item[0] > item[1]]
    reads = sum(1 for command in issued if command.op == READ)
    dut._log.info("%d reads and %d writes, %d host reads measured at their die, %d during program data in, "
                  "%d GC reads, %d erases", reads, writes, len(results), len(during), len(gc_reads),
                  len(env.watch.erases))
    dut._log.info("read wait: longest %d cycles (bound %d), closest to its bound %d cycles against %d, "
                  "suspend latency %d, RESUME_WINDOW %d", slowest[0], slowest[1], worst[0], worst[1],
                  env.flash.timing.t_susp, window)
    unmatched = [record for record in probe.reads if record["class"] == RC_HOST and record["end"] is None]
    for record in unmatched[:4]:
        dut._log.info("read not matched to a data out: %s", record)
    if unfinished is not None:
        raise unfinished
    finish(env)
    assert reads == len(results), f"{reads} reads, {len(results)} matched to their die"
    assert gc_reads, "GC was not active during the run"
    assert during, "no read arrived during program data in"
    assert not over, f"{len(over)} reads over their bound, worst {worst[0]} against {worst[1]} at {worst[2]}"


@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_read_wait(dut):
    """Saturating 70/30 mix with GC active: every read's wait at its die within its bound."""
    await read_wait(dut, commands=300, restored_blocks=1)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_read_wait_long(dut):
    """The same over a longer run with more LPNs."""
    await read_wait(dut, commands=3000, restored_blocks=2)
