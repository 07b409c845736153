# Op pool requeue tests

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from test_dsched_unit import make_ppa, split_ppa

WATCHDOG_US = 400

DIES = 8
RC_HOST = 0
RC_GC = 1

SVC_ISSUE_READ = 0
SVC_ISSUE_GC = 1
SVC_POP_GROUP = 2
SVC_REQUEUE = 6

# Cycles from a read's acceptance until its join is decided
INTAKE_SETTLE = 12




class PoolBench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.reads = deque()
        self.services = deque()
        self.requeues = deque()
        self.frees = deque()
        self.answers = [deque() for _ in range(DIES)]

    # Queue requests for the cycle loop
    def read(self, die, block, page, plane, slot, lpn, rclass=RC_HOST):
        self.reads.append({"ppa": make_ppa(block, page, plane, slot, die), "lpn": lpn, "rclass": rclass})

    def free(self, op):
        self.frees.append(op)

    async def service(self, kind, die, group=0):
        self.services.append((kind, die, group))
        return await self.answer(die)

    async def requeue(self, die, group, live, op, key, planes):
        self.requeues.append({"die": die, "group": group, "live": live, "op": op, "key": key, "planes": planes})
        return await self.answer(die)

    async def answer(self, die):
        start = self.cycle
        while not self.answers[die]:
            assert self.cycle - start < 200, f"die {die}: no answer from the pool"
            await FallingEdge(self.dut.clk)
        return self.answers[die].popleft()

    async def settle(self, cycles=INTAKE_SETTLE):
        await self.wait_for(lambda: not self.reads, 2000, "reads to enter the pool")
        await ClockCycles(self.dut.clk, cycles)

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            assert self.cycle - start <= limit, f"timed out after {limit} cycles waiting for {what}"
            await FallingEdge(self.dut.clk)

    # Drive the request ports and collect the answers, one cycle at a time
    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            read = self.reads[0] if self.reads else None
            dut.rd_valid.value = int(read is not None)
            if read:
                dut.rd_rclass.value = read["rclass"]
                dut.rd_owner.value = read["lpn"] & 0x3FF
                dut.rd_lpn.value = read["lpn"]
                dut.rd_ppa.value = read["ppa"]
            service = self.services[0] if self.services else None
            dut.sv_valid.value = int(service is not None)
            if service:
                dut.sv_kind.value, dut.sv_die.value, dut.sv_group.value = service
            requeue = self.requeues[0] if self.requeues else None
            dut.rq_valid.value = int(requeue is not None)
            if requeue:
                key = requeue["key"]
                dut.rq_die.value = requeue["die"]
                dut.rq_group.value = requeue["group"]
                dut.rq_live.value = int(requeue["live"])
                dut.rq_op_valid.value = int(requeue["op"] is not None)
                dut.rq_op.value = requeue["op"] or 0
                dut.rq_rclass.value = key["rclass"]
                dut.rq_owner.value = key["owner"]
                dut.rq_block.value = key["block"]
                dut.rq_page.value = key["page"]
                dut.rq_offset.value = 0
                dut.rq_planes.value = requeue["planes"]
            dut.fr_valid.value = int(bool(self.frees))
            if self.frees:
                dut.fr_op.value = self.frees[0]

            await ReadOnly()
            self.cycle += 1
            if read and dut.rd_ready.value:
                self.reads.popleft()
            if service and dut.sv_ready.value:
                self.services.popleft()
            if requeue and dut.rq_ready.value:
                self.requeues.popleft()
            if self.frees:
                self.frees.popleft()
            if dut.rs_valid.value:
                die = int(dut.rs_die.value)
                self.answers[die].append({
                    "kind": int(dut.rs_kind.value),
                    "group": int(dut.rs_group.value),
                    "rclass": int(dut.rs_rclass.value),
                    "owner": int(dut.rs_owner.value),
                    "block": int(dut.rs_block.value),
                    "page": int(dut.rs_page.value),
                    "planes": int(dut.rs_planes.value),
                    "count": int(dut.rs_count.value),
                    "op": int(dut.rs_op.value),
                    "lpn": int(dut.rs_lpn.value),
                    "ppa": split_ppa(int(dut.rs_ppa.value)),
                })

    # Die context steps
    async def issue(self, die, kind=SVC_ISSUE_READ):
        answer = await self.service(kind, die)
        assert answer["kind"] == kind
        return answer

    async def pop(self, die, group):
        answer = await self.service(SVC_POP_GROUP, die, group)
        assert answer["kind"] == SVC_POP_GROUP
        return answer

    async def pop_all(self, die, group):
        """Pop and free the rest of a group, returning the LPNs in order."""
        lpns = []
        while True:
            answer = await self.pop(die, group["group"])
            assert answer["ppa"]["die"] == die
            assert (answer["ppa"]["block"], answer["ppa"]["page"]) == (group["block"], group["page"]), \
                f"die {die}: op of page {answer['ppa']} popped from group of page {group['page']}"
            lpns.append(answer["lpn"])
            self.free(answer["op"])
            if answer["count"] == 0:
                return lpns

    async def serve(self, die, groups):
        """Issue and empty the next groups of the read queue, returning their pages and LPNs."""
        order = []
        for _ in range(groups):
            group = await self.issue(die)
            order.append((group["page"], await self.pop_all(die, group)))
        return order

    async def give_way(self, die, group, popped, remaining):
        """Hand back a group with its popped op, as a die whose data out gives way."""
        key = {"rclass": group["rclass"], "owner": group["owner"], "block": group["block"], "page": group["page"]}
        planes = 1 << popped["ppa"]["plane"] if popped else 0
        answer = await self.requeue(die, group["group"], remaining != 0, popped["op"] if popped else None, key,
                                    planes)
        assert answer["kind"] == SVC_REQUEUE
        return answer

    async def check_idle(self):
        await ClockCycles(self.dut.clk, 20)
        pool = self.dut.u_dut
        assert int(pool.u_free_ops.stored.value) == int(pool.u_free_ops.fresh.value), "ops still held"
        assert int(pool.u_free_groups.stored.value) == int(pool.u_free_groups.fresh.value), "groups still held"
        assert int(self.dut.q_read.value) == 0 and int(self.dut.q_gc.value) == 0, "queues not empty"


async def setup(dut):
    dut.rst_n.value = 0
    dut.age_limit.value = 4000
    for name in ("rd_valid", "sv_valid", "rq_valid", "fr_valid"):
        getattr(dut, name).value = 0
    Clock(dut.clk, 10, unit="ns").start()
    await ClockCycles(dut.clk, 5)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench = PoolBench(dut)
    cocotb.start_soon(bench.run())
    await ClockCycles(dut.clk, 5)
    return bench


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_requeue_live_group(dut):
    """A displaced group with ops left goes back in front of the read that displaced it."""
    bench = await setup(dut)
    die = 1
    for slot in range(3):
        bench.read(die, 5, 10, 0, slot, 100 + slot)
    bench.read(die, 5, 20, 0, 0, 200)
    await bench.settle()

    group = await bench.issue(die)
    assert (group["page"], group["count"]) == (10, 3), group
    first = await bench.pop(die, group["group"])
    bench.free(first["op"])
    held = await bench.pop(die, group["group"])
    assert (first["lpn"], held["lpn"], held["count"]) == (100, 101, 1)
    dut._log.info("die %d: group %d holds op %d when it gives way", die, group["group"], held["op"])

    displacer = await bench.issue(die)
    assert displacer["page"] == 20
    back = await bench.give_way(die, group, held, held["count"])
    assert (back["group"], back["count"]) == (group["group"], 2), back

    assert await bench.pop_all(die, displacer) == [200]
    again = await bench.issue(die)
    assert (again["group"], again["page"], again["count"]) == (group["group"], 10, 2), again
    assert await bench.pop_all(die, again) == [101, 102]
    await bench.check_idle()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_requeue_released_group(dut):
    """A group whose last op was popped comes back as a new group that still takes joins."""
    bench = await setup(dut)
    die = 2
    bench.read(die, 7, 3, 1, 2, 300)
    await bench.settle()

    group = await bench.issue(die)
    held = await bench.pop(die, group["group"])
    assert (held["lpn"], held["count"]) == (300, 0)
    back = await bench.give_way(die, group, held, 0)
    assert (back["count"], back["planes"], back["page"]) == (1, 0b10, 3), back
    dut._log.info("die %d: released group %d came back as group %d", die, group["group"], back["group"])
    assert int(dut.q_read.value) >> die & 1

    # The requeued group is the open tail of an empty queue
    bench.read(die, 7, 3, 0, 0, 301)
    bench.read(die, 7, 4, 0, 0, 310)
    await bench.settle()

    again = await bench.issue(die)
    assert (again["group"], again["count"], again["planes"]) == (back["group"], 2, 0b11), again
    assert await bench.pop_all(die, again) == [300, 301]
    behind = await bench.issue(die)
    assert await bench.pop_all(die, behind) == [310]
    await bench.check_idle()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_requeue_cache_chain(dut):
    """Both groups of a cache-read chain go back in their order behind a GC read."""
    bench = await setup(dut)
    die = 3
    bench.read(die, 9, 4, 0, 0, 400)
    bench.read(die, 9, 4, 0, 1, 401)
    bench.read(die, 9, 5, 0, 0, 410)
    await bench.settle()

    current = await bench.issue(die)
    first = await bench.pop(die, current["group"])
    bench.free(first["op"])
    held = await bench.pop(die, current["group"])
    assert held["count"] == 0
    following = await bench.issue(die)
    assert following["page"] == 5

    # A GC read arrives and the die gives way
    bench.read(die, 30, 9, 0, 0, 490, rclass=RC_GC)
    await bench.settle()
    await bench.give_way(die, following, None, following["count"])
    back = await bench.give_way(die, current, held, 0)
    gc = await bench.issue(die, SVC_ISSUE_GC)
    assert await bench.pop_all(die, gc) == [490]

    # A read for the chain's next page joins it, and one for the first page queues behind
    bench.read(die, 9, 5, 0, 1, 411)
    bench.read(die, 9, 4, 0, 2, 402)
    await bench.settle()
    order = await bench.serve(die, 3)
    assert order == [(4, [401]), (5, [410, 411]), (4, [402])], order
    assert back["count"] == 1
    await bench.check_idle()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_requeue_ends_issued_join(dut):
    """A requeued group is no longer the die's issued group, so a late read opens its own group."""
    bench = await setup(dut)
    die = 4
    bench.read(die, 11, 6, 0, 0, 600)
    bench.read(die, 11, 6, 0, 1, 601)
    await bench.settle()

    group = await bench.issue(die)
    held = await bench.pop(die, group["group"])
    assert (held["lpn"], held["count"]) == (600, 1)

    bench.read(die, 11, 12, 0, 0, 612)
    bench.read(die, 31, 2, 0, 0, 690, rclass=RC_GC)
    await bench.settle()
    back = await bench.give_way(die, group, held, held["count"])
    assert back["count"] == 2

    # Slot 3 of plane 0 would join the issued group, but the group is queued now
    bench.read(die, 11, 6, 0, 3, 603)
    await bench.settle()
    gc = await bench.issue(die, SVC_ISSUE_GC)
    assert await bench.pop_all(die, gc) == [690]
    order = await bench.serve(die, 3)
    assert order == [(6, [600, 601]), (12, [612]), (6, [603])], order
    await bench.check_idle()


async def random_die(bench, die, rng, delivered, stop):
    """Serve one die, giving way now and then with the op in hand."""
    dut = bench.dut
    requeues = 0
    while not stop():
        waiting_read = int(dut.q_read.value) >> die & 1
        waiting_gc = int(dut.q_gc.value) >> die & 1
        if not (waiting_read or waiting_gc):
            await FallingEdge(dut.clk)
            continue
        kind = SVC_ISSUE_GC if waiting_gc and (not waiting_read or rng.random() < 0.5) else SVC_ISSUE_READ
        group = await bench.issue(die, kind)
        assert group["count"] > 0

        # A chain's next group may go back before any pop
        if rng.random() < 0.1:
            await bench.give_way(die, group, None, group["count"])
            requeues += 1
            continue

        while True:
            answer = await bench.pop(die, group["group"])
            assert answer["ppa"]["die"] == die
            assert (answer["ppa"]["block"], answer["ppa"]["page"]) == (group["block"], group["page"])
            if rng.random() < 0.2:
                await bench.give_way(die, group, answer, answer["count"])
                requeues += 1
                break
            delivered.append(answer["lpn"])
            bench.free(answer["op"])
            await ClockCycles(dut.clk, rng.randrange(0, 4))
            if answer["count"] == 0:
                break
    dut._log.info("die %d gave way %d times", die, requeues)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_requeue_random(dut):
    """Random reads on every die with frequent give-ways: every read is served exactly once."""
    bench = await setup(dut)
    rng = random.Random(17)
    total = 1200
    lpns = []
    for lpn in range(total):
        die = rng.randrange(DIES)
        rclass = RC_GC if rng.random() < 0.2 else RC_HOST
        bench.read(die, rng.randrange(3), rng.randrange(4), rng.randrange(2), rng.randrange(4), lpn, rclass)
        lpns.append(lpn)
    delivered = []
    finished = [False]
    dies = [cocotb.start_soon(random_die(bench, die, random.Random(die), delivered, lambda: finished[0]))
            for die in range(DIES)]
    progress = 0
    while len(delivered) < total:
        if len(delivered) >= progress + 200:
            progress = len(delivered) // 200 * 200
            dut._log.info("%d of %d reads served", len(delivered), total)
        await ClockCycles(dut.clk, 50)
        assert bench.cycle < 150000, f"only {len(delivered)} of {total} reads served"
    finished[0] = True
    for task in dies:
        await task
    assert sorted(delivered) == lpns, "a read was lost or served twice"
    await bench.check_idle()
