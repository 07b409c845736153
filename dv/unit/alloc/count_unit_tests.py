"""anf_alloc_count_order and anf_alloc_count: queued increments ahead of completion decrements."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

MAX_AMOUNT = 31
READY_CYCLES = 200
DRAIN_CYCLES = 400
RANDOM_CYCLES = 4000
# Stay well below the count table's width (1,536 slots per superblock at CI size)
LEVEL_LIMIT = 400


class CountBench:
    """Drives the increment and decrement ports after each falling edge and checks every
    handshake in the settled second half of the cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.errors = []
        self.cycle = 0
        self.sent = {}
        self.applied = {}
        self.last_idle = {}
        self.meetings = 0
        self.pending_idle = None
        self.table_busy = False

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 1, unit="ns").start())
        for name in ("in_valid", "in_block", "in_amount", "done_valid", "done_block", "done_amount"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        self.blocks = int(dut.blocks.value)
        for _ in range(READY_CYCLES):
            await ReadOnly()
            if int(dut.ready.value):
                break
            await FallingEdge(dut.clk)
        else:
            raise AssertionError(f"the count table walk did not end within {READY_CYCLES} cycles")
        await FallingEdge(dut.clk)

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error("cycle %d: %s", self.cycle, text)
        self.errors.append(text)

    async def step(self):
        """Check this cycle's handshakes, then move to the next cycle. Returns (increment taken,
        decrement taken)."""
        dut = self.dut
        await ReadOnly()
        taken_in = bool(int(dut.in_valid.value) and int(dut.in_ready.value))
        taken_done = bool(int(dut.done_valid.value) and int(dut.done_ready.value))
        sb_fire = bool(int(dut.sb_valid.value) and int(dut.sb_ready.value))
        sb = (int(dut.sb_block.value), int(dut.sb_decrement.value), int(dut.sb_amount.value))
        self.table_busy = bool(int(dut.sb_valid.value)) or self.pending_idle is not None or sb_fire

        # Check the idle report of the write one cycle after each taken change
        if self.pending_idle is not None:
            block = self.pending_idle
            if int(dut.idle_valid.value) and int(dut.idle_block.value) != block:
                self.error(f"idle report for superblock {int(dut.idle_block.value)}, expected {block}")
            if int(dut.idle_valid.value):
                idle = int(dut.idle.value)
                if idle != (self.applied.get(block, 0) == 0):
                    self.error(f"superblock {block}: idle {idle} with count {self.applied.get(block, 0)}")
                self.last_idle[block] = idle
        self.pending_idle = None

        # Record what was offered and what reached the table
        if taken_in:
            block = int(dut.in_block.value)
            self.sent[block] = self.sent.get(block, 0) + int(dut.in_amount.value)
        if taken_done:
            block, amount = int(dut.done_block.value), int(dut.done_amount.value)
            self.sent[block] = self.sent.get(block, 0) - amount
            if not sb_fire or sb != (block, 1, amount):
                self.error(f"decrement of {amount} for superblock {block} taken, but the table took {sb} "
                           f"(fired {int(sb_fire)})")
        if int(dut.done_valid.value) and sb_fire and not sb[1]:
            self.meetings += 1
        if sb_fire:
            block, decrement, amount = sb
            self.applied[block] = self.applied.get(block, 0) + (-amount if decrement else amount)
            if self.applied[block] < 0:
                self.error(f"superblock {block}: count below zero")
            self.pending_idle = block
        await FallingEdge(dut.clk)
        self.cycle += 1
        return taken_in, taken_done

    async def drain(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.done_valid.value = 0
        for _ in range(DRAIN_CYCLES):
            await self.step()
            if not self.table_busy:
                return
        raise AssertionError(f"the count queue did not drain within {DRAIN_CYCLES} cycles")

    def check_counts(self):
        for block in sorted(set(self.sent) | set(self.applied)):
            if self.sent.get(block, 0) != self.applied.get(block, 0):
                self.error(f"superblock {block}: the ports changed the count by {self.sent.get(block, 0)}, "
                           f"the table by {self.applied.get(block, 0)}")
            if self.sent.get(block, 0) == 0 and self.last_idle.get(block, 1) != 1:
                self.error(f"superblock {block}: count back at zero, but its last report is not idle")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


@cocotb.test()
async def test_count_decrement_meets_queued_increment(dut):
    """A completion decrement offered while increments wait in the queue is taken only after
    them, and every superblock's count returns to zero with an idle report."""
    bench = CountBench(dut)
    await bench.start()

    # Commit an increment of superblock 1 alone
    dut.in_valid.value = 1
    dut.in_block.value = 1
    dut.in_amount.value = 5
    taken, _ = await bench.step()
    assert taken, "the first increment was not taken"
    await bench.drain()
    dut._log.info("superblock 1 holds 5 uncommitted slots")

    # Queue three increments of superblock 2 and offer the decrement behind the first
    dut.done_block.value = 1
    dut.done_amount.value = 5
    dut.in_block.value = 2
    dut.in_amount.value = 3
    pushed = 0
    for _ in range(DRAIN_CYCLES):
        dut.in_valid.value = int(pushed < 3)
        dut.done_valid.value = int(pushed > 0)
        taken_in, taken_done = await bench.step()
        pushed += int(taken_in)
        if taken_done:
            dut.done_valid.value = 0
            break
    else:
        raise AssertionError("the decrement was never taken")
    assert pushed == 3, f"only {pushed} increments were queued ahead of the decrement"
    dut.in_valid.value = 0
    await bench.drain()
    dut._log.info("decrement taken after %d increments, %d cycles where it met a queued increment", pushed,
                  bench.meetings)
    assert bench.meetings > 0, "the decrement never met a queued increment at the table"

    # Release superblock 2
    dut.done_valid.value = 1
    dut.done_block.value = 2
    dut.done_amount.value = 9
    for _ in range(DRAIN_CYCLES):
        _, taken_done = await bench.step()
        if taken_done:
            break
    else:
        raise AssertionError("the second decrement was never taken")
    await bench.drain()
    bench.check_counts()
    dut._log.info("counts %s, last idle reports %s", bench.applied, bench.last_idle)


@cocotb.test()
async def test_count_random_order(dut):
    """Random increments and decrements on every superblock, each decrement no larger than
    what was incremented before it, end with every count at zero and reported idle."""
    bench = CountBench(dut)
    await bench.start()
    rng = random.Random(3)
    offered = {}
    increment = None
    decrement = None
    for turn in range(RANDOM_CYCLES):
        if increment is None and rng.random() < 0.5:
            block = rng.randrange(bench.blocks)
            if offered.get(block, 0) + MAX_AMOUNT <= LEVEL_LIMIT:
                increment = (block, rng.randint(1, MAX_AMOUNT))
        if decrement is None and rng.random() < 0.4:
            choices = [block for block, amount in offered.items() if amount > 0]
            if choices:
                block = rng.choice(choices)
                decrement = (block, rng.randint(1, min(MAX_AMOUNT, offered[block])))
                offered[block] -= decrement[1]
        dut.in_valid.value = int(increment is not None)
        if increment is not None:
            dut.in_block.value, dut.in_amount.value = increment
        dut.done_valid.value = int(decrement is not None)
        if decrement is not None:
            dut.done_block.value, dut.done_amount.value = decrement
        taken_in, taken_done = await bench.step()
        if taken_in:
            offered[increment[0]] = offered.get(increment[0], 0) + increment[1]
            increment = None
        if taken_done:
            decrement = None
        if turn % 1000 == 999:
            dut._log.info("%d cycles, %d meetings of a decrement and a queued increment", turn + 1, bench.meetings)

    # Finish the offered handshakes, then return every count to zero
    while increment is not None or decrement is not None:
        dut.in_valid.value = int(increment is not None)
        dut.done_valid.value = int(decrement is not None)
        taken_in, taken_done = await bench.step()
        if taken_in:
            offered[increment[0]] = offered.get(increment[0], 0) + increment[1]
            increment = None
        if taken_done:
            decrement = None
    dut.in_valid.value = 0
    dut.done_valid.value = 0
    for block, amount in offered.items():
        while amount > 0:
            part = min(MAX_AMOUNT, amount)
            dut.done_valid.value = 1
            dut.done_block.value = block
            dut.done_amount.value = part
            for _ in range(DRAIN_CYCLES):
                _, taken_done = await bench.step()
                if taken_done:
                    break
            else:
                raise AssertionError(f"a decrement of superblock {block} was never taken")
            amount -= part
    await bench.drain()
    dut._log.info("%d meetings, counts %s", bench.meetings, {block: value for block, value in bench.applied.items()
                                                           if value})
    assert bench.meetings > 0, "no decrement met a queued increment"
    bench.check_counts()
