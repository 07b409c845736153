"""Register, table window, error log, exit check, write-back and GC tests"""

import cocotb
from cocotb.triggers import RisingEdge

from dv.env import onfi, refmodel
from dv.env.env import MAP_BASE, AnfEnv
from dv.env.refmodel import BUS_ERROR, DATA_INTEGRITY, OK
from gc_tests import (PAIR, MediaWatch, block_slots, check_map, free_count, gc_bring_up, gc_counts, set_watermarks,
                      start_gc, wait_commands, wait_erased)
from gc_tests import finish as gc_finish
from test_register_header import SPEC, clean, list_tables
from top_helpers import (SLOTS_PER_DIE_WORDLINE, bring_up, event_count, located, map_entries, ppa_of,
                         stripe_members, write_and_flush)

BUS_ERROR_EVENT = 0
EXIT_CRC_EVENT = 1
ERROR_RANGES = 14
ERROR_BATCHES = 3
READ_ONLY = ("ID", "GEOMETRY0", "GEOMETRY1")
UNMAPPED_LIMIT = 0x420
HIGH_UNMAPPED = (0x500, 0x800, 0xFFC)
NO_OWNER_TABLE = 15
RW_REGISTERS = 28
LLR_RESET = [25, 6, 0, 0, 0, -6, 0, -25, 18, -18]
LLR_MASK = 0x3F
CLOSED = 2
RETIRED = 3
LPNS_PER_LINE = 4
MAP_ENTRY_BYTES = 4
EVICTING_FILLS = 8
GUARD_WORDLINES = 1
GUARD_UNMAPPED = 64
GUARD_IN_FLIGHT = 24
GUARD_RESPONSE_STALL = 224
GUARD_LEAD_CYCLES = 2000
TURN_WORDLINES = 1
TURN_GC_START = 2
TURN_HOST_STALL = 2
TURN_GC_RESERVED = 1


def register_fields():
    """Fields of every register in the interface specification, as (field, high, low, access)."""
    registers = {}
    current = None
    for _, rows in list_tables(SPEC.read_text()):
        if not rows or [clean(cell) for cell in rows[0]][:5] != ["Register", "Bits", "Field", "Access", "Reset"]:
            continue
        for row in rows[1:]:
            if clean(row[0]):
                current = clean(row[0])
            high, _, low = clean(row[1]).partition(":")
            registers.setdefault(current, []).append((clean(row[2]), int(high), int(low or high), clean(row[3])))
    return registers


def mask_of(fields):
    mask = 0
    for _, high, low, _ in fields:
        mask |= ((1 << (high - low + 1)) - 1) << low
    return mask


async def restart(env):
    await env.reset_dut(8)
    await env.wait_ready()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_regs_access(dut):
    """Random values through every RW register, byte strobes, writes to read-only registers,
    and pslverr with read data zero on every unlisted address."""
    env = AnfEnv(dut, backpressure=False)
    await env.start()
    await restart(env)
    defs = env.defs

    # Let the start-up die resets end, because a random TIMEOUT_RESET would cut them short
    await env.wait_quiet(500)
    registers = register_fields()
    writable = {name: mask_of(fields) for name, fields in registers.items()
                if all(access == "RW" for _, _, _, access in fields) and f"ANF_REG_{name}" in defs}

    # INT_ENABLE has no bit 7, because INT_STATUS has none
    writable["INT_ENABLE"] = defs["ANF_INT_ENABLE_MASK"]
    assert len(writable) >= RW_REGISTERS, f"only {len(writable)} RW registers found in the specification"

    # Write random values and read them back
    dut._log.info("writing random values to %d RW registers", len(writable))
    errors = []
    for name, mask in sorted(writable.items()):
        value = int(env.rng.integers(0, 1 << 32))
        reset = defs.get(f"ANF_{name}_RESET", 0)
        await env.regs.write(name, value)
        got = await env.regs.read(name)
        if got != value & mask:
            errors.append(f"{name}: wrote {value:#010x}, read {got:#010x}, writable bits {mask:#010x}")

        # Write bytes 0 and 2 only
        second = int(env.rng.integers(0, 1 << 32))
        await env.regs.access(env.regs.apb.write(defs[f"ANF_REG_{name}"], second, strb=0b0101))
        expected = ((got & 0xFF00FF00) | (second & 0x00FF00FF)) & mask
        after = await env.regs.read(name)
        if after != expected:
            errors.append(f"{name}: strobe 0101 of {second:#010x} over {got:#010x} read {after:#010x}")
        await env.regs.write(name, reset)
    for text in errors:
        dut._log.error("%s", text)

    # Leave read-only registers alone
    for name in READ_ONLY:
        before = await env.regs.read(name)
        await env.regs.write(name, ~before)
        after = await env.regs.read(name)
        assert after == before, f"{name} changed from {before:#010x} to {after:#010x} by a write"

    # Check every unlisted address
    listed = {value for key, value in defs.items() if key.startswith("ANF_REG_") and not key.endswith("_STRIDE")}
    event_base, event_stride = defs["ANF_REG_EVENT_COUNT_BASE"], defs["ANF_REG_EVENT_COUNT_STRIDE"]
    listed |= {event_base + index * event_stride for index in range(defs["ANF_EVT_COUNT"])}
    holes = [address for address in range(0, UNMAPPED_LIMIT, 4) if address not in listed] + list(HIGH_UNMAPPED)
    dut._log.info("reading and writing %d unlisted addresses", len(holes))
    capacity = await env.regs.read("LPN_CAPACITY")
    for address in holes:
        await env.regs.write(address, 0xFFFFFFFF, error_expected=True)
        data = await env.regs.read(address, error_expected=True)
        assert data == 0, f"unlisted address {address:#05x} read {data:#010x}"
    assert await env.regs.read("LPN_CAPACITY") == capacity, "a write to an unlisted address changed LPN_CAPACITY"

    # Run traffic on the restored values
    await env.configure()
    lpns = env.fresh_lpns(8)
    await write_and_flush(env, lpns)
    reads = [await env.read(lpn) for lpn in lpns]
    await env.wait_done(reads)
    env.finish()
    assert not errors, f"{len(errors)} register errors, first: {errors[0]}"


def table_entries(env):
    """Random entries for some indices of every table, within the fields the specification gives."""
    random = env.rng
    dies = env.geometry.dies
    blocks = env.geometry.blocks
    wordlines = env.geometry.wordlines
    slots = dies * wordlines * SLOTS_PER_DIE_WORDLINE
    superblocks = [int(block) for block in random.choice(blocks, 4, replace=False)]

    # Keep two dies of every row good and every wordline number inside the block
    entries = {
        "BAD_DIE": [(block | pending << 12, int(random.integers(1, 1 << (dies - 2))))
                    for block in superblocks[:2] for pending in (0, 1)],
        "SB_STATE": [(block, state | int(random.integers(1, wordlines + 1)) << 16)
                     for block, state in zip(superblocks[2:], (CLOSED, RETIRED))],
        "SEQ": [(0, int(random.integers(1, 1 << 62)))],
        "CHAN_OP": [(int(index), int(random.integers(0, 256))) for index in random.choice(64, 8, replace=False)],
        "VALID_CNT": [(block, int(random.integers(0, slots))) for block in superblocks],
        "ERASE_CNT": [(block, int(random.integers(0, 1 << 16))) for block in superblocks],
        "READ_CNT": [(block, int(random.integers(0, 1 << 24)) | int(random.integers(0, 4)) << 32)
                     for block in superblocks],
        "LLR": [(index, int(random.integers(0, LLR_MASK + 1))) for index in range(len(LLR_RESET))],
        "GROWN": [(index, 1 << 63 | int(random.integers(0, wordlines)) << 48 | int(random.integers(0, wordlines)) << 32
                   | int(random.integers(0, dies)) << 16 | int(superblocks[index])) for index in range(2)],
    }
    return entries


async def write_entries(env, entries):
    for table, pairs in entries.items():
        for index, value in pairs:
            await env.write_table(env.defs[f"ANF_TBL_{table}"], [value], start_index=index)


async def check_entries(env, entries, after_reset=False):
    """Compare with the written values, or after a reset with zero and the LLR table's reset values."""
    for table, pairs in entries.items():
        for index, value in pairs:
            got = await env.read_table(env.defs[f"ANF_TBL_{table}"], index)
            expected = value
            if after_reset:
                expected = LLR_RESET[index] & LLR_MASK if table == "LLR" else 0
            assert got == expected, f"{table}[{index:#x}] reads {got if got is None else hex(got)}, " \
                                    f"expected {expected:#x}"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_table_windows(dut):
    """Entries of every table written and read back, zero after reset, and restored again.
    A command before ready and a read of a table without an owner are refused."""
    env = AnfEnv(dut, backpressure=False)
    await env.start()
    defs = env.defs

    # Refuse a table command before ready
    await env.reset_dut(8)
    await env.regs.write("TBL_CMD", defs["ANF_TBL_CMD_READ_MASK"], error_expected=True)
    await env.wait_ready()

    entries = table_entries(env)
    dut._log.info("writing %d entries over %d tables", sum(map(len, entries.values())), len(entries))
    await write_entries(env, entries)
    await check_entries(env, entries)

    # Read the LLR table with auto-increment
    auto = defs["ANF_TBL_CTRL_AUTO_INC_MASK"]
    await env.regs.write("TBL_CTRL", defs["ANF_TBL_LLR"] | auto)
    await env.regs.write("TBL_INDEX", 0)
    for index, value in entries["LLR"]:
        await env.regs.write("TBL_CMD", defs["ANF_TBL_CMD_READ_MASK"])
        while await env.regs.read("TBL_STATUS") & defs["ANF_TBL_STATUS_BUSY_MASK"]:
            pass
        got = await env.regs.read("TBL_DATA_LO")
        assert got == value, f"LLR[{index}] read {got:#x} with auto-increment, expected {value:#x}"
    assert await env.regs.read("TBL_INDEX") == len(entries["LLR"]), "TBL_INDEX did not follow the reads"

    # Read a table without an owner
    dut._log.info("reading table %d, which has no owner", NO_OWNER_TABLE)
    assert await env.read_table(NO_OWNER_TABLE, 0) is None, f"table {NO_OWNER_TABLE} answered"
    assert not await env.regs.read("TBL_STATUS") & defs["ANF_TBL_STATUS_TIMEOUT_MASK"], "TIMEOUT not cleared"

    # Clear by reset, then restore
    dut._log.info("resetting and restoring the same entries")
    await restart(env)
    await check_entries(env, entries, after_reset=True)
    await write_entries(env, entries)
    await check_entries(env, entries)
    env.finish()


async def failing_writes(env, count):
    """Writes whose data fetch meets SLVERR on one beat each, in batches that fit the fault ranges."""
    commands = []
    while count:
        batch = []
        for _ in range(min(count, ERROR_RANGES)):
            command = await env.write(env.fresh_lpns(1)[0], allowed={BUS_ERROR})
            env.data_ram.read_errors.add(command.addr, 32, 1)
            batch.append(command)
        await env.wait_done(batch)
        env.data_ram.read_errors.clear()
        commands += batch
        count -= len(batch)
    return commands


async def irq_after(env, cycles=3):
    for _ in range(cycles):
        await RisingEdge(env.dut.clk)
    return int(env.dut.irq.value)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_error_log_interrupt(dut):
    """More bus-error events than the log holds: 32 entries kept in order, OVERFLOW set
    until cleared, the counter counts every event, and irq follows INT_ENABLE."""
    env = await bring_up(dut, backpressure=False)
    defs = env.defs
    entries = defs["ANF_LOG_ENTRIES"]
    count_mask = defs["ANF_LOG_STATUS_COUNT_MASK"]
    overflow = defs["ANF_LOG_STATUS_OVERFLOW_MASK"]
    bit = 1 << BUS_ERROR_EVENT
    await env.regs.write("INT_STATUS", 0xFFFFFFFF)
    assert await irq_after(env) == 0, "irq high with every interrupt disabled"

    # Overflow the log
    failures = ERROR_BATCHES * ERROR_RANGES
    dut._log.info("%d writes with a failing data fetch, log of %d entries", failures, entries)
    commands = await failing_writes(env, failures)
    assert all(command.status == BUS_ERROR for command in commands), "a failing write did not return BUS_ERROR"
    counted = await event_count(env, BUS_ERROR_EVENT)
    status = await env.regs.read("LOG_STATUS")
    dut._log.info("EVENT_COUNT %d, LOG_STATUS %#x", counted, status)
    assert counted == failures, f"EVENT_COUNT({BUS_ERROR_EVENT}) is {counted}, expected {failures}"
    assert status & count_mask == entries and status & overflow, f"LOG_STATUS {status:#x} after {failures} events"

    # Raise and clear irq
    assert await env.regs.read("INT_STATUS") & bit, "INT_STATUS bit 0 not set"
    assert await irq_after(env) == 0, "irq high with the event masked"
    await env.regs.write("INT_ENABLE", bit)
    assert await irq_after(env) == 1, "irq low with the event set and enabled"
    await env.regs.write("INT_STATUS", bit)
    assert await irq_after(env) == 0, "irq high after INT_STATUS was cleared"

    # Pop every entry in order
    last = -1
    for index in range(entries):
        events = await env.regs.read("LOG_EVENTS")
        stamp = await env.regs.read("LOG_TIME_LO") | await env.regs.read("LOG_TIME_HI") << 32
        assert events == bit, f"entry {index}: events {events:#x}"
        assert stamp > last, f"entry {index}: cycle {stamp} not after {last}"
        last = stamp
        await env.regs.write("LOG_POP", defs["ANF_LOG_POP_POP_MASK"])
    status = await env.regs.read("LOG_STATUS")
    assert status & count_mask == 0 and status & overflow, f"LOG_STATUS {status:#x} after every pop"
    assert await env.regs.read("LOG_EVENTS") == 0, "LOG_EVENTS not zero with the log empty"
    await env.regs.write("LOG_POP", defs["ANF_LOG_POP_POP_MASK"])
    await env.regs.write("LOG_STATUS", overflow)
    assert await env.regs.read("LOG_STATUS") == 0, "OVERFLOW not cleared"

    # Log one more event
    await failing_writes(env, 1)
    status = await env.regs.read("LOG_STATUS")
    assert status == 1, f"LOG_STATUS {status:#x} after one event into an empty log"
    assert await irq_after(env) == 1, "irq low after a new enabled event"
    env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_exit_crc_error(dut):
    """A bit flipped in the staging SRAM after decode (anf_tb_inject, armed by the plusarg):
    DATA_INTEGRITY with no AXI write of the failing 1 KiB, one exit CRC event, and the
    next read of the LPN returns its data."""
    env = await bring_up(dut, backpressure=False)
    lpns = env.fresh_lpns(4)
    writes = await write_and_flush(env, lpns)
    assert all(write.status == OK for write in writes), "a write failed"

    # Read through the flipped row
    failing = await env.read(lpns[0], allowed={DATA_INTEGRITY})
    await env.wait_done([failing])
    written = sorted(failing.chunks_written)
    dut._log.info("read of lpn %d: status %s, 1 KiB chunks written %s", lpns[0],
                  refmodel.STATUS_NAMES[failing.status], written)
    assert failing.status == DATA_INTEGRITY, f"status {refmodel.STATUS_NAMES[failing.status]}"
    assert len(written) < refmodel.PAGE // refmodel.CHUNK, "every 1 KiB was written"
    assert await event_count(env, EXIT_CRC_EVENT) == 1, "exit CRC event not counted once"
    assert await env.regs.read("INT_STATUS") & 1 << EXIT_CRC_EVENT, "INT_STATUS bit 1 not set"

    # Read every LPN again
    reads = [await env.read(lpn) for lpn in lpns]
    await env.wait_done(reads)
    assert all(read.status == OK for read in reads), "a read after the flip failed"
    env.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_map_writeback_hit(dut):
    """A dirty map line is evicted while map writes are held, and a read of its LPN misses
    into the write-back buffer: the read returns the written data with no DRAM read of the
    line, and the line reaches DRAM once writes resume."""
    env = await bring_up(dut, backpressure=False)
    sets = (await env.regs.read("GEOMETRY1") & env.defs["ANF_GEOMETRY1_MAP_SETS_MASK"]) \
        >> env.defs["ANF_GEOMETRY1_MAP_SETS_SHIFT"]
    line = 5
    lpn = LPNS_PER_LINE * line
    line_address = MAP_BASE + MAP_ENTRY_BYTES * lpn
    await write_and_flush(env, [lpn])

    # Evict the dirty line with clean fills of its set
    env.map_ram.write_if.aw_channel.pause = True
    fills = [await env.read(LPNS_PER_LINE * (line + sets * step)) for step in range(1, EVICTING_FILLS + 1)]
    await env.wait_done(fills)
    assert map_entries(env, lpn + 1)[lpn] == 0xFFFFFFFF, "the line reached DRAM with map writes held"

    # Miss into the write-back buffer
    line_reads = []
    original = env.map_ram.read_if._read

    async def counted(address, length):
        if address & ~0xF == line_address:
            line_reads.append(address)
        return await original(address, length)

    env.map_ram.read_if._read = counted
    read = await env.read(lpn)
    await env.wait_done([read])
    assert read.status == OK, f"status {refmodel.STATUS_NAMES[read.status]}"
    assert not line_reads, f"line {line} read from DRAM while its write-back was held"

    # Let the write-back out
    env.map_ram.write_if.aw_channel.pause = False
    await env.cycles(500)
    entry = map_entries(env, lpn + 1)[lpn]
    dut._log.info("DRAM entry of lpn %d is %#x after the write-back", lpn, entry)
    assert entry == ppa_of(*located(env, lpn, stripe_members(env))), "DRAM entry does not point at the slot"
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_gc_erase_guard_stale_slot(dut):
    """Reads of unmapped LPNs with the response port mostly stalled while GC guards and erases
    a victim whose slots are all stale, so lookup results wait between the map and the command
    queue when GC advances the epoch. Every read returns zeros, and the victim is erased."""
    lpns = []

    def drive(env, restored):
        lpns.extend(env.fresh_lpns(block_slots(env, wordlines=GUARD_WORDLINES)))
        restored.superblock(0, lpns, set(), wordlines=GUARD_WORDLINES)

    env = await gc_bring_up(dut, drive=drive)
    unmapped = env.fresh_lpns(GUARD_UNMAPPED)
    env.watch = MediaWatch(env, lpns)
    env.set_backpressure(0, GUARD_RESPONSE_STALL, 0)
    reads = []
    running = [True]

    # Keep reads queued until the victim is erased
    async def keep_reading():
        index = 0
        while running[0]:
            if sum(1 for read in reads[-GUARD_IN_FLIGHT:] if not read.done.is_set()) < GUARD_IN_FLIGHT:
                reads.append(await env.read(unmapped[index % len(unmapped)]))
                index += 1
            else:
                await env.cycles(20)

    reader = cocotb.start_soon(keep_reading())
    await env.cycles(GUARD_LEAD_CYCLES)
    dut._log.info("%d reads queued with responses stalled, starting GC", len(reads))
    await start_gc(env)
    await wait_erased(env, 0)
    running[0] = False
    await reader
    await wait_commands(env, reads)
    dut._log.info("%d reads during GC, victim erased", len(reads))
    env.set_backpressure(0, 0, 0)
    await check_map(env, lpns, "after GC")
    gc_finish(env)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_gc_pool_turn(dut):
    """A pool of four superblocks, three of them restored closed with only stale slots, and
    GC_START 2 with GC_STOP 4: GC erases all three, so its erase count reaches GC_START, and
    the whole pool is free again."""
    circulating = 4
    victims = range(circulating - 1)
    rows = {block: PAIR if block < circulating else () for block in range(onfi.CI_GEOMETRY.blocks)}
    lpns = []

    def drive(env, restored):
        restored.retired.update(range(circulating, env.geometry.blocks))
        for block in victims:
            group = env.fresh_lpns(block_slots(env, block, wordlines=TURN_WORDLINES))
            lpns.extend(group)
            restored.superblock(block, group, set(), wordlines=TURN_WORDLINES)

    env = await gc_bring_up(dut, rows=rows, drive=drive)
    env.watch = MediaWatch(env, lpns)
    free = await free_count(env)
    assert free == circulating - len(victims), f"FREE_COUNT {free} after the restore"

    # Run GC until the pool is full again
    dut._log.info("%d closed superblocks with no live slot, GC_START %d, GC_STOP %d", len(victims), TURN_GC_START,
                  circulating)
    await set_watermarks(env, gc_start=TURN_GC_START, gc_stop=circulating, host_stall=TURN_HOST_STALL,
                         gc_reserved=TURN_GC_RESERVED)
    for block in victims:
        await wait_erased(env, block)
    erased, parked = await gc_counts(env)
    free = await free_count(env)
    dut._log.info("GC_COUNT: %d erased, %d parked, FREE_COUNT %d", erased, parked, free)
    assert erased == len(victims) and parked == 0, f"GC_COUNT {erased} erased, {parked} parked"
    assert free == circulating, f"FREE_COUNT {free} after GC"
    await check_map(env, lpns, "after GC")
    gc_finish(env)
