# Staging slots and give-way of the die scheduler

import cocotb
from cocotb.triggers import ClockCycles

from test_dsched_unit import (BUS_CYCLES, CH_DATA_OUT, CH_READ, CHANNELS, DIES, RC_GC, RC_HOST, SC_GC, SC_HOST_READ,
                              T_READ, WATCHDOG_US, check_pool_idle, check_ready_dies, setup)

# Cycles a host data out waits for its request to be taken before a queued GC read takes its die
STAGE_WAIT_MAX = 127
# Die context states that ask for a host slot and wait for its grant
DIE_OUT_STAGE = 18
DIE_OUT_GRANT = 19


def die_context(dut, die):
    return dut.u_dut.g_chan[die % CHANNELS].u_chan.g_die[die // CHANNELS].u_die


async def fill_staging_path(bench, die):
    """Leave two host requests of other dies of the channel in the staging path, so the die's own is never taken."""
    blockers = [other for other in range(die % CHANNELS, DIES, CHANNELS) if other != die][:2]
    for index, other in enumerate(blockers):
        bench.read(other, 11, index, 0, 0, owner=900 + index)
    await bench.wait_for(lambda: all(bench.commands(other, CH_READ) for other in blockers), 500, "blocker page reads")
    await ClockCycles(bench.dut.clk, T_READ + 100)
    return blockers


def host_requests(bench, owners):
    return [entry for entry in bench.stg_requests if entry[1] == SC_HOST_READ and entry[2] in owners]


def held_at_request(bench, owners):
    """Host slots of the given reads that are granted and not yet moved, at each request."""
    finish = {c["owner"]: c["finish"] for c in bench.data_outs() if c["owner"] in owners}
    requests = host_requests(bench, owners)
    held = []
    for cycle, _, owner, _ in requests:
        earlier = [o for c, _, o, _ in requests if c < cycle]
        held.append((owner, len([o for o in earlier if finish.get(o) is None or finish[o] > cycle])))
    return held


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_slots_just_in_time(dut):
    """A die asks for the slot of a data out only when at most one of its data outs is in flight."""
    bench = await setup(dut)
    die = 2
    other = die + CHANNELS
    owners = set()
    for plane in range(2):
        for slot in range(4):
            owner = 100 + plane * 4 + slot
            owners.add(owner)
            bench.read(die, 3, 5, plane, slot, owner=owner)
            bench.read(other, 3, 5, plane, slot, owner=owner + 50)
    await bench.wait_for(lambda: len(bench.data_outs()) == 16, 12000, "sixteen data outs")
    await bench.drain()

    held = held_at_request(bench, owners)
    dut._log.info("slots held by die %d at each of its requests: %s", die, [count for _, count in held])
    assert all(count <= 1 for _, count in held), f"a slot was asked for two data outs ahead: {held}"
    granted = {owner: slot for _, sclass, owner, slot in bench.stg_requests if sclass == SC_HOST_READ}
    outs = bench.data_outs()
    assert all(c["stg"] == granted[c["owner"]] for c in outs), "a data out used another read's slot"
    assert sorted(c["owner"] for c in bench.data_outs(die)) == sorted(owners)
    check_ready_dies(bench)
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_slot_boundary_wait(dut):
    """A data out starts with its first slot and waits at the slot boundary for the next one."""
    bench = await setup(dut)
    die = 5
    for slot in range(4):
        bench.read(die, 7, 2, 1, slot, owner=200 + slot)
    await bench.wait_for(lambda: host_requests(bench, {200}), T_READ + 400, "first slot request")
    bench.stage_blocked = True
    await bench.wait_for(lambda: bench.data_outs(die), 400, "first data out")
    await ClockCycles(dut.clk, 3 * BUS_CYCLES[CH_DATA_OUT])
    outs = bench.data_outs(die)
    dut._log.info("%d data out moved while staging was held, at cycle %d", len(outs), outs[0]["cycle"])
    assert [c["owner"] for c in outs] == [200], f"data outs without a slot: {[c['owner'] for c in outs]}"
    assert len(host_requests(bench, {201, 202, 203})) <= 1

    bench.stage_blocked = False
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 4, 2000, "the other three data outs")
    await bench.drain()
    outs = bench.data_outs(die)
    assert [c["owner"] for c in outs] == [200, 201, 202, 203]
    assert len(bench.commands(die, CH_READ)) == 1, "the page was read again"
    dut._log.info("slots moved at cycles %s", [c["cycle"] for c in outs])
    check_ready_dies(bench)
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_gc_waits_for_short_grant(dut):
    """A queued GC read does not take a die whose data out only waits for an ordinary grant."""
    bench = await setup(dut)
    die = 6
    for slot in range(4):
        bench.read(die, 4, 9, 0, slot, owner=300 + slot)
    bench.read(die, 8, 1, 0, 0, owner=310, rclass=RC_GC)
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 5, 6000, "five data outs")
    await bench.drain()
    host_reads = [c for c in bench.commands(die, CH_READ) if c["ppa"]["block"] == 4]
    assert len(host_reads) == 1, f"the host page was read {len(host_reads)} times"
    assert [c["rclass"] for c in bench.data_outs(die)] == [RC_HOST] * 4 + [RC_GC]
    dut._log.info("host page read once, GC data out at cycle %d", bench.data_outs(die)[-1]["cycle"])
    check_ready_dies(bench)
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_give_way_gc(dut):
    """A host page whose staging request is not taken gives way to a GC read, and
    its unsent slots are read again from the array."""
    bench = await setup(dut)
    die = 3
    bench.stage_blocked = True
    await fill_staging_path(bench, die)
    bench.read(die, 2, 6, 0, 0, owner=501)
    bench.read(die, 2, 6, 0, 1, owner=502)
    await bench.wait_for(lambda: bench.commands(die, CH_READ), 500, "host page read")
    await ClockCycles(dut.clk, T_READ + 100)
    assert bench.data_outs() == [], "no host data out may start without a staging slot"
    assert int(die_context(dut, die).state.value) == DIE_OUT_STAGE, "the die's request was taken"

    bench.read(die, 5, 1, 0, 0, owner=600, rclass=RC_GC)
    await bench.wait_for(lambda: int(die_context(dut, die).u_read.yield_gc.value) == 0
                         and int(die_context(dut, die).issue_queue.value) == 1, STAGE_WAIT_MAX + 400,
                         "the GC read to take the die")
    dut._log.info("die %d gave way to the GC read at cycle %d", die, bench.cycle)

    bench.stage_blocked = False
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 3, 6000, "GC and host data outs")
    await bench.drain()
    reads = bench.commands(die, CH_READ)
    assert [(c["ppa"]["block"], c["ppa"]["page"]) for c in reads] == [(2, 6), (5, 1), (2, 6)], \
        f"array reads {[(c['ppa']['block'], c['ppa']['page']) for c in reads]}"
    outs = bench.data_outs(die)
    assert [c["owner"] for c in outs] == [600, 501, 502]
    assert all(c["cycle"] > reads[2]["cycle"] for c in outs[1:])
    granted = {owner: slot for _, sclass, owner, slot in bench.stg_requests if sclass == SC_HOST_READ}
    assert all(c["stg"] == granted[c["owner"]] for c in outs[1:]), "a host data out used another read's slot"
    dut._log.info("host page read again at cycle %d, data outs %s", reads[2]["cycle"],
                  [(c["owner"], c["stg"]) for c in outs])
    check_ready_dies(bench)
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_give_way_gc_chain(dut):
    """A die in a cache-read chain whose staging request is not taken gives way to a
    GC read. The chain ends with 3Fh, and both groups go back in their order."""
    bench = await setup(dut)
    die = 1
    bench.stage_blocked = True
    await fill_staging_path(bench, die)
    bench.read(die, 4, 6, 0, 0, owner=701)
    bench.read(die, 4, 7, 0, 0, owner=702)
    await bench.wait_for(lambda: [c for c in bench.commands(die, CH_READ) if c["cache"]], 2000, "cache read of page 7")
    await ClockCycles(dut.clk, T_READ + 100)
    assert bench.data_outs() == [], "no host data out may start without a staging slot"

    bench.read(die, 9, 3, 1, 2, owner=710, rclass=RC_GC)
    await bench.wait_for(lambda: len([c for c in bench.commands(die, CH_READ) if c["cache"]]) == 2,
                         STAGE_WAIT_MAX + T_READ + 400, "3Fh at the end of the chain")
    cache = [c for c in bench.commands(die, CH_READ) if c["cache"]]
    assert [c["cw"] & 1 for c in cache] == [0, 1], f"chain not ended with 3Fh: {cache}"

    bench.stage_blocked = False
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 3, 6000, "GC and host data outs")
    await bench.drain()
    reads = [c for c in bench.commands(die, CH_READ) if c["cycle"] > cache[1]["cycle"]]
    pages = [(c["ppa"]["block"], c["ppa"]["page"], c["cache"]) for c in reads]
    dut._log.info("reads after the chain ended (block, page, cache): %s", pages)
    assert pages[0] == (9, 3, 0), "the GC read did not take the die first"
    plain_again = [(block, page) for block, page, cache in pages[1:] if not cache]
    assert pages[1] == (4, 6, 0) and plain_again in ([(4, 6)], [(4, 6), (4, 7)]), \
        f"host pages read again as {pages[1:]}"
    outs = bench.data_outs(die)
    assert [c["owner"] for c in outs] == [710, 701, 702]
    assert outs[1]["cycle"] > reads[1]["cycle"] and outs[2]["cycle"] > reads[2]["cycle"]
    check_ready_dies(bench)
    await check_pool_idle(bench)


def page_reads(bench, die):
    return [(c["ppa"]["block"], c["ppa"]["page"], c["cache"]) for c in bench.commands(die, CH_READ)]


async def hold_host_grants(bench, die, owner):
    """Hold host-read grants and wait until the die's request for the owner's slot is taken."""
    bench.held_classes.add(SC_HOST_READ)
    await bench.wait_for(lambda: host_requests(bench, {owner}), T_READ + 400, "host slot request")
    await ClockCycles(bench.dut.clk, 20)
    assert bench.data_outs() == [], "no host data out may start without a staging slot"
    assert int(die_context(bench.dut, die).state.value) == DIE_OUT_GRANT, "the die does not wait for its grant"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_give_way_gc_taken(dut):
    """A host page whose staging request is taken but not granted gives way to a GC read. The
    GC slot is granted ahead of the host slot, the host grant that arrives during the GC read
    is kept for the host op it was asked for, and the host page is read again."""
    bench = await setup(dut)
    die = 4
    bench.read(die, 2, 6, 0, 0, owner=521)
    bench.read(die, 2, 6, 0, 1, owner=522)
    await hold_host_grants(bench, die, 521)

    # Queue the GC read and release the host grant once its page read is sent
    bench.read(die, 5, 1, 0, 0, owner=620, rclass=RC_GC)
    await bench.wait_for(lambda: (5, 1, 0) in page_reads(bench, die), STAGE_WAIT_MAX + 400, "GC page read")
    gc_requests = [entry for entry in bench.stg_requests if entry[1] == SC_GC]
    dut._log.info("die %d gave way with its request taken, GC page read at cycle %d, GC slot %s", die, bench.cycle,
                  [entry[3] for entry in gc_requests])
    bench.held_classes.clear()
    await bench.wait_for(lambda: int(die_context(dut, die).u_held.spare_valid.value), T_READ, "host grant kept")
    dut._log.info("host grant kept at cycle %d while the GC read is busy", bench.cycle)

    await bench.wait_for(lambda: len(bench.data_outs(die)) == 3, 6000, "GC and host data outs")
    await bench.drain()
    reads = page_reads(bench, die)
    assert reads == [(2, 6, 0), (5, 1, 0), (2, 6, 0)], f"array reads {reads}"
    outs = bench.data_outs(die)
    assert [c["owner"] for c in outs] == [620, 521, 522], f"data outs {[c['owner'] for c in outs]}"
    granted = {owner: slot for _, sclass, owner, slot in bench.stg_requests}
    assert all(c["stg"] == granted[c["owner"]] for c in outs), "a data out used another read's slot"
    assert len(host_requests(bench, {521})) == 1, "the kept host slot was asked for again"
    dut._log.info("data outs %s", [(c["owner"], c["stg"]) for c in outs])
    check_ready_dies(bench)
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_give_way_gc_chain_taken(dut):
    """A die in a cache-read chain whose staging request is taken but not granted gives way
    to two GC reads in turn. The host grant arrives only after the GC reads, and the kept
    slot moves the first op of the chain when its page is read again."""
    bench = await setup(dut)
    die = 7
    bench.read(die, 4, 6, 0, 0, owner=731)
    bench.read(die, 4, 7, 0, 0, owner=732)
    await bench.wait_for(lambda: [read for read in page_reads(bench, die) if read[2]], 2000, "cache read of page 7")
    await hold_host_grants(bench, die, 731)

    # Two GC reads of different pages, each displacing the waiting chain
    bench.read(die, 9, 3, 1, 2, owner=740, rclass=RC_GC)
    bench.read(die, 9, 4, 1, 2, owner=741, rclass=RC_GC)
    await bench.wait_for(lambda: len([c for c in bench.data_outs(die) if c["rclass"] == RC_GC]) == 2,
                         4 * (STAGE_WAIT_MAX + T_READ) + 2000, "both GC data outs")
    reads = page_reads(bench, die)
    dut._log.info("GC data outs done at cycle %d with host grants held, array reads %s", bench.cycle, reads)
    cache = [c["cw"] & 1 for c in bench.commands(die, CH_READ) if c["cache"]]
    assert cache[:2] == [0, 1], f"chain not ended with 3Fh: {cache}"
    bench.held_classes.clear()

    await bench.wait_for(lambda: len(bench.data_outs(die)) == 4, 6000, "host data outs")
    await bench.drain()
    outs = bench.data_outs(die)
    assert [c["owner"] for c in outs] == [740, 741, 731, 732], f"data outs {[c['owner'] for c in outs]}"
    granted = {owner: slot for _, sclass, owner, slot in bench.stg_requests}
    assert all(c["stg"] == granted[c["owner"]] for c in outs), "a data out used another read's slot"
    assert len(host_requests(bench, {731})) == 1, "the kept host slot was asked for again"
    dut._log.info("array reads %s, data outs %s", page_reads(bench, die), [(c["owner"], c["stg"]) for c in outs])
    check_ready_dies(bench)
    await check_pool_idle(bench)
