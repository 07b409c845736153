"""Helpers of the NAND, review and map top-level tests"""

import functools
import struct

import numpy as np

from dv.env import codeword, onfi
from dv.env.env import MAP_BASE, AnfEnv

PAD_LPN = 0xFFFFFFFF
SLOTS_PER_DIE_WORDLINE = 24
PHY_RX_LATENCY = 4
MAP_FATAL_EVENT = 6
DIE_TIMEOUT_EVENT = 3


@functools.lru_cache(maxsize=1)
def shared_build():
    """Build anf_tb once per pytest process, whichever test file asks first."""
    import anf_sim

    return anf_sim.build("anf_tb", anf_sim.rtl_sources() + anf_sim.testbench_sources(), "top")


async def bring_up(dut, before_intake=None, **options):
    """Reset, program the registers, optionally write tables, then enable intake."""
    env = AnfEnv(dut, **options)
    await env.start()
    await env.reset_dut(8)
    await env.wait_ready()
    if before_intake is not None:
        await before_intake(env)
    await env.configure()
    return env


async def write_and_flush(env, lpns):
    commands = [await env.write(lpn) for lpn in lpns]
    commands.append(await env.flush())
    await env.wait_done(commands)
    return commands


def slot_of(env, lpn, members=None):
    """(die, block, page, plane, slot) holding codeword 0 of the LPN's latest write.

    A parity codeword of an odd number of data members carries a tag that looks
    valid, so with the stripe members given the parity die of each wordline is
    left out."""
    keys = env.flash.find_codewords(lpn, 0)
    if members:
        keys = [key for key in keys if key[0] != members[key[2] // onfi.LEVELS % len(members)]]
    if not keys:
        return None
    best = max(keys, key=lambda key: env.flash.tags[key].sequence)
    die, block, page, plane, position = best
    return die, block, page, plane, position // 4


def located(env, lpn, members=None):
    """slot_of for an LPN that must be on the media."""
    place = slot_of(env, lpn, members)
    assert place is not None, f"lpn {lpn} has no codeword on the media"
    return place


def ppa_of(die, block, page, plane, slot):
    return block << 20 | page << 9 | plane << 8 | slot << 6 | die


def split_ppa(ppa):
    return ppa >> 20, ppa >> 9 & 0x7FF, ppa >> 8 & 1, ppa >> 6 & 3, ppa & 0x3F


def map_entries(env, count=None):
    """Every PPA of the DRAM map, LPN by LPN."""
    count = env.capacity if count is None else count
    raw = env.map_ram.read(MAP_BASE, 4 * count)
    return list(struct.unpack(f"<{count}I", raw))


async def clean_walk(env, limit=4000):
    """Stop intake, write the dirty map lines back and wait for the walk to end."""
    defs = env.defs
    await env.regs.write("CTRL", 0)
    await env.regs.write("COMMAND", defs["ANF_COMMAND_MAP_CLEAN_MASK"])
    for _ in range(limit):
        if not await env.regs.read("STATUS") & defs["ANF_STATUS_CLEAN_BUSY_MASK"]:
            return
    raise AssertionError("STATUS.CLEAN_BUSY stayed high")


async def resume_intake(env):
    control = env.defs["ANF_CTRL_INTAKE_ENABLE_MASK"] | env.defs["ANF_CTRL_SUSPEND_ENABLE_MASK"]
    await env.regs.write("CTRL", control)


def report(env, errors):
    """Log every error, fail on the first one, and end the run."""
    for text in errors:
        env.log.error("%s", text)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
    env.finish()


async def event_count(env, index):
    return await env.regs.read(env.regs.element("EVENT_COUNT", index))


def padding_slots(env):
    """Slots whose four codewords carry the padding LPN with a valid tag."""
    found = {}
    for (die, block, page, plane, position), tag in env.flash.tags.items():
        if tag.crc_ok and tag.lpn == PAD_LPN:
            found.setdefault((die, block, page, plane, position // 4), []).append(tag)
    return found


def stripe_members(env, bad_mask=0):
    return [die for die in range(env.geometry.dies) if not bad_mask >> die & 1]


def expected_place(env, index, members, wordline_base=0):
    """Where the index-th host slot of a fresh superblock goes: wordline by wordline,
    die by die over the data members, then in data-in order inside the die wordline."""
    data_members = len(members) - 1
    per_wordline = data_members * SLOTS_PER_DIE_WORDLINE
    wordline = wordline_base + index // per_wordline
    parity = members[wordline % len(members)]
    data_dies = [die for die in members if die != parity]
    die = data_dies[(index % per_wordline) // SLOTS_PER_DIE_WORDLINE]
    position = index % SLOTS_PER_DIE_WORDLINE
    level, plane, slot = position // 8, position // 4 % 2, position % 4
    return die, onfi.LEVELS * wordline + level, plane, slot, parity


def parity_mismatches(env, block, wordline, members):
    """Positions of a stripe where the parity page is not the XOR of the data members'
    de-randomized information. Returns (checked, mismatches)."""
    parity = members[wordline % len(members)]
    data_dies = [die for die in members if die != parity]
    checked = 0
    mismatches = []
    for level in range(onfi.LEVELS):
        page = onfi.LEVELS * wordline + level
        for plane in range(env.geometry.planes):
            stored_parity = env.flash.pages.get((parity, block, page, plane))
            if stored_parity is None:
                mismatches.append((parity, page, plane, "parity page not programmed"))
                continue
            for position in range(onfi.CW_PER_PAGE):
                start = position * onfi.CW_BYTES
                total = np.zeros(codeword.INFO_BYTES, dtype=np.uint8)
                for die in data_dies:
                    stored = env.flash.pages.get((die, block, page, plane))
                    if stored is None:
                        continue
                    info = codeword.derandomize(stored[start:start + codeword.INFO_BYTES],
                                                codeword.seed(die, block, page, plane, position))
                    total ^= np.frombuffer(info, dtype=np.uint8)
                own = codeword.derandomize(stored_parity[start:start + codeword.INFO_BYTES],
                                           codeword.seed(parity, block, page, plane, position))
                checked += 1
                if own != total.tobytes():
                    mismatches.append((parity, page, plane, position))
    return checked, mismatches


class OpRecorder:
    """Keeps the die operations of every channel with their kind, die and row."""

    def __init__(self, env):
        self.env = env
        self.ops = []
        for phy in env.phys:
            phy.listeners.append(self.record)

    def record(self, op):
        geometry = self.env.geometry
        die = geometry.die_number(op.channel, op.ce)
        kind = classify(op, self.env.vendor)
        target = None
        row = op.row() if kind in ("read", "read_queue", "program", "data_out") else None
        if kind == "erase" and len(op.addrs) == 3:
            row = op.addrs[0] | op.addrs[1] << 8 | op.addrs[2] << 16
        if row is not None:
            target = self.env.rows.decode(row)
        self.ops.append((kind, die, target, op))

    def of_kind(self, *kinds):
        return [entry for entry in self.ops if entry[0] in kinds]

    def clear(self):
        self.ops = []


def classify(op, vendor):
    if op.status_op:
        return "status"
    cmds = op.cmds
    closing = cmds[-1]
    if closing in (onfi.RESET, onfi.RESET_SYNC, onfi.RESET_LUN):
        return "reset"
    if cmds[0] in (onfi.SET_FEATURES, onfi.GET_FEATURES):
        return "feature"
    if closing == onfi.READ_MULTI:
        return "read_queue"
    if closing == onfi.READ_END:
        return "read"
    if closing in (onfi.CACHE_SEQ, onfi.CACHE_END):
        return "cache_read"
    if closing == onfi.COLUMN_END:
        return "data_out"
    if onfi.PROGRAM in cmds:
        return "program"
    if closing in (onfi.ERASE_MULTI, onfi.ERASE_END):
        return "erase"
    if closing in (vendor.prog_suspend, vendor.erase_suspend):
        return "suspend"
    if closing in (vendor.prog_resume, vendor.erase_resume):
        return "resume"
    return "other"


def delay_programs(env, predicate, extra_cycles):
    """Hold ready/busy low for extra_cycles longer on every program commit that the
    predicate picks. The die model has no per-program time, so its commit is wrapped."""
    flash = env.flash
    original = flash.commit_program
    delayed = []

    def commit(die, op, now):
        keys = list(die.pending_program.values())
        actions = original(die, op, now)
        pages = [(die.number, block, page) for block, page, _ in keys]
        if predicate(die.number, pages):
            for action in actions:
                action.cycles += extra_cycles
            if die.inflight is not None:
                die.inflight.end += extra_cycles
            delayed.append((die.number, pages[0][1], now))
        return actions

    flash.commit_program = commit
    return delayed


def on_program(env, die, action):
    """Call action once, in the cycle the die model takes the first program of the die."""
    taken = []

    def listener(op):
        if taken or classify(op, env.vendor) != "program":
            return
        if env.geometry.die_number(op.channel, op.ce) == die:
            taken.append(env.cycle())
            action()

    for phy in env.phys:
        phy.listeners.append(listener)
    return taken
