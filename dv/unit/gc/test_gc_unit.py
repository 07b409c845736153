"""GC count table and victim unit tests (cocotb)."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

FULL = os.environ.get("GC_FULL", "0") == "1"
BLOCKS = 4096 if FULL else 16
LEVELS = BLOCKS.bit_length() - 1
UNMAPPED = 0xFFFF_FFFF
TBL_VALID, TBL_ERASE, TBL_READS = 4, 5, 6
FLAGGED_BIT, PARKED_BIT = 32, 33
COUNT_MASK = (1 << 24) - 1
# Issue to root: count, score and tree stages, with margin
SETTLE = LEVELS + 16
# Simulated-time watchdog, about ten times the longest passing test of each size
WATCHDOG_US = 2000 if FULL else 300


def ppa_of(block, low):
    """A PPA in the block; the low 20 bits never make the all-ones unmapped value."""
    return (block << 20) | (low & 0x7FFFF)


class Model:
    """Counts and candidacy as the specification defines them."""

    def __init__(self):
        self.valid = [0] * BLOCKS
        self.erase = [0] * BLOCKS
        self.reads = [0] * BLOCKS
        self.flagged = [False] * BLOCKS
        self.parked = [False] * BLOCKS
        self.closed = [False] * BLOCKS
        self.idle = [True] * BLOCKS
        self.weight = 1
        self.limit = 1_000_000

    def candidate(self, block):
        parked = self.parked[block] and self.valid[block] != 0
        return self.closed[block] and self.idle[block] and not parked

    def victim(self):
        best = None
        for block in range(BLOCKS):
            if self.candidate(block):
                key = (self.valid[block] + self.weight * self.erase[block], block)
                if best is None or key < best:
                    best = key
        return best

    def read(self, block):
        if self.reads[block] < COUNT_MASK:
            self.reads[block] += 1
        if self.reads[block] >= self.limit:
            self.flagged[block] = True

    def entry(self, table, index):
        if index >= BLOCKS:
            return 0
        if table == TBL_VALID:
            return self.valid[index]
        if table == TBL_ERASE:
            return self.erase[index]
        return self.reads[index] | (self.flagged[index] << FLAGGED_BIT) | (self.parked[index] << PARKED_BIT)


class GcEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Model()
        self.lpns = {}
        self.next_lpn = 0
        self.pending_reads = []
        self.errors = []
        self.cycle = 0
        self.accepted = 0
        self.offered = 0
        self.responses = 0

    async def reset(self):
        dut = self.dut
        for name in ("vc_valid", "read_valid", "recov_read_valid", "closed_valid", "idle_valid", "tbl_wr_valid",
                     "tbl_rd_valid", "closed", "idle", "no_parity_valid"):
            getattr(dut, name).value = 0
        for name in ("vc_old", "vc_new", "read_ppa", "recov_read_ppa", "closed_block", "idle_block", "tbl_wr_table",
                     "tbl_wr_index", "tbl_wr_data", "tbl_rd_table", "tbl_rd_index", "no_parity_block",
                     "refetch_fail_valid", "refetch_fail_block"):
            getattr(dut, name).value = 0
        dut.wear_weight.value = self.model.weight
        dut.read_disturb_limit.value = self.model.limit
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        waited = 0
        while True:
            await RisingEdge(dut.clk)
            waited += 1
            if dut.init_done.value:
                break
            assert waited < BLOCKS + 16, "init_done did not rise after the walk"
        dut._log.info("init walk done after %d cycles", waited)
        return waited

    def idle_inputs(self):
        dut = self.dut
        dut.vc_valid.value = 0
        dut.read_valid.value = 0
        dut.recov_read_valid.value = 0
        dut.closed_valid.value = 0
        dut.idle_valid.value = 0
        dut.tbl_wr_valid.value = 0
        dut.tbl_rd_valid.value = 0

    async def step(self):
        """Let one rising edge pass, checking any window answer on the way."""
        await ReadOnly()
        accepted = bool(self.dut.vc_valid.value) and bool(self.dut.vc_ready.value)
        if self.dut.tbl_rsp_valid.value:
            self.check_response(int(self.dut.tbl_rsp_data.value))
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        self.cycle += 1
        for item in self.pending_reads:
            item[0] -= 1
        return accepted

    def check_response(self, data):
        if not self.pending_reads:
            self.errors.append(f"cycle {self.cycle}: window answer {data:#x} without a read")
            return
        _, table, index, expected = self.pending_reads.pop(0)
        self.responses += 1
        if data != expected:
            self.errors.append(f"cycle {self.cycle}: table {table} entry {index} reads {data:#x}, "
                               f"expected {expected:#x}")

    async def quiet(self, cycles):
        self.idle_inputs()
        for _ in range(cycles):
            await self.step()

    async def drain(self):
        """Wait for every window answer, which comes three cycles after its read."""
        await self.quiet(6)
        for item in self.pending_reads:
            self.errors.append(f"table {item[1]} entry {item[2]} got no answer")
        self.pending_reads.clear()

    async def window_write(self, table, index, data):
        self.idle_inputs()
        dut = self.dut
        dut.tbl_wr_valid.value = 1
        dut.tbl_wr_table.value = table
        dut.tbl_wr_index.value = index
        dut.tbl_wr_data.value = data
        if index < BLOCKS:
            if table == TBL_VALID:
                self.model.valid[index] = data & COUNT_MASK
            elif table == TBL_ERASE:
                self.model.erase[index] = data & 0xFFFF
            elif table == TBL_READS:
                self.model.reads[index] = data & COUNT_MASK
                self.model.flagged[index] = bool(data >> FLAGGED_BIT & 1)
                self.model.parked[index] = bool(data >> PARKED_BIT & 1)
        await self.step()
        dut.tbl_wr_valid.value = 0

    async def window_read(self, table, index):
        self.idle_inputs()
        dut = self.dut
        dut.tbl_rd_valid.value = 1
        dut.tbl_rd_table.value = table
        dut.tbl_rd_index.value = index
        self.pending_reads.append([8, table, index, self.model.entry(table, index)])
        await self.step()
        dut.tbl_rd_valid.value = 0

    async def check_victim(self, label):
        await self.quiet(SETTLE)
        await ReadOnly()
        expected = self.model.victim()
        valid = bool(self.dut.victim_valid.value)
        if expected is None:
            if valid:
                self.errors.append(f"{label}: victim {int(self.dut.victim_block.value)} offered, "
                                   "no candidate exists")
        else:
            seen = (int(self.dut.victim_score.value), int(self.dut.victim_block.value)) if valid else None
            if seen != expected:
                self.errors.append(f"{label}: victim (score, block) {seen}, brute force {expected}")
        await FallingEdge(self.dut.clk)

    def hot_block(self, hot):
        return self.rng.choice(hot) if self.rng.random() < 0.7 else self.rng.randrange(BLOCKS)

    def next_update(self, hot, open_block):
        """An update as the map would send it: the LPN's current PPA, then its new one."""
        rng = self.rng
        if self.lpns and rng.random() < 0.7:
            lpn = rng.choice(list(self.lpns)) if rng.random() < 0.5 else self.last_lpn_in(hot)
        else:
            lpn = self.next_lpn
            self.next_lpn += 1
        old = self.lpns.get(lpn, UNMAPPED)
        if rng.random() < 0.1:
            new = UNMAPPED
        else:
            block = open_block if rng.random() < 0.8 else self.hot_block(hot)
            new = ppa_of(block, rng.randrange(1 << 19))
        return lpn, old, new

    def last_lpn_in(self, hot):
        for lpn, ppa in self.lpns.items():
            if ppa >> 20 in hot:
                return lpn
        return next(iter(self.lpns))

    def apply_update(self, lpn, old, new):
        if old != UNMAPPED:
            self.model.valid[old >> 20] -= 1
        if new != UNMAPPED:
            self.model.valid[new >> 20] += 1
            self.lpns[lpn] = new
        else:
            self.lpns.pop(lpn, None)

    async def traffic(self, cycles, hot, open_block, vc_rate=0.9, read_rate=0.3, event_rate=0.2, recov_rate=0.15):
        """Random updates, host and recovery reads and allocator events, one cycle at a time. A recovery
        read often names the superblock of the host read beside it, or of the one before it."""
        dut = self.dut
        rng = self.rng
        offer = None
        last_idle = False
        for _ in range(cycles):
            if offer is None and rng.random() < vc_rate:
                offer = self.next_update(hot, open_block)
            if offer is not None:
                dut.vc_valid.value = 1
                dut.vc_old.value = offer[1]
                dut.vc_new.value = offer[2]
            else:
                dut.vc_valid.value = 0
            read = rng.random() < read_rate and bool(dut.read_ready.value)
            dut.read_valid.value = int(read)
            if read:
                block = self.hot_block(hot)
                dut.read_ppa.value = ppa_of(block, rng.randrange(1 << 19))
                self.model.read(block)
            recov = rng.random() < recov_rate and bool(dut.recov_read_ready.value)
            dut.recov_read_valid.value = int(recov)
            if recov:
                block = hot[0] if rng.random() < 0.5 else self.hot_block(hot)
                dut.recov_read_ppa.value = ppa_of(block, rng.randrange(1 << 19))
                self.model.read(block)
            closed_event = rng.random() < event_rate / 4
            dut.closed_valid.value = int(closed_event)
            if closed_event:
                block = self.hot_block(hot)
                state = rng.random() < 0.7
                dut.closed_block.value = block
                dut.closed.value = int(state)
                self.model.closed[block] = state
            # The allocator writes its counts at most every other cycle
            idle_event = not last_idle and rng.random() < event_rate
            last_idle = idle_event
            dut.idle_valid.value = int(idle_event)
            if idle_event:
                block = self.hot_block(hot)
                state = rng.random() < 0.6
                dut.idle_block.value = block
                dut.idle.value = int(state)
                self.model.idle[block] = state
            self.offered += offer is not None
            if await self.step():
                self.apply_update(*offer)
                self.accepted += 1
                offer = None
        dut.read_valid.value = 0
        dut.recov_read_valid.value = 0
        dut.closed_valid.value = 0
        dut.idle_valid.value = 0
        # Hold the last offer until it is taken
        while offer is not None:
            if await self.step():
                self.apply_update(*offer)
                self.accepted += 1
                offer = None
        dut.vc_valid.value = 0
        # Let queued reads reach the table before a window access
        await self.quiet(4)

    async def restore(self):
        """Firmware restore after reset: counts through the window, then matching map entries."""
        rng = self.rng
        for block in rng.sample(range(BLOCKS), min(BLOCKS, 12)):
            count = rng.randrange(1, 6)
            await self.window_write(TBL_VALID, block, count)
            for _ in range(count):
                self.lpns[self.next_lpn] = ppa_of(block, rng.randrange(1 << 19))
                self.next_lpn += 1
            await self.window_write(TBL_ERASE, block, rng.randrange(0, 40))


def finish(env):
    for text in env.errors[:10]:
        env.dut._log.error("%s", text)
    assert not env.errors, f"{len(env.errors)} mismatches"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    env = GcEnv(dut, seed)
    await env.reset()
    return env


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def init_walk(dut):
    """READY within the walk, every entry zero, no victim."""
    env = await start(dut, 0)
    await env.quiet(4)
    for index in list(range(min(BLOCKS, 32))) + [BLOCKS - 1, BLOCKS]:
        for table in (TBL_VALID, TBL_ERASE, TBL_READS):
            await env.window_read(table, index)
            await env.quiet(1)
    await env.drain()
    dut._log.info("checked %d window reads", env.responses)
    await env.check_victim("after reset")
    finish(env)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def back_to_back_hazards(dut):
    """Updates every cycle on two superblocks, old and new often equal, at one per cycle."""
    env = await start(dut, 7)
    hot = [3, 5]
    for block in hot:
        await env.window_write(TBL_VALID, block, 0)
    accepted = 0
    dut.vc_valid.value = 1
    rng = env.rng
    for _ in range(400):
        lpn, old, new = env.next_update(hot, rng.choice(hot))
        dut.vc_old.value = old
        dut.vc_new.value = new
        while not await env.step():
            pass
        env.apply_update(lpn, old, new)
        accepted += 1
    dut.vc_valid.value = 0
    dut._log.info("mixed new superblocks: %d updates accepted in %d cycles", accepted, env.cycle)

    # One open superblock takes one update per cycle
    await env.quiet(8)
    first = env.cycle
    dut.vc_valid.value = 1
    for _ in range(500):
        lpn, old, new = env.next_update(hot, 9 % BLOCKS)
        new = ppa_of(9 % BLOCKS, lpn)
        dut.vc_old.value = old
        dut.vc_new.value = new
        while not await env.step():
            pass
        env.apply_update(lpn, old, new)
    dut.vc_valid.value = 0
    cycles = env.cycle - first
    dut._log.info("one open superblock: 500 updates accepted in %d cycles", cycles)
    assert cycles <= 501, f"500 updates took {cycles} cycles"
    await env.quiet(8)
    for block in sorted(set(hot + [9 % BLOCKS])):
        await env.window_read(TBL_VALID, block)
    await env.drain()
    finish(env)


async def random_run(dut, seed, rounds):
    env = await start(dut, seed)
    await env.restore()
    await env.check_victim("after restore")
    hot = env.rng.sample(range(BLOCKS), min(BLOCKS, 6))
    for round_index in range(rounds):
        rng = env.rng
        open_block = rng.choice(hot)
        await env.traffic(rng.randrange(20, 200), hot, open_block)
        action = rng.random()
        if action < 0.3:
            for _ in range(4):
                table = rng.choice((TBL_VALID, TBL_ERASE, TBL_READS))
                if table == TBL_READS:
                    await env.quiet(8)
                await env.window_read(table, env.hot_block(hot))
        elif action < 0.45:
            block = env.hot_block(hot)
            await env.window_write(TBL_ERASE, block, rng.randrange(0, 1 << 16))
        elif action < 0.55:
            block = env.hot_block(hot)
            parked = rng.random() < 0.5
            await env.window_write(TBL_READS, block, rng.randrange(0, 50) | (parked << PARKED_BIT))
        elif action < 0.6:
            env.model.weight = rng.randrange(0, 256)
            dut.wear_weight.value = env.model.weight
            await env.quiet(2 * BLOCKS + 8)
        elif action < 0.65:
            env.model.limit = rng.randrange(0, 40)
            dut.read_disturb_limit.value = env.model.limit
            await env.quiet(2)
        await env.drain()
        await env.check_victim(f"round {round_index}")
        if round_index % 10 == 0:
            dut._log.info("round %d: %d of %d offered cycles accepted, %d window answers, victim %s",
                          round_index, env.accepted, env.offered, env.responses, env.model.victim())
    await env.quiet(8)
    for block in range(BLOCKS) if BLOCKS <= 64 else hot:
        for table in (TBL_VALID, TBL_ERASE, TBL_READS):
            await env.window_read(table, block)
    await env.drain()
    dut._log.info("done: %d updates, %d window answers", env.accepted, env.responses)
    finish(env)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_seed_1(dut):
    """Random updates, reads, allocator events and window accesses against the model."""
    await random_run(dut, 1, 60 if not FULL else 8)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_seed_2(dut):
    """The same with another seed."""
    await random_run(dut, 2, 60)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_bursts(dut):
    """Host reads every cycle for 40 cycles in 80, beside bursts of recovery reads, which a stripe rebuild
    queues back to back on one superblock. Every read is counted once, and the limit flags exactly at the
    read that reaches it."""
    env = await start(dut, 5)
    rng = env.rng
    model = env.model
    hot = rng.sample(range(BLOCKS), min(BLOCKS, 6))
    model.limit = 120
    dut.read_disturb_limit.value = model.limit
    await env.quiet(4)
    host_reads = 0
    recov_reads = 0
    burst_left = 0
    burst_block = hot[0]
    for cycle in range(800):
        host = cycle % 80 < 40 and bool(dut.read_ready.value)
        dut.read_valid.value = int(host)
        if host:
            block = env.hot_block(hot)
            dut.read_ppa.value = ppa_of(block, rng.randrange(1 << 19))
            model.read(block)
            host_reads += 1
        if burst_left == 0 and rng.random() < 0.02:
            burst_left = rng.randrange(8, 64)
            burst_block = env.hot_block(hot)
        recov = (burst_left > 0 or rng.random() < 0.05) and bool(dut.recov_read_ready.value)
        dut.recov_read_valid.value = int(recov)
        if recov:
            target = burst_block if burst_left > 0 else env.hot_block(hot)
            burst_left = max(0, burst_left - 1)
            dut.recov_read_ppa.value = ppa_of(target, rng.randrange(1 << 19))
            model.read(target)
            recov_reads += 1
        await env.step()
        if cycle % 200 == 199:
            dut._log.info("%d host and %d recovery reads offered", host_reads, recov_reads)
    await env.quiet(16)
    for block in range(BLOCKS) if BLOCKS <= 64 else hot:
        await env.window_read(TBL_READS, block)
    await env.drain()
    dut._log.info("read counts %s, flagged %s", [model.reads[b] for b in hot],
                  [b for b in range(BLOCKS) if model.flagged[b]])
    finish(env)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_rate(dut):
    """Host and recovery reads of different superblocks offered every cycle, each held until the
    read-count merge has room, beside window reads of READ_CNT every fourth cycle. Every read is
    counted once, the merge takes one superblock update in every cycle the window leaves it, and
    neither source starves."""
    env = await start(dut, 11)
    model = env.model
    model.limit = COUNT_MASK
    dut.read_disturb_limit.value = model.limit
    await env.quiet(4)
    host_blocks = [1, 2, 3, 4]
    recov_blocks = [5, 6, 7, 8]
    quiet_block = 9
    cycles = 3000
    host_reads = recov_reads = window_cycles = held_cycles = 0
    for cycle in range(cycles):
        host_block = host_blocks[host_reads % len(host_blocks)]
        recov_block = recov_blocks[recov_reads % len(recov_blocks)]
        dut.read_valid.value = 1
        dut.read_ppa.value = ppa_of(host_block, cycle)
        dut.recov_read_valid.value = 1
        dut.recov_read_ppa.value = ppa_of(recov_block, cycle)
        window = cycle % 4 == 3
        dut.tbl_rd_valid.value = int(window)
        if window:
            dut.tbl_rd_table.value = TBL_READS
            dut.tbl_rd_index.value = quiet_block
            env.pending_reads.append([8, TBL_READS, quiet_block, 0])
            window_cycles += 1
        host_taken = bool(dut.read_ready.value)
        recov_taken = bool(dut.recov_read_ready.value)
        held_cycles += not (host_taken and recov_taken)
        await env.step()
        if host_taken:
            model.read(host_block)
            host_reads += 1
        if recov_taken:
            model.read(recov_block)
            recov_reads += 1
        if cycle % 1000 == 999:
            dut._log.info("cycle %d: %d host and %d recovery reads taken, sources held in %d cycles",
                          cycle + 1, host_reads, recov_reads, held_cycles)
    env.idle_inputs()
    await env.quiet(40)
    await env.drain()
    for block in host_blocks + recov_blocks + [quiet_block]:
        await env.window_read(TBL_READS, block)
    await env.drain()
    finish(env)

    # Allow the tallies' own depth beyond the merge's rate
    merge_cycles = cycles - window_cycles
    taken = host_reads + recov_reads
    dut._log.info("%d reads taken in %d cycles, %d of them free of window reads", taken, cycles, merge_cycles)
    assert taken >= merge_cycles, f"{taken} reads taken, the merge had {merge_cycles} cycles"
    assert taken <= merge_cycles + 16 + 8 + 2, f"{taken} reads taken in {merge_cycles} merge cycles"
    assert min(host_reads, recov_reads) >= cycles // 8, "one source starved"
    assert held_cycles > 0, "the sources were never held back"
