"""Top-level tests of command ordering and the map port"""

import collections

import cocotb

from dv.env import refmodel
from dv.env.env import MAP_BASE
from dv.env.refmodel import BUS_ERROR, OK
from top_helpers import (MAP_FATAL_EVENT, SLOTS_PER_DIE_WORDLINE, bring_up, clean_walk, delay_programs,
                         event_count, located, map_entries, ppa_of, stripe_members, write_and_flush)

# Keep the held program inside TIMEOUT_PROG (20 program times), or the die times out
FIRST_PROGRAM_DELAY = 60_000
MAP_LINES = 64 * 4
MSHRS = 32


def write_id_of(env, key):
    tag = env.flash.tags.get(key)
    if tag is None or not tag.crc_ok:
        return None
    parsed = refmodel.parse_chunk(tag.user)
    return parsed[0] if parsed else None


def count_line_reads(env):
    """Wrap the map RAM's beat read to count reads per line address."""
    counts = collections.Counter()
    read_if = env.map_ram.read_if
    original = read_if._read

    async def counted(address, length):
        counts[address & ~0xF] += 1
        return await original(address, length)

    read_if._read = counted
    return counts


def count_line_writes(env):
    counts = collections.Counter()
    env.map_ram.observers.append(lambda address, data: counts.update([address & ~0xF]))
    return counts


async def rw_order_delayed(env, fetch_error):
    """W1, R, W2 to one LPN on two dies, W1's program held long enough that W2's ends first."""
    log = env.log
    lpn = env.fresh_lpns(1)[0]
    fillers = env.fresh_lpns(2 * SLOTS_PER_DIE_WORDLINE)
    holder = {}

    def is_first_write(die, pages):
        if "done" in holder or "w1" not in holder:
            return False
        for key in env.flash.find_codewords(lpn, 0):
            if key[0] == die and (key[0], key[1], key[2]) in pages and write_id_of(env, key) == holder["w1"]:
                holder["done"] = True
                return True
        return False

    delayed = delay_programs(env, is_first_write, FIRST_PROGRAM_DELAY)
    first = await env.write(lpn)
    holder["w1"] = first.write_id
    commands = [first] + [await env.write(filler) for filler in fillers[:SLOTS_PER_DIE_WORDLINE - 1]]
    commands.append(await env.read(lpn))
    second = await env.write(lpn, allowed={BUS_ERROR} if fetch_error else None)
    if fetch_error:
        env.data_ram.read_errors.add(second.addr, refmodel.PAGE, -1)
    commands.append(second)
    commands += [await env.write(filler) for filler in fillers[SLOTS_PER_DIE_WORDLINE - 1:]]
    commands.append(await env.flush())
    await env.wait_done(commands)
    env.data_ram.read_errors.clear()

    assert delayed, "W1's program was never seen"
    programs = [entry for entry in env.flash.log if entry[0] == "program"]
    first_die = delayed[0][0]
    second_places = [key for key in env.flash.find_codewords(lpn, 0) if write_id_of(env, key) == second.write_id]
    t_prog = env.flash.timing.t_prog
    first_end = next(entry[6] for entry in programs if entry[1] == first_die) + t_prog + FIRST_PROGRAM_DELAY
    if second_places:
        second_die = second_places[0][0]
        second_end = max(entry[6] for entry in programs if entry[1] == second_die) + t_prog
        log.info("W1 on die %d ends at %d, W2 on die %d ends at %d", first_die, first_end, second_die, second_end)
        assert second_end < first_end, "W2's program did not finish first"
    else:
        log.info("W1 on die %d ends at %d, W2's slot holds padding", first_die, first_end)
        assert fetch_error, "W2 is not on the media"
        padded_before = [entry for entry in programs if entry[1] != first_die and entry[6] + t_prog < first_end]
        assert padded_before, "no other program finished before W1's"

    final = await env.read(lpn)
    await env.wait_done([final])
    expected = first if fetch_error else second
    log.info("final read compared with write id %d", expected.write_id)
    assert final.read_data == expected.data, f"{final.name()} did not return write id {expected.write_id}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rw_order_delayed_program(dut):
    """W1, R, W2 to one LPN with W1's program held so that W2's finishes first."""
    env = await bring_up(dut, fill_timeout=0xFFFFFF)
    await rw_order_delayed(env, fetch_error=False)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rw_order_delayed_fetch_error(dut):
    """The same with W2's data fetch answered SLVERR: W1 stays the content."""
    env = await bring_up(dut, fill_timeout=0xFFFFFF)
    await rw_order_delayed(env, fetch_error=True)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_map_miss_merge(dut):
    """Requests to one map line that meet its pending miss share one DRAM read."""
    env = await bring_up(dut, backpressure=False)
    line_reads = count_line_reads(env)
    line = 37
    others = [line + 64 * step for step in range(1, 8)]

    dut._log.info("holding map reads, then three reads of every LPN of line %d and one of %d lines in its set",
                  line, len(others))
    env.map_ram.read_if.ar_channel.pause = True
    reads = [await env.read(4 * line + offset) for _ in range(3) for offset in range(4)]
    reads += [await env.read(4 * other + 1) for other in others]
    await env.cycles(4000)
    assert not any(read.done.is_set() for read in reads), "a read of an unmapped line responded before its miss"
    env.map_ram.read_if.ar_channel.pause = False
    await env.wait_done(reads)
    for read in reads:
        assert read.status == OK and read.read_data == bytes(refmodel.PAGE), f"{read.name()}"
    address = MAP_BASE + 16 * line
    dut._log.info("line %d read %d times from DRAM for %d requests", line, line_reads[address], 12)
    assert line_reads[address] == 1, f"line {line} read {line_reads[address]} times"
    for other in others:
        assert line_reads[MAP_BASE + 16 * other] == 1, f"line {other} read {line_reads[MAP_BASE + 16 * other]} times"
    env.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_map_writeback_eviction(dut):
    """Writes to more lines than the map cache holds force dirty evictions, and every
    entry in DRAM after a clean walk points at its LPN's slot."""
    env = await bring_up(dut, fill_timeout=0xFFFFFF, backpressure=False)
    line_writes = count_line_writes(env)
    lines = MAP_LINES + 24
    lpns = [4 * line + line % 4 for line in range(lines)]

    dut._log.info("writing one LPN in each of %d lines (cache holds %d)", lines, MAP_LINES)
    await write_and_flush(env, lpns)
    await env.cycles(2000)
    evicted = len(line_writes)
    dut._log.info("%d lines written back before any clean walk", evicted)
    assert evicted >= lines - MAP_LINES, f"{evicted} write-backs, at least {lines - MAP_LINES} needed"

    dut._log.info("reading back the first lines, which were evicted")
    reads = [await env.read(lpn) for lpn in lpns[:32]]
    await env.wait_done(reads)

    await clean_walk(env)
    entries = map_entries(env)
    members = stripe_members(env)
    wrong = [lpn for lpn in lpns if entries[lpn] != ppa_of(*located(env, lpn, members))]
    dut._log.info("%d of %d DRAM entries point at their slots", len(lpns) - len(wrong), len(lpns))
    assert not wrong, f"{len(wrong)} DRAM entries wrong, first lpn {wrong[0]}"
    written = set(lpns)
    untouched = [lpn for lpn in range(4 * lines) if lpn not in written and entries[lpn] != 0xFFFFFFFF]
    assert not untouched, f"{len(untouched)} unwritten LPNs mapped, first {untouched[0]}"
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_map_mshr_exhaustion(dut):
    """More distinct missing lines than MSHRs, with map reads held: intake goes on,
    and every line is read exactly once."""
    env = await bring_up(dut, backpressure=False)
    line_reads = count_line_reads(env)
    lines = [3 + 5 * index for index in range(MSHRS + 16)]

    dut._log.info("holding map reads and reading %d distinct lines, then the first eight again", len(lines))
    env.map_ram.read_if.ar_channel.pause = True
    reads = [await env.read(4 * line) for line in lines]
    reads += [await env.read(4 * line + 2) for line in lines[:8]]
    await env.cycles(5000)
    accepted = len([read for read in reads if read.seq is not None])
    dut._log.info("%d of %d reads accepted with map reads held", accepted, len(reads))
    assert accepted == len(reads), "intake stopped while command slots remain"
    assert not any(read.done.is_set() for read in reads), "a read responded before its map line"

    env.map_ram.read_if.ar_channel.pause = False
    await env.wait_done(reads)
    for read in reads:
        assert read.status == OK and read.read_data == bytes(refmodel.PAGE), f"{read.name()}"
    counts = [line_reads[MAP_BASE + 16 * line] for line in lines]
    dut._log.info("DRAM reads per line: min %d, max %d", min(counts), max(counts))
    assert counts == [1] * len(lines), f"lines read {collections.Counter(counts)} times"
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_map_bus_error(dut):
    """SLVERR on a map read is fatal: intake stops, the event counts and irq rises."""
    env = await bring_up(dut, backpressure=False)
    defs = env.defs
    await env.regs.write("INT_ENABLE", 1 << MAP_FATAL_EVENT)
    await write_and_flush(env, env.fresh_lpns(4))

    lpn = env.fresh_lpns(1)[0]
    env.map_ram.read_errors.add(MAP_BASE + 16 * (lpn >> 2), 16, 1)
    dut._log.info("reading lpn %d with SLVERR on its map line", lpn)
    failing = await env.read(lpn)
    await env.cycles(3000)
    later = [await env.read(other) for other in env.fresh_lpns(4)]
    await env.cycles(5000)

    status = await env.regs.read("STATUS")
    events = await event_count(env, MAP_FATAL_EVENT)
    interrupts = await env.regs.read("INT_STATUS")
    dut._log.info("STATUS %#x, map-fatal count %d, INT_STATUS %#x, irq %d, cmd_req_ready %d", status, events,
                  interrupts, int(dut.irq.value), int(dut.cmd_req_ready.value))
    assert env.map_ram.read_errors.hits == 1, "the map read never hit the injected error"
    assert status & defs["ANF_STATUS_FATAL_MASK"], "STATUS.FATAL not set"
    assert events == 1, f"map-fatal event counted {events}"
    assert interrupts >> MAP_FATAL_EVENT & 1, "INT_STATUS map-fatal bit not set"
    assert int(dut.irq.value) == 1, "irq low with the map-fatal interrupt enabled"
    assert int(dut.cmd_req_ready.value) == 0, "cmd_req_ready high after a map bus error"
    assert not failing.done.is_set(), f"{failing.name()} responded after the fatal error"
    assert all(read.seq is None for read in later), "commands accepted after the fatal error"
    env.finish()
