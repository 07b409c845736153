"""GC reads through the recovery ladder on anf_top_ci"""

import cocotb

from dv.env.refmodel import UNCORRECTABLE
from gc_tests import (CLOSED, DAMAGED_BITS, PARKED_BIT, MediaWatch, block_slots, check_map, damage_codeword, finish,
                      gc_bring_up, gc_counts, parity_die, place_of, start_gc, superblock_state, table_entry,
                      wait_commands, wait_erased, wait_until)
from recovery_tests import UNCORRECTABLE_EVENT
from top_helpers import event_count

COUNTERS = ("LEVEL2_ATTEMPTS", "SWEEP_ATTEMPTS", "SOFT_ATTEMPTS", "REBUILD_ATTEMPTS", "REBUILD_SUCCESSES")


async def restore_victim(dut):
    """One closed superblock with 13 live slots, the last of them in the second die wordline."""
    lpns = []

    # Two written wordlines hold every live slot, and GC reads the whole written part
    wordlines = 2

    def drive(env, restored):
        lpns.extend(env.fresh_lpns(block_slots(env, wordlines=wordlines)))
        restored.superblock(0, lpns, set(lpns[:12] + lpns[30:31]), wordlines=wordlines)

    env = await gc_bring_up(dut, drive=drive)
    env.watch = MediaWatch(env, lpns)
    return env, lpns, lpns[30]


async def counters(env):
    values = {name: await env.regs.read(name) for name in COUNTERS}
    values["UNCORRECTABLE"] = await event_count(env, UNCORRECTABLE_EVENT)
    return values


def changes(before, after):
    return {name: after[name] - before[name] for name in before}


# Codeword that fails only its CRC
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_crc_only_codeword(dut):
    """A live slot of the victim holds a codeword that decodes cleanly and fails only its CRC. The
    stripe rebuild recovers it for GC, which moves the slot with its data and erases the victim."""
    env, lpns, target = await restore_victim(dut)
    die, block, page, plane, slot = place_of(env, target)
    dut._log.info("corrupting codeword 0 of lpn %d at die %d block %d page %d plane %d slot %d", target, die, block,
                  page, plane, slot)
    env.flash.corrupt_codeword((die, block, page, plane, 4 * slot))
    await check_map(env, lpns, "before GC")

    before = await counters(env)
    await start_gc(env)
    await wait_erased(env, block)
    change = changes(before, await counters(env))
    erased, parked = await gc_counts(env)
    entry = await table_entry(env, "READ_CNT", block)
    dut._log.info("victim %d erased: GC_COUNT %d erased, %d parked, READ_CNT %#x, counters %s", block, erased,
                  parked, entry, change)
    assert (erased, parked) == (1, 0), f"GC_COUNT {erased} erased, {parked} parked, expected 1 and 0"
    assert not entry >> PARKED_BIT & 1, "the victim is marked parked"
    assert change["REBUILD_SUCCESSES"] >= 1, "no stripe rebuild delivered the corrupted codeword"
    assert change["UNCORRECTABLE"] == 0, f"{change['UNCORRECTABLE']} uncorrectable events"

    moved = place_of(env, target)
    dut._log.info("lpn %d now at die %d block %d page %d plane %d slot %d", target, *moved)
    assert moved[1] != block, f"lpn {target} still in the victim"
    reads = [await env.read(lpn) for lpn in lpns[:12] + [target]]
    await wait_commands(env, reads)
    await check_map(env, lpns, "after GC")
    finish(env)


# Rebuild that fails for GC
@cocotb.test(timeout_time=12, timeout_unit="ms")
async def test_gc_rebuild_fails(dut):
    """The corrupted codeword's parity peer is damaged past level 2 as well, so the rebuild fails.
    The victim is parked, and the failed GC codeword counts as one uncorrectable event."""
    env, lpns, target = await restore_victim(dut)
    die, block, page, plane, slot = place_of(env, target)
    parity = parity_die(env, block, page)
    dut._log.info("corrupting codeword 0 of lpn %d at die %d block %d page %d plane %d slot %d, and damaging "
                  "the parity codeword of die %d at the same position", target, die, block, page, plane, slot,
                  parity)
    env.flash.corrupt_codeword((die, block, page, plane, 4 * slot))
    damage_codeword(env, (parity, block, page, plane, 4 * slot), DAMAGED_BITS, 2)
    env.model.declare_uncorrectable(target, 0)
    await check_map(env, lpns, "before GC")

    before = await counters(env)
    await start_gc(env)

    async def parked():
        return await table_entry(env, "READ_CNT", block) >> PARKED_BIT & 1

    await wait_until(env, parked, f"superblock {block} parked")
    await env.cycles(20_000)
    change = changes(before, await counters(env))
    erased, parked_count = await gc_counts(env)
    state = await superblock_state(env, block)
    status = await env.regs.read("INT_STATUS")
    dut._log.info("victim %d parked: state %d, GC_COUNT %d erased, %d parked, INT_STATUS %#x, counters %s", block,
                  state, erased, parked_count, status, change)
    assert state == CLOSED and (erased, parked_count) == (0, 1), \
        f"state {state}, GC_COUNT {erased} erased, {parked_count} parked"
    assert change["REBUILD_ATTEMPTS"] >= 1 and change["REBUILD_SUCCESSES"] == 0, f"rebuild counters {change}"
    assert change["UNCORRECTABLE"] == 1, \
        f"uncorrectable event counter rose by {change['UNCORRECTABLE']}, expected 1 for the failed GC codeword"
    assert status >> UNCORRECTABLE_EVENT & 1, f"INT_STATUS {status:#x} without the uncorrectable bit"

    reads = [await env.read(lpn) for lpn in lpns[:12] + [target]]
    await wait_commands(env, reads)
    assert reads[-1].status == UNCORRECTABLE, f"lpn {target} read returned {reads[-1].status}"
    finish(env)
