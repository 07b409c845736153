"""Top-level tests of anf_top_ci"""

import struct

import cocotb
from cocotb.triggers import RisingEdge

from dv.env import onfi, refmodel
from dv.env.env import MAP_BASE, AnfEnv
from dv.env.refmodel import BUS_ERROR, FLUSH, INVALID, OK, READ, TRIM, WRITE

LATENCY_LIMIT = 40
LAST_BEAT_LIMIT = 200
PHY_RX_LATENCY = 4


async def bring_up(dut, **options):
    env = AnfEnv(dut, **options)
    await env.start()
    await env.init()
    return env


def lpns_for(env, count):
    """LPNs not used before in the test, fixed by the seed."""
    return env.fresh_lpns(count)


async def write_all(env, lpns):
    commands = [await env.write(lpn) for lpn in lpns]
    commands.append(await env.flush())
    return commands


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_reset_values(dut):
    """Outputs low in reset, first-cycle accesses, the ready walk and register reset values."""
    env = AnfEnv(dut, backpressure=False)
    await env.start()
    defs = env.defs

    dut._log.info("checking outputs while rst_n is low")
    for _ in range(4):
        await RisingEdge(dut.clk)
        for name in ("cmd_req_ready", "cmd_rsp_valid", "s_apb_pready", "m_axi_map_arvalid",
                     "m_axi_map_awvalid", "m_axi_dat_arvalid", "m_axi_dat_awvalid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        assert int(dut.phy_tx_valid.value) == 0, "phy_tx_valid high in reset"

    dut._log.info("queueing a READ and an APB read for the first cycle after reset")
    early = await env.read(5)
    env.flash.block_reset()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    released = env.cycle()
    identifier = await env.regs.read("ID")
    assert identifier == defs["ANF_ID_RESET"], f"ID {identifier:#x}"
    await env.wait_ready()

    assert int(dut.ready_seen.value) == 0, "cmd_req_ready rose with INTAKE_ENABLE at 0"
    dut._log.info("comparing every register with its reset value")
    blocks = env.geometry.blocks
    for name, value in sorted(defs.items()):
        if not name.endswith("_RESET") or name in ("ANF_STATUS_RESET",):
            continue
        register = name[len("ANF_"):-len("_RESET")]
        if f"ANF_REG_{register}" not in defs:
            continue
        if register == "INT_STATUS":
            value |= defs["ANF_INT_READY_MASK"]
        got = await env.regs.read(register)
        assert got == value, f"{register} reads {got:#010x}, reset value {value:#010x}"
    status = await env.regs.read("STATUS")
    free = (status & defs["ANF_STATUS_FREE_COUNT_MASK"]) >> defs["ANF_STATUS_FREE_COUNT_SHIFT"]
    assert status & defs["ANF_STATUS_READY_MASK"] and free == blocks, f"STATUS {status:#x}"
    geometry0 = await env.regs.read("GEOMETRY0")
    expected0 = env.compose("GEOMETRY0", CHANNELS=env.geometry.channels, CES=env.geometry.ces,
                            PLANES=env.geometry.planes, RECOV_CONTEXTS=4, BLOCKS=blocks)
    assert geometry0 == expected0, f"GEOMETRY0 {geometry0:#x}, expected {expected0:#x}"
    geometry1 = await env.regs.read("GEOMETRY1")
    expected1 = env.compose("GEOMETRY1", WORDLINES=env.geometry.wordlines, MAP_SETS=64)
    assert geometry1 == expected1, f"GEOMETRY1 {geometry1:#x}, expected {expected1:#x}"

    dut._log.info("unlisted address returns pslverr")
    await env.regs.read(0xFFC, error_expected=True)

    dut._log.info("enabling intake, the early READ must now complete with zeros")
    await env.regs.write("LPN_CAPACITY", env.capacity)
    await env.regs.write("MAP_BASE_LO", MAP_BASE)
    await env.write_table(defs["ANF_TBL_CHAN_OP"], env.channel_table())
    await env.regs.write("CTRL", defs["ANF_CTRL_INTAKE_ENABLE_MASK"])
    await env.wait_done([early], 200_000)
    assert early.status == OK and early.read_data == bytes(refmodel.PAGE)
    dut._log.info("first ready at cycle %d, reset released at %d", int(dut.first_ready_cycle.value), released)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_rw_basic(dut):
    """Writes that cover every die, reads of all of them and of unmapped LPNs."""
    env = await bring_up(dut)
    members = env.geometry.dies
    count = (members - 1) * onfi.SLOTS_PER_PAGE * 6 + onfi.SLOTS_PER_PAGE * 6
    lpns = lpns_for(env, count)
    dut._log.info("writing %d LPNs, enough for data on every die", count)
    commands = await write_all(env, lpns)
    await env.wait_done(commands)
    dies = {key[0] for key, tag in env.flash.tags.items() if tag.crc_ok and tag.lpn != 0xFFFFFFFF}
    dut._log.info("data codewords on dies %s", sorted(dies))
    assert dies == set(range(members)), f"dies without data: {set(range(members)) - dies}"

    dut._log.info("reading back, plus four unmapped LPNs")
    unmapped = lpns_for(env, 4)
    reads = [await env.read(lpn) for lpn in lpns + unmapped]
    await env.wait_done(reads)
    for read in reads[-4:]:
        assert read.status == OK and read.read_data == bytes(refmodel.PAGE)
    env.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_unmapped_read(dut):
    """Reads of LPNs never written return zeros without any die access."""
    env = await bring_up(dut)
    before = env.flash.stats["array_reads"]
    reads = [await env.read(lpn) for lpn in lpns_for(env, 16)]
    await env.wait_done(reads, 400_000)
    for read in reads:
        assert read.status == OK and read.read_data == bytes(refmodel.PAGE), read.name()
    assert env.flash.stats["array_reads"] == before, "unmapped reads reached a die"
    env.finish()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_invalid_command(dut):
    """LPN at and above LPN_CAPACITY and unknown opcodes return INVALID with no access."""
    env = await bring_up(dut)
    # Let the start-up die resets pass, which may wait a few thousand cycles after reset
    await env.wait_quiet(5000)
    reads_before = env.data_ram.reads + env.map_ram.reads
    ops_before = sum(phy.expected_seq for phy in env.phys)
    commands = []
    for lpn in (env.capacity, env.capacity + 1, 0xFFFFFFFF):
        for op in (READ, WRITE, TRIM):
            commands.append(await env.raw(op, lpn))
    for op in range(4, 8):
        commands.append(await env.raw(op, 0))
    commands.append(await env.raw(FLUSH, 0xFFFFFFFF))
    await env.wait_done(commands, 200_000)
    await env.cycles(2000)
    for command in commands[:-1]:
        assert command.status == INVALID, f"{command.name()} returned {command.status}"
    assert commands[-1].status == OK
    assert env.data_ram.reads + env.map_ram.reads == reads_before, "INVALID command made an AXI read"
    assert sum(phy.expected_seq for phy in env.phys) == ops_before, "INVALID command reached a die"
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_rw_order_same_lpn(dut):
    """W1, R, W2 to one LPN, then a read: the younger write decides."""
    env = await bring_up(dut)
    lpns = lpns_for(env, 4)
    commands = []
    for lpn in lpns:
        commands.append(await env.write(lpn))
        commands.append(await env.read(lpn))
        commands.append(await env.write(lpn))
    commands.append(await env.flush())
    await env.wait_done(commands)
    finals = [await env.read(lpn) for lpn in lpns]
    await env.wait_done(finals)
    for index, read in enumerate(finals):
        assert read.read_data == commands[3 * index + 2].data, f"{read.name()} did not return W2"
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_rw_order_fetch_error(dut):
    """W1, R, W2 with W2's data fetch answered SLVERR: W1 stays the content."""
    env = await bring_up(dut)
    lpns = lpns_for(env, 3)
    firsts = []
    seconds = []
    commands = []
    for lpn in lpns:
        first = await env.write(lpn)
        commands += [first, await env.read(lpn)]
        second = await env.write(lpn, allowed={BUS_ERROR})
        env.data_ram.read_errors.add(second.addr, refmodel.PAGE, -1)
        commands.append(second)
        firsts.append(first)
        seconds.append(second)
    commands.append(await env.flush())
    await env.wait_done(commands)
    env.data_ram.read_errors.clear()
    finals = [await env.read(lpn) for lpn in lpns]
    await env.wait_done(finals)
    for first, read in zip(firsts, finals):
        assert read.read_data == first.data, f"{read.name()} did not return W1"
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_trim_after_write(dut):
    """Trims meeting writes and reads of one LPN in several arrival orders."""
    env = await bring_up(dut)
    lpns = lpns_for(env, 4)
    sequences = [(WRITE, TRIM, READ), (TRIM, WRITE, READ), (WRITE, READ, TRIM, READ), (WRITE, TRIM, WRITE, READ)]
    commands = []
    for lpn, sequence in zip(lpns, sequences):
        for op in sequence:
            commands.append(await env.submit(refmodel.Command(op, lpn=lpn)))
    commands.append(await env.flush())
    await env.wait_done(commands)
    finals = [await env.read(lpn) for lpn in lpns]
    await env.wait_done(finals)
    assert finals[0].read_data == bytes(refmodel.PAGE)
    assert finals[2].read_data == bytes(refmodel.PAGE)
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_flush_inflight(dut):
    """FLUSH pads partly filled die wordlines and waits for older writes."""
    env = await bring_up(dut, fill_timeout=0xFFFFFF)
    lpns = lpns_for(env, 40)
    commands = [await env.write(lpn) for lpn in lpns[:5]]
    flush = await env.flush()
    commands.append(flush)
    commands += [await env.write(lpn) for lpn in lpns[5:30]]
    commands.append(await env.flush())
    commands += [await env.write(lpn) for lpn in lpns[30:]]
    commands.append(await env.flush())
    await env.wait_done(commands)
    for command in commands:
        assert command.status == OK, f"{command.name()} returned {command.status}"
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_fetch_bus_error(dut):
    """SLVERR on a write's data fetch returns BUS_ERROR and leaves the map alone."""
    env = await bring_up(dut)
    lpns = lpns_for(env, 8)
    commands = [await env.write(lpn) for lpn in lpns[:4]]
    for index, lpn in enumerate(lpns):
        failing = await env.write(lpn, allowed={BUS_ERROR})
        env.data_ram.read_errors.add(failing.addr + 1024 * (index % 4), 32, 1)
        commands.append(failing)
    commands.append(await env.flush())
    await env.wait_done(commands)
    env.data_ram.read_errors.clear()
    reads = [await env.read(lpn) for lpn in lpns]
    await env.wait_done(reads)
    for index, read in enumerate(reads):
        expected = commands[index].data if index < 4 else bytes(refmodel.PAGE)
        assert read.read_data == expected, f"{read.name()} changed by a failed write"
    env.finish()


@cocotb.test(timeout_time=8, timeout_unit="ms")
async def test_return_bus_error(dut):
    """SLVERR on the AXI write of read data returns BUS_ERROR, a retry returns the data."""
    env = await bring_up(dut)
    lpns = lpns_for(env, 4)
    commands = await write_all(env, lpns)
    await env.wait_done(commands)
    failing = []
    for lpn in lpns:
        read = await env.read(lpn, allowed={BUS_ERROR})
        env.data_ram.write_errors.add(read.addr + 2048, 32, 1)
        failing.append(read)
    await env.wait_done(failing)
    env.data_ram.write_errors.clear()
    retries = [await env.read(lpn) for lpn in lpns]
    await env.wait_done(retries)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_mix(dut):
    """Random reads, writes, trims and flushes over a small LPN range with backpressure."""
    env = await bring_up(dut)
    env.set_backpressure(80, 100, 0.3)
    pool = lpns_for(env, 48)
    commands = []
    for index in range(240):
        choice = env.rng.random()
        lpn = pool[int(env.rng.integers(len(pool)))]
        if choice < 0.40:
            commands.append(await env.write(lpn))
        elif choice < 0.80:
            commands.append(await env.read(lpn))
        elif choice < 0.95:
            commands.append(await env.trim(lpn))
        else:
            commands.append(await env.flush())
        if index % 60 == 59:
            dut._log.info("%d commands queued, %d responded", index + 1, env.frontend.responses)
    commands.append(await env.flush())
    await env.wait_done(commands)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """Reset with commands in flight, then a fresh drive works, including first-cycle accesses."""
    env = await bring_up(dut)
    pool = lpns_for(env, 64)
    for index in range(80):
        lpn = pool[index % len(pool)]
        await (env.write(lpn) if index % 3 else env.read(lpn))
    # Reset once enough commands are inside the block
    in_flight = 0
    for _ in range(20):
        await env.cycles(1000)
        in_flight = len([item for item in env.frontend.outstanding.values() if item.seq is not None])
        if in_flight >= 8:
            break
    dut._log.info("resetting with %d commands in flight", in_flight)
    assert in_flight > 0, "no command in flight to reset under"

    queued = []

    async def first_cycle_accesses():
        env.flash.format()
        env.fill_map()
        queued.append(await env.read(pool[0]))

    await env.reset_dut(16, before_release=first_cycle_accesses)
    identifier = await env.regs.read("ID")
    assert identifier == env.defs["ANF_ID_RESET"], f"ID {identifier:#x} after reset"
    await env.wait_ready()
    await env.configure()
    early = queued[0]
    commands = await write_all(env, pool[:24])
    await env.wait_done(commands + [early])
    reads = [await env.read(lpn) for lpn in pool[:24]]
    await env.wait_done(reads)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_clean_read_latency(dut):
    """Command to READ command byte on an idle die with a map hit, and last beat to AXI write."""
    env = await bring_up(dut, backpressure=False)
    lpns = lpns_for(env, 16)
    commands = await write_all(env, lpns)
    await env.wait_done(commands)

    page_reads = []
    codewords = []
    write_addresses = []
    for phy in env.phys:
        phy.listeners.append(lambda op: page_reads.append(op) if op.cmds[-1] in (0x30, 0x32) else None)
        phy.codeword_listeners.append(lambda channel, ce, start, end, between: codewords.append(end))
    env.aw_listeners.append(lambda address, stamp: write_addresses.append((address, stamp)))

    latencies = []
    last_beats = []
    for lpn in lpns:
        await env.wait_quiet(1000)
        page_reads.clear()
        codewords.clear()
        write_addresses.clear()
        read = await env.read(lpn)
        await env.wait_done([read])
        assert page_reads, f"{read.name()} made no page read"
        latencies.append(page_reads[0].start - read.accept_cycle)
        for index, end in enumerate(codewords[:4]):
            target = read.addr + 1024 * index
            stamps = [stamp for address, stamp in write_addresses if address == target]
            if stamps:
                last_beats.append(stamps[0] - (end + PHY_RX_LATENCY))
    dut._log.info("command to READ command byte: %s cycles (max %d, limit %d)",
                  latencies, max(latencies), LATENCY_LIMIT)
    dut._log.info("last beat to AXI write: max %s cycles over %d codewords (limit %d)",
                  max(last_beats) if last_beats else "-", len(last_beats), LAST_BEAT_LIMIT)
    env.finish()
    assert max(latencies) <= LATENCY_LIMIT, f"clean-read latency {max(latencies)} > {LATENCY_LIMIT}"
    assert last_beats and max(last_beats) <= LAST_BEAT_LIMIT, f"last beat to AXI write {last_beats}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_map_ownership(dut):
    """After a clean walk, no PPA is mapped twice, every mapped slot holds its LPN's
    latest data on the media, and the valid counts equal the map population."""
    env = await bring_up(dut)
    defs = env.defs
    lpns = lpns_for(env, 96)
    commands = await write_all(env, lpns)
    commands += [await env.trim(lpn) for lpn in lpns[:8]]
    commands += [await env.write(lpn) for lpn in lpns[8:32]]
    commands.append(await env.flush())
    await env.wait_done(commands)

    dut._log.info("stopping intake and running a clean walk")
    await env.regs.write("CTRL", 0)
    await env.regs.write("COMMAND", defs["ANF_COMMAND_MAP_CLEAN_MASK"])
    for _ in range(2000):
        if not await env.regs.read("STATUS") & defs["ANF_STATUS_CLEAN_BUSY_MASK"]:
            break
    else:
        raise AssertionError("STATUS.CLEAN_BUSY stayed high")

    population = {}
    owners = {}
    errors = []
    for lpn in sorted(set(lpns)):
        ppa = struct.unpack("<I", env.map_ram.read(MAP_BASE + 4 * lpn, 4))[0]
        expected = env.model.expected_content(lpn)
        if ppa == 0xFFFFFFFF:
            if expected is not None:
                errors.append(f"lpn {lpn} unmapped in DRAM, expected write id {expected.write_id}")
            continue
        if ppa in owners:
            errors.append(f"PPA {ppa:#010x} mapped by LPNs {owners[ppa]} and {lpn}")
        owners[ppa] = lpn
        block, page, plane, slot, die = ppa >> 20, ppa >> 9 & 0x7FF, ppa >> 8 & 1, ppa >> 6 & 3, ppa & 0x3F
        population[block] = population.get(block, 0) + 1
        data = b""
        for index in range(4):
            tag = env.flash.codeword_tag(die, block, page, plane, 4 * slot + index)
            if tag is None or not tag.crc_ok or tag.lpn != lpn or tag.cw_index != index:
                errors.append(f"lpn {lpn}: PPA {ppa:#010x} codeword {index} holds {tag and (tag.lpn, tag.cw_index)}")
                break
            data += tag.user
        else:
            if expected is None or data != expected.data:
                errors.append(f"lpn {lpn}: media slot does not hold the latest write")
    for text in errors[:10]:
        dut._log.error("%s", text)
    assert not errors, f"{len(errors)} ownership errors"
    dut._log.info("map: %d LPNs mapped to distinct slots that hold their data", len(owners))

    dut._log.info("comparing VALID_CNT with the map population per superblock")
    for block in range(env.geometry.blocks):
        count = await env.read_table(defs["ANF_TBL_VALID_CNT"], block)
        assert count is not None, "VALID_CNT window read got no answer (TBL_STATUS.TIMEOUT)"
        assert count & 0xFFFFFF == population.get(block, 0), \
            f"superblock {block}: VALID_CNT {count & 0xFFFFFF}, map holds {population.get(block, 0)}"
    env.finish()


async def event_count(env, name):
    index = env.defs[f"ANF_EVT_{name}"]
    return await env.regs.read(env.regs.element("EVENT_COUNT", index))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_multiplane_read(dut):
    """Reads of one page on both planes queued behind a busy die share one array read."""
    env = await bring_up(dut, backpressure=False)
    lpns = lpns_for(env, 24 * env.geometry.dies)
    commands = await write_all(env, lpns)
    await env.wait_done(commands)
    await env.wait_quiet(1000)

    # Slot 0 of one page on both planes, and a slot of the next page on the same die to keep it busy
    # Leave out parity pages, whose tags look valid for an odd number of data members
    members = list(range(env.geometry.dies))
    written = set(lpns)
    lpn_at = {key: tag.lpn for key, tag in env.flash.tags.items()
              if tag.crc_ok and key[4] == 0 and tag.lpn in written
              and key[0] != members[key[2] // 3 % len(members)]}
    choice = None
    for (die, block, page, plane, _), lpn in sorted(lpn_at.items()):
        other = lpn_at.get((die, block, page, 1, 0))
        blocker = lpn_at.get((die, block, page + 1, 0, 0))
        if plane == 0 and other is not None and blocker is not None:
            choice = (lpn, other, blocker)
            break
    assert choice, "no page with data on both planes"
    first, second, blocker = choice
    before = env.flash.stats["multi_plane_reads"]
    reads_before = env.flash.stats["array_reads"]
    dut._log.info("reading LPN %d to busy the die, then LPNs %d and %d on both planes", blocker, first, second)
    reads = [await env.read(blocker), await env.read(first), await env.read(second)]
    await env.wait_done(reads)
    array_reads = env.flash.stats["array_reads"] - reads_before
    dut._log.info("%d array reads, %d multi-plane", array_reads, env.flash.stats["multi_plane_reads"] - before)
    assert env.flash.stats["multi_plane_reads"] > before, "both planes were not read by one multi-plane read"
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_program_fail_mid_stripe(dut):
    """A failed data-member program is written again elsewhere and the writes return OK."""
    env = await bring_up(dut)
    failing_die = 3
    env.flash.inject("program_fail", failing_die)
    lpns = lpns_for(env, 24 * env.geometry.dies)
    commands = await write_all(env, lpns)
    await env.wait_done(commands)
    assert env.flash.stats["injected_program_fail"] == 1, "the injected failure never hit a program"
    count = await event_count(env, "PROG_FAIL")
    dut._log.info("program failures counted: %d", count)
    assert count == 1
    reads = [await env.read(lpn) for lpn in lpns]
    await env.wait_done(reads)
    env.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_die_timeout(dut):
    """A die that stays busy in a read is reset, and the read still completes."""
    env = await bring_up(dut)
    lpns = lpns_for(env, 24)
    commands = await write_all(env, lpns)
    await env.wait_done(commands)
    await env.wait_quiet(1000)
    target = next(key[0] for key, tag in env.flash.tags.items() if tag.crc_ok and tag.lpn == lpns[0])
    env.flash.inject("stuck_read", target)
    resets_before = env.flash.stats["resets"]
    read = await env.read(lpns[0], allowed={OK, refmodel.UNCORRECTABLE})
    await env.wait_done([read], 20 * env.flash.timing.t_r + 400_000)
    count = await event_count(env, "DIE_TIMEOUT")
    dut._log.info("read returned %s, die resets %d, timeouts counted %d", refmodel.STATUS_NAMES[read.status],
                  env.flash.stats["resets"] - resets_before, count)
    assert env.flash.stats["resets"] > resets_before, "the stuck die was never reset"
    assert count == 1
    env.finish()
