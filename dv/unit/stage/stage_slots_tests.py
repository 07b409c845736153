# Staging slot allocator tests

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

WATCHDOG_US = 2000

SLOTS = 64
FREERS = 3
SLOT_W = 6
TAGS = 64

SC_HOST_READ = 0
SC_HOST_WRITE = 1
SC_GC = 2
SC_RECOV = 3
CLASS_NAMES = ("host read", "host write", "GC", "recovery")

# Waiting requests each class can hold at the CI size
WAIT_DEPTH = {SC_HOST_READ: 8, SC_HOST_WRITE: 4, SC_GC: 32, SC_RECOV: 4}

# Cycles a class under its minimum may wait for a free slot: the registered
# check, the cycle after a grant and the other port's turn
GRANT_LATENCY = 8

# Cycles a waiting slot may stay in the host-read class once the recovery
# class can take it: the notice register, the join and the class check
MOVE_LATENCY = 8
COUNT_W = SLOT_W + 1


class SlotBench:
    def __init__(self, dut, minimums):
        self.dut = dut
        self.minimums = list(minimums)
        self.cycle = 0
        self.requests = deque()
        self.fetches = deque()
        self.frees = deque()
        self.gc_frees = deque()
        self.grant_ready = 1.0
        self.rng = random.Random(5)
        self.free_tags = deque(range(TAGS))
        self.tag_class = {}
        self.waiting = [deque() for _ in range(4)]
        self.held = {}
        self.grants = []
        self.violations = []
        self.notices = deque()
        self.move_queue = []
        self.moves = []
        self.move_stall = 0
        self.notices_sent = 0
        self.released_waiting = 0

    def used(self, sclass):
        return sum(1 for held in self.held.values() if held[0] == sclass)

    def request(self, sclass, owner):
        """Queue a scheduler request and return its tag."""
        tag = self.free_tags.popleft()
        self.tag_class[tag] = sclass
        self.requests.append((sclass, owner, tag))
        return tag

    def in_flight(self, sclass):
        return len(self.waiting[sclass]) + sum(1 for request in self.requests if request[0] == sclass)

    def release(self, slot, gc_port=False):
        (self.gc_frees if gc_port else self.frees).append(slot)

    def notice(self, slot):
        """Report a codeword of the slot taken into recovery."""
        self.notices.append(slot)

    def recovery_can_take(self):
        used = [self.used(c) for c in range(4)]
        free = SLOTS - len(self.held)
        reserve = sum(max(0, self.minimums[o] - used[o]) for o in range(4) if o != SC_RECOV)
        return used[SC_RECOV] < self.minimums[SC_RECOV] or free > reserve

    def check_move(self, slot):
        """A move takes the oldest waiting slot, and only when the recovery class can take one."""
        if not self.move_queue or self.move_queue[0] != slot:
            self.violations.append(f"cycle {self.cycle}: slot {slot} moved, oldest waiting {self.move_queue[:3]}")
        if not self.recovery_can_take():
            self.violations.append(f"cycle {self.cycle}: slot {slot} moved with the recovery class full")
        if slot in self.move_queue:
            self.move_queue.remove(slot)
        owner = self.held.get(slot, (None, None))[1]
        self.held[slot] = (SC_RECOV, owner)
        self.moves.append((self.cycle, slot))

    def check_take(self, sclass, slot, owner, source):
        """A slot is never handed out twice, and every class keeps its minimum in reserve."""
        if slot in self.held:
            self.violations.append(f"cycle {self.cycle}: slot {slot} handed to {source} while held by "
                                   f"{self.held[slot]}")
        used = [self.used(c) for c in range(4)]
        free = SLOTS - len(self.held)
        if used[sclass] >= self.minimums[sclass]:
            reserve = sum(max(0, self.minimums[o] - used[o]) for o in range(4) if o != sclass)
            if free - 1 < reserve:
                self.violations.append(f"cycle {self.cycle}: {CLASS_NAMES[sclass]} took slot {slot} with "
                                       f"{free} free and {reserve} held for the other minimums")
        self.held[slot] = (sclass, owner)
        self.grants.append((self.cycle, sclass, slot, owner, source))

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            request = self.requests[0] if self.requests else None
            dut.ext_valid.value = int(request is not None)
            if request:
                dut.ext_class.value, dut.ext_owner.value, dut.ext_tag.value = request
            fetch = self.fetches[0] if self.fetches else None
            dut.fetch_valid.value = int(fetch is not None)
            if fetch is not None:
                dut.fetch_owner.value = fetch
            ready = int(self.rng.random() < self.grant_ready)
            dut.grant_ready.value = ready
            releases = [self.frees.popleft() for _ in range(min(FREERS, len(self.frees)))]
            valid = 0
            packed = 0
            for index, slot in enumerate(releases):
                valid |= 1 << index
                packed |= slot << (index * SLOT_W)
            dut.free_valid.value = valid
            dut.free_slot.value = packed
            gc_release = self.gc_frees.popleft() if self.gc_frees else None
            dut.gc_free_valid.value = int(gc_release is not None)
            dut.gc_free_slot.value = gc_release or 0
            notice = self.notices.popleft() if self.notices else None
            dut.move_valid.value = int(notice is not None)
            self.notices_sent += int(notice is not None)
            dut.move_slot.value = notice or 0

            await ReadOnly()
            self.cycle += 1
            if request and dut.ext_ready.value:
                self.requests.popleft()
                self.waiting[request[0]].append(request)
            if dut.grant_valid.value and ready:
                tag = int(dut.grant_tag.value)
                slot = int(dut.grant_slot.value)
                sclass = self.tag_class.pop(tag, None)
                if sclass is None or not self.waiting[sclass] or self.waiting[sclass][0][2] != tag:
                    expected = [list(q)[:1] for q in self.waiting]
                    self.violations.append(f"cycle {self.cycle}: grant with tag {tag}, heads {expected}")
                else:
                    _, owner, _ = self.waiting[sclass].popleft()
                    self.free_tags.append(tag)
                    self.check_take(sclass, slot, owner, f"tag {tag}")
            if fetch is not None and dut.fetch_ready.value:
                self.fetches.popleft()
                self.check_take(SC_HOST_WRITE, int(dut.fetch_slot.value), fetch, "fetch")
            if notice is not None and self.held.get(notice, (None,))[0] == SC_HOST_READ \
                    and notice not in self.move_queue:
                self.move_queue.append(notice)
            if int(dut.u_dut.take_move.value):
                self.check_move(int(dut.u_dut.move_head.value).bit_length() - 1)
                self.move_stall = 0
            elif self.move_queue and self.recovery_can_take() and not dut.grant_valid.value:
                self.move_stall += 1
                if self.move_stall == MOVE_LATENCY:
                    self.violations.append(f"cycle {self.cycle}: slot {self.move_queue[0]} not moved after "
                                           f"{MOVE_LATENCY} cycles with room in the recovery class")
            else:
                self.move_stall = 0
            for slot in releases + ([gc_release] if gc_release is not None else []):
                if slot not in self.held:
                    self.violations.append(f"cycle {self.cycle}: test released slot {slot} that is not held")
                self.held.pop(slot, None)
                if slot in self.move_queue:
                    self.move_queue.remove(slot)
                    self.released_waiting += 1

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            assert self.cycle - start <= limit, f"timed out after {limit} cycles waiting for {what}"
            await FallingEdge(self.dut.clk)

    def held_by(self, sclass):
        return sorted(slot for slot, held in self.held.items() if held[0] == sclass)

    def dut_used(self):
        value = int(self.dut.u_dut.used.value)
        return [(value >> (COUNT_W * sclass)) & ((1 << COUNT_W) - 1) for sclass in range(4)]

    def check(self):
        assert not self.violations, self.violations[:4]


async def setup(dut, minimums):
    bench = SlotBench(dut, minimums)
    dut.rst_n.value = 0
    for name, value in zip(("min_host_read", "min_host_write", "min_gc", "min_recov"), minimums):
        getattr(dut, name).value = value
    for name in ("ext_valid", "fetch_valid", "free_valid", "gc_free_valid", "move_valid"):
        getattr(dut, name).value = 0
    dut.grant_ready.value = 1
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    cocotb.start_soon(bench.run())
    await ClockCycles(dut.clk, 4)
    return bench


async def release_all(bench):
    """Release every slot, with those that waiting requests take meanwhile, and count the free slots."""
    for _ in range(100):
        for slot, held in list(bench.held.items()):
            if slot not in bench.frees and slot not in bench.gc_frees:
                bench.release(slot, gc_port=held[0] == SC_GC and slot % 2 == 0)
        await ClockCycles(bench.dut.clk, 10)
        if not (bench.held or bench.frees or bench.gc_frees or bench.requests or bench.fetches
                or any(bench.waiting)):
            break
    assert not bench.held and not any(bench.waiting) and not bench.fetches, \
        "requests still waiting with every slot released"
    await ClockCycles(bench.dut.clk, 4)
    assert int(bench.dut.u_dut.free_count.value) == SLOTS, "slots lost after every release"
    assert bench.dut_used() == [0, 0, 0, 0], f"class counts {bench.dut_used()} after every release"
    assert int(bench.dut.u_dut.move_wait.value) == 0, "a released slot still waits to move"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_class_waits_alone(dut):
    """A host read that waits for its class holds up no GC, recovery or host-write request."""
    minimums = (2, 2, 4, 2)
    bench = await setup(dut, minimums)
    limit = SLOTS - sum(minimums[1:])

    # Fill the host read share, with two more reads left waiting
    for index in range(limit + 2):
        await bench.wait_for(lambda: bench.in_flight(SC_HOST_READ) < WAIT_DEPTH[SC_HOST_READ], 100, "room")
        bench.request(SC_HOST_READ, index)
    await bench.wait_for(lambda: bench.used(SC_HOST_READ) == limit, 400, "the host read share")
    await ClockCycles(dut.clk, 20)
    assert bench.used(SC_HOST_READ) == limit and len(bench.waiting[SC_HOST_READ]) == 2
    dut._log.info("host reads hold %d slots and 2 wait", limit)

    # Other classes are answered around the waiting reads
    for index in range(minimums[SC_GC]):
        bench.request(SC_GC, 100 + index)
    bench.request(SC_RECOV, 200)
    bench.fetches.append(300)
    start = bench.cycle
    await bench.wait_for(lambda: bench.used(SC_GC) == minimums[SC_GC] and bench.used(SC_RECOV) == 1
                         and bench.used(SC_HOST_WRITE) == 1, 40, "GC, recovery and host write grants")
    dut._log.info("other classes granted within %d cycles", bench.cycle - start)
    assert len(bench.waiting[SC_HOST_READ]) == 2, "a host read took a slot kept for another class"

    # A released host read slot goes to the oldest waiting read
    waiting_tags = [request[2] for request in bench.waiting[SC_HOST_READ]]
    bench.release(bench.held_by(SC_HOST_READ)[0])
    await bench.wait_for(lambda: len(bench.waiting[SC_HOST_READ]) == 1, 40, "the first waiting host read")
    assert bench.waiting[SC_HOST_READ][0][2] == waiting_tags[1]
    bench.release(bench.held_by(SC_GC)[0], gc_port=True)
    await ClockCycles(dut.clk, 20)
    assert len(bench.waiting[SC_HOST_READ]) == 1, "a host read took the slot kept for GC"
    bench.release(bench.held_by(SC_HOST_READ)[0])
    await bench.wait_for(lambda: not bench.waiting[SC_HOST_READ], 40, "the second waiting host read")
    bench.check()
    await release_all(bench)
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_minimums_reserved(dut):
    """Each class under its minimum gets a slot at once, whatever the others hold or ask for."""
    minimums = (4, 3, 6, 5)
    bench = await setup(dut, minimums)

    # GC takes everything above the other minimums
    limit = SLOTS - (minimums[SC_HOST_READ] + minimums[SC_HOST_WRITE] + minimums[SC_RECOV])
    for index in range(limit + 3):
        await bench.wait_for(lambda: bench.in_flight(SC_GC) < WAIT_DEPTH[SC_GC], 200, "room")
        bench.request(SC_GC, index)
    await bench.wait_for(lambda: bench.used(SC_GC) == limit, 400, "the GC share")
    await ClockCycles(dut.clk, 20)
    assert bench.used(SC_GC) == limit, f"GC holds {bench.used(SC_GC)} of at most {limit}"

    # Every other class still reaches its minimum, one grant at a time
    for sclass in (SC_RECOV, SC_HOST_READ):
        for index in range(minimums[sclass]):
            bench.request(sclass, 400 + index)
            start = bench.cycle
            await bench.wait_for(lambda: bench.used(sclass) == index + 1, GRANT_LATENCY,
                                 f"{CLASS_NAMES[sclass]} grant {index + 1}")
            dut._log.info("%s grant %d after %d cycles", CLASS_NAMES[sclass], index + 1, bench.cycle - start)
    for index in range(minimums[SC_HOST_WRITE]):
        bench.fetches.append(500 + index)
    await bench.wait_for(lambda: bench.used(SC_HOST_WRITE) == minimums[SC_HOST_WRITE], 4 * GRANT_LATENCY,
                         "host write minimum")
    assert len(bench.held) == SLOTS and len(bench.waiting[SC_GC]) == 3

    # A released host read slot stays kept for the host read minimum
    bench.request(SC_RECOV, 600)
    await ClockCycles(dut.clk, 30)
    assert bench.used(SC_RECOV) == minimums[SC_RECOV]
    bench.release(bench.held_by(SC_HOST_READ)[0])
    await ClockCycles(dut.clk, 30)
    assert bench.used(SC_RECOV) == minimums[SC_RECOV] and bench.used(SC_GC) == limit, \
        "the slot kept for the host read minimum went to another class"
    bench.request(SC_HOST_READ, 700)
    await bench.wait_for(lambda: bench.used(SC_HOST_READ) == minimums[SC_HOST_READ], GRANT_LATENCY,
                         "the host read minimum")
    bench.check()
    await release_all(bench)
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_every_slot_returns(dut):
    """With no minimums one class can take all 64 slots, each once, and gets them again after release."""
    bench = await setup(dut, (0, 0, 0, 0))
    for _ in range(2):
        for index in range(SLOTS + 1):
            await bench.wait_for(lambda: bench.in_flight(SC_HOST_READ) < WAIT_DEPTH[SC_HOST_READ], 100, "room")
            bench.request(SC_HOST_READ, index)
        await bench.wait_for(lambda: len(bench.held) == SLOTS, 600, "all slots")
        await ClockCycles(dut.clk, 20)
        assert bench.held_by(SC_HOST_READ) == list(range(SLOTS)) and len(bench.waiting[SC_HOST_READ]) == 1
        dut._log.info("all %d slots granted, one request waits", SLOTS)
        bench.release(5)
        await bench.wait_for(lambda: not bench.waiting[SC_HOST_READ], 40, "the waiting request")
        assert bench.held_by(SC_HOST_READ) == list(range(SLOTS))
        await release_all(bench)
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_random_classes(dut):
    """Random requests of every class with random holds and back-pressure on the grant port."""
    minimums = (10, 10, 18, 8)
    bench = await setup(dut, minimums)
    bench.grant_ready = 0.8
    rng = random.Random(11)
    hold_until = {}
    owner = 0
    for step in range(6000):
        for sclass in (SC_HOST_READ, SC_HOST_WRITE, SC_GC, SC_RECOV):
            if rng.random() < (0.05 if sclass == SC_HOST_WRITE else 0.15) and bench.in_flight(sclass) < WAIT_DEPTH[sclass] and bench.free_tags:
                bench.request(sclass, owner)
                owner = (owner + 1) % 1024
        if rng.random() < 0.1 and len(bench.fetches) < 2:
            bench.fetches.append(owner)
            owner = (owner + 1) % 1024
        for slot in list(bench.held):
            if slot not in hold_until:
                hold_until[slot] = bench.cycle + rng.randrange(20, 400)
            elif bench.cycle >= hold_until[slot] and slot not in bench.frees and slot not in bench.gc_frees:
                del hold_until[slot]
                bench.release(slot, gc_port=bench.held[slot][0] == SC_GC and rng.random() < 0.5)
        if step % 1000 == 999:
            dut._log.info("cycle %d: %d grants, %d slots held, waiting %s", bench.cycle, len(bench.grants),
                          len(bench.held), [len(q) for q in bench.waiting])
        await FallingEdge(dut.clk)
    bench.check()

    # Every waiting request is served once the holders let go
    bench.grant_ready = 1.0
    await release_all(bench)
    per_class = [sum(1 for grant in bench.grants if grant[1] == sclass) for sclass in range(4)]
    dut._log.info("grants per class: %s", per_class)
    assert all(per_class[sclass] > 100 for sclass in range(4)), per_class
    bench.check()


async def fill_host_reads(bench, count, extra):
    """Grant count host-read slots and leave extra requests waiting."""
    for index in range(count + extra):
        await bench.wait_for(lambda: bench.in_flight(SC_HOST_READ) < WAIT_DEPTH[SC_HOST_READ], 100, "room")
        bench.request(SC_HOST_READ, index)
    await bench.wait_for(lambda: bench.used(SC_HOST_READ) == count, 400, f"{count} host-read slots")
    await ClockCycles(bench.dut.clk, 20)
    assert bench.used(SC_HOST_READ) == count and len(bench.waiting[SC_HOST_READ]) == extra


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_move_at_once(dut):
    """A failed slot moves to the recovery class at once and the host-read class grants the slot it gave up."""
    minimums = (16, 16, 24, 8)
    bench = await setup(dut, minimums)
    await fill_host_reads(bench, 16, 2)
    dut._log.info("16 host-read slots held, 2 reads waiting")

    # Move one slot, and grant the next waiting read
    first = bench.held_by(SC_HOST_READ)[3]
    bench.notice(first)
    start = bench.cycle
    await bench.wait_for(lambda: len(bench.moves) == 1, MOVE_LATENCY, "the first move")
    dut._log.info("slot %d moved after %d cycles", first, bench.cycle - start)
    await bench.wait_for(lambda: len(bench.waiting[SC_HOST_READ]) == 1, GRANT_LATENCY, "the freed host-read slot")
    dut._log.info("freed host-read slot granted %d cycles after the notice", bench.cycle - start)
    assert bench.moves[0][1] == first

    # Notices of a moved slot and repeated notices move nothing more
    second = bench.held_by(SC_HOST_READ)[0]
    for slot in (first, second, second, first, second):
        bench.notice(slot)
    await ClockCycles(dut.clk, 30)
    assert [slot for _, slot in bench.moves] == [first, second], bench.moves
    assert not bench.waiting[SC_HOST_READ], "the second waiting read was not granted"
    await ClockCycles(dut.clk, 4)
    assert bench.dut_used() == [16, 0, 0, 2], bench.dut_used()
    dut._log.info("class counts %s after two moves", bench.dut_used())

    # A released moved slot leaves the recovery class
    bench.request(SC_HOST_READ, 50)
    bench.release(first)
    await ClockCycles(dut.clk, 30)
    assert bench.dut_used() == [16, 0, 0, 1], bench.dut_used()
    assert len(bench.waiting[SC_HOST_READ]) == 1, "a host read took the slot released by the recovery class"
    bench.release(bench.held_by(SC_HOST_READ)[0])
    await bench.wait_for(lambda: not bench.waiting[SC_HOST_READ], GRANT_LATENCY, "a released host-read slot")
    bench.check()
    await release_all(bench)
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_move_waits(dut):
    """Slots that find the recovery class full wait, and move oldest first as it empties."""
    minimums = (30, 16, 16, 2)
    bench = await setup(dut, minimums)
    await fill_host_reads(bench, 30, 2)

    # Four failures, of which two fit
    held = bench.held_by(SC_HOST_READ)
    order = [held[9], held[2], held[20], held[5]]
    for slot in order:
        bench.notice(slot)
    await bench.wait_for(lambda: len(bench.moves) == 2, 2 * MOVE_LATENCY, "two moves")
    await bench.wait_for(lambda: not bench.waiting[SC_HOST_READ], 2 * GRANT_LATENCY, "the freed host-read slots")
    await ClockCycles(dut.clk, 30)
    assert [slot for _, slot in bench.moves] == order[:2], bench.moves
    assert bench.move_queue == order[2:] and bench.dut_used() == [30, 0, 0, 2], bench.dut_used()
    dut._log.info("slots %s moved, %s wait", order[:2], order[2:])

    # Release of a moved slot lets the oldest waiting slot move
    bench.release(order[0])
    await bench.wait_for(lambda: len(bench.moves) == 3, MOVE_LATENCY, "the third move")
    assert bench.moves[2][1] == order[2]
    dut._log.info("slot %d moved after a recovery slot was released", order[2])

    # A waiting slot released before its move leaves the queue
    bench.release(order[3])
    await ClockCycles(dut.clk, 10)
    bench.release(order[1])
    await ClockCycles(dut.clk, 30)
    assert len(bench.moves) == 3 and not bench.move_queue
    assert bench.dut_used() == [28, 0, 0, 1], bench.dut_used()
    dut._log.info("class counts %s after the waiting slot was released", bench.dut_used())

    # A slot released while waiting and granted again queues behind newer failures
    bench.request(SC_HOST_READ, 60)
    await bench.wait_for(lambda: bench.used(SC_HOST_READ) == 29, 2 * GRANT_LATENCY, "a host-read slot")
    held = bench.held_by(SC_HOST_READ)
    bench.notice(held[0])
    await bench.wait_for(lambda: len(bench.moves) == 4, MOVE_LATENCY, "the fourth move")
    bench.notice(held[1])
    bench.notice(held[2])
    await ClockCycles(dut.clk, 10)
    assert bench.move_queue == [held[1], held[2]]
    bench.release(held[1])
    await ClockCycles(dut.clk, 10)
    bench.notice(held[3])
    bench.request(SC_HOST_READ, 61)
    await bench.wait_for(lambda: bench.used(SC_HOST_READ) == 28, 2 * GRANT_LATENCY, "the released slot again")
    assert bench.grants[-1][2] == held[1], f"granted slot {bench.grants[-1][2]}, expected {held[1]}"
    bench.notice(held[1])
    await ClockCycles(dut.clk, 10)
    assert bench.move_queue == [held[2], held[3], held[1]], bench.move_queue
    for index, slot in enumerate((order[2], held[0], held[2])):
        bench.release(slot)
        await bench.wait_for(lambda: len(bench.moves) == 5 + index, MOVE_LATENCY, f"move {5 + index}")
    assert [slot for _, slot in bench.moves[4:]] == [held[2], held[3], held[1]], bench.moves
    dut._log.info("slots %s moved in the order of their notices", [held[2], held[3], held[1]])
    bench.check()
    await release_all(bench)
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_move_shared(dut):
    """Above its minimum the recovery class takes failed slots while a shared slot is free."""
    minimums = (8, 8, 8, 2)
    bench = await setup(dut, minimums)
    await fill_host_reads(bench, 40, 0)
    held = bench.held_by(SC_HOST_READ)
    for slot in held[:4]:
        bench.notice(slot)
    await bench.wait_for(lambda: len(bench.moves) == 4, 4 * MOVE_LATENCY, "four moves")
    await ClockCycles(dut.clk, 10)
    assert bench.dut_used() == [36, 0, 0, 4], bench.dut_used()
    dut._log.info("recovery class holds 4 slots, 2 of them shared")

    # GC takes the rest of the shared slots, so the next failure waits
    for index in range(16):
        bench.request(SC_GC, 100 + index)
    await bench.wait_for(lambda: bench.used(SC_GC) == 16, 200, "the GC share")
    await ClockCycles(dut.clk, 20)
    assert bench.used(SC_GC) == 16 and len(bench.waiting[SC_GC]) == 0
    bench.notice(held[4])
    await ClockCycles(dut.clk, 30)
    assert len(bench.moves) == 4 and bench.move_queue == [held[4]]
    bench.release(bench.held_by(SC_GC)[0], gc_port=True)
    await bench.wait_for(lambda: len(bench.moves) == 5, MOVE_LATENCY, "the move into the released shared slot")
    dut._log.info("slot %d moved once a shared slot was free", held[4])
    bench.check()
    await release_all(bench)
    bench.check()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_random_moves(dut):
    """Random requests, holds and recovery notices at the reset minimums."""
    minimums = (16, 16, 24, 8)
    bench = await setup(dut, minimums)
    bench.grant_ready = 0.8
    rng = random.Random(23)
    hold_until = {}
    owner = 0
    for step in range(8000):
        for sclass, chance in ((SC_HOST_READ, 0.2), (SC_HOST_WRITE, 0.03), (SC_GC, 0.08), (SC_RECOV, 0.01)):
            if rng.random() < chance and bench.in_flight(sclass) < WAIT_DEPTH[sclass] and bench.free_tags:
                bench.request(sclass, owner)
                owner = (owner + 1) % 1024
        if rng.random() < 0.05 and len(bench.fetches) < 2:
            bench.fetches.append(owner)
            owner = (owner + 1) % 1024

        # Fail a codeword of a held host-read slot now and then
        if rng.random() < 0.04 and not bench.notices:
            candidates = [slot for slot in bench.held_by(SC_HOST_READ)
                          if slot not in bench.frees and slot in hold_until]
            if candidates:
                slot = rng.choice(candidates)
                bench.notice(slot)
                hold_until[slot] = max(hold_until[slot], bench.cycle + rng.randrange(200, 1500))

        for slot in list(bench.held):
            if slot not in hold_until:
                hold_until[slot] = bench.cycle + rng.randrange(20, 400)
            elif bench.cycle >= hold_until[slot] and slot not in bench.frees and slot not in bench.gc_frees:
                del hold_until[slot]
                bench.release(slot, gc_port=bench.held[slot][0] == SC_GC and rng.random() < 0.5)
        if step % 2000 == 1999:
            dut._log.info("cycle %d: %d grants, %d moves, %d waiting to move, classes %s", bench.cycle,
                          len(bench.grants), len(bench.moves), len(bench.move_queue),
                          [bench.used(c) for c in range(4)])
        await FallingEdge(dut.clk)
    bench.check()

    bench.grant_ready = 1.0
    await release_all(bench)
    dut._log.info("%d notices, %d moves, %d slots released while waiting", bench.notices_sent, len(bench.moves),
                  bench.released_waiting)
    assert len(bench.moves) > 50 and bench.released_waiting > 5, (len(bench.moves), bench.released_waiting)
    bench.check()
