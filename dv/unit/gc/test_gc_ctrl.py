"""GC victim control unit tests: victim order, erase guard and parking against a model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

BLOCKS = 16
UNMAPPED = 0xFFFF_FFFF
TBL_VALID, TBL_ERASE, TBL_READS = 4, 5, 6
FLAGGED_BIT, PARKED_BIT = 32, 33
MAP_EPOCH = 2
EPOCHS = 8
GC_IDLE = 0
# Registered holder state and the guard mask each add a cycle after the last old read ends
GUARD_SLACK = 4
WATCHDOG_US = 400


def ppa_of(block, low):
    return (block << 20) | (low & 0x7FFFF)


class Read:
    """One read as the command queue counts it: first in the result slice, then held in its epoch."""

    def __init__(self, epoch, start, slice_cycles, hold_cycles):
        self.epoch = epoch
        self.start = start
        self.slice_left = slice_cycles
        self.hold_left = hold_cycles
        self.end = None

    def active(self):
        return self.end is None


class Model:
    """Victim choice, erase and parking as the specification defines them."""

    def __init__(self, weight):
        self.weight = weight
        self.valid = [0] * BLOCKS
        self.erase = [0] * BLOCKS
        self.closed = [False] * BLOCKS
        self.parked = [False] * BLOCKS
        self.flagged = [False] * BLOCKS
        self.queue = []
        # Victims not yet erased or parked
        self.selected = set()

    def candidate(self, block):
        return (self.closed[block] and (not self.parked[block] or self.valid[block] == 0)
                and block not in self.selected)

    def flag(self, block):
        """A superblock is queued at most once. A flag set while it is still queued keeps its place."""
        if not self.flagged[block]:
            self.flagged[block] = True
            if block not in self.queue:
                self.queue.append(block)

    def next_victim(self):
        for _ in range(len(self.queue)):
            block = self.queue.pop(0)
            if not self.flagged[block]:
                continue
            if self.candidate(block):
                return block
            if self.parked[block]:
                continue
            self.queue.append(block)
        best = None
        for block in range(BLOCKS):
            if self.candidate(block):
                key = (self.valid[block] + self.weight * self.erase[block], block)
                if best is None or key < best:
                    best = key
        return None if best is None else best[1]

    def erased(self, block):
        self.selected.discard(block)
        self.erase[block] = min(self.erase[block] + 1, 0xFFFF)
        self.closed[block] = False
        self.parked[block] = False
        self.flagged[block] = False
        self.valid[block] = 0


class CtrlEnv:
    def __init__(self, dut, seed, weight=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Model(weight)
        self.errors = []
        self.cycle = 0
        self.epoch = 0
        self.free = 0
        self.lpns = {}
        self.next_lpn = 0
        self.reads = []
        self.read_rate = 0.0
        self.long_reads = False
        self.fail = {}
        self.dest = BLOCKS - 1
        self.victims = []
        self.released = []
        self.parked_seen = []
        self.advance_cycle = None
        self.advance_rsp_at = None
        self.advance_outstanding = False
        self.move = None
        self.erase_at = None
        self.erase_block = None
        self.last_old_end = 0
        self.release_with_new_reads = 0
        self.release_delays = []
        self.release_first = None
        self.advance_done_cycle = 0
        self.parked_total = 0
        self.pending_window = []
        self.erase_cycles = (5, 60)
        self.overlapped_starts = 0
        self.flag_released = False
        self.pending_flags = []
        self.erased_count = 0

    # --- set-up ---------------------------------------------------------

    async def reset(self, start, stop):
        dut = self.dut
        for name in ("vc_valid", "read_valid", "closed_valid", "idle_valid", "tbl_wr_valid", "tbl_rd_valid",
                     "closed", "idle", "vc_old", "vc_new", "read_ppa", "closed_block", "idle_block",
                     "tbl_wr_table", "tbl_wr_index", "tbl_wr_data", "tbl_rd_table", "tbl_rd_index",
                     "refresh_flag_valid", "refresh_flag", "move_start_ready", "move_done_valid",
                     "move_done_epoch", "move_done_resolved", "map_req_ready", "map_rsp_valid", "map_rsp_kind",
                     "map_rsp_epoch", "epoch_busy", "lookup_valid", "lookup_epoch", "release_ready",
                     "erased_valid", "erased_block", "gc_on", "free_count", "recov_read_valid", "recov_read_ppa",
                     "no_parity_valid", "no_parity_block", "refetch_fail_valid", "refetch_fail_block",
                     "l1_result_valid"):
            getattr(dut, name).value = 0
        dut.wear_weight.value = self.model.weight
        dut.read_disturb_limit.value = 1_000_000
        dut.gc_start.value = start
        dut.gc_stop.value = stop
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(BLOCKS + 16):
            await RisingEdge(dut.clk)
            if dut.init_done.value:
                break
        assert dut.init_done.value, "init_done did not rise"
        await FallingEdge(dut.clk)

    async def edge(self, count=True):
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)
        if count:
            self.cycle += 1

    async def window_write(self, table, index, data):
        dut = self.dut
        dut.tbl_wr_valid.value = 1
        dut.tbl_wr_table.value = table
        dut.tbl_wr_index.value = index
        dut.tbl_wr_data.value = data
        await self.edge()
        dut.tbl_wr_valid.value = 0

    async def window_read(self, table, index):
        dut = self.dut
        dut.tbl_rd_valid.value = 1
        dut.tbl_rd_table.value = table
        dut.tbl_rd_index.value = index
        await self.edge()
        dut.tbl_rd_valid.value = 0
        for _ in range(6):
            await ReadOnly()
            if dut.tbl_rsp_valid.value:
                data = int(dut.tbl_rsp_data.value)
                await FallingEdge(dut.clk)
                return data
            await self.edge()
        raise AssertionError(f"no window answer for table {table} entry {index}")

    async def set_closed(self, block, state):
        dut = self.dut
        dut.closed_valid.value = 1
        dut.closed_block.value = block
        dut.closed.value = int(state)
        await self.edge()
        dut.closed_valid.value = 0
        self.model.closed[block] = state

    async def fill(self, block, count):
        """Give the superblock count live slots, with LPNs the mover can find."""
        await self.window_write(TBL_VALID, block, count)
        self.model.valid[block] = count
        for _ in range(count):
            self.lpns[self.next_lpn] = ppa_of(block, self.next_lpn)
            self.next_lpn += 1

    async def flag(self, block):
        dut = self.dut
        dut.refresh_flag_valid.value = 1
        dut.refresh_flag.value = block
        await self.edge()
        dut.refresh_flag_valid.value = 0
        self.model.flag(block)

    async def disturb(self, block, limit):
        dut = self.dut
        dut.read_disturb_limit.value = limit
        await self.edge()
        for _ in range(limit):
            dut.read_valid.value = 1
            dut.read_ppa.value = ppa_of(block, self.rng.randrange(1 << 19))
            await self.edge()
            dut.read_valid.value = 0
            await self.edge()
        self.model.flag(block)
        dut.read_disturb_limit.value = 1_000_000
        await ClockCycles(dut.clk, 4)

    async def vc_update(self, old, new, count=True):
        dut = self.dut
        dut.vc_valid.value = 1
        dut.vc_old.value = old
        dut.vc_new.value = new
        while True:
            await ReadOnly()
            taken = bool(dut.vc_ready.value)
            await self.edge(count)
            if taken:
                break
        dut.vc_valid.value = 0

    async def trim_block(self, block):
        """Host trims of every LPN still mapped in the superblock."""
        for lpn, ppa in list(self.lpns.items()):
            if ppa >> 20 == block:
                await self.vc_update(ppa, UNMAPPED)
                del self.lpns[lpn]
                self.model.valid[block] -= 1

    # --- agents, one cycle at a time -------------------------------------

    def drive(self):
        """Inputs for the coming edge from the agents' state."""
        dut = self.dut
        rng = self.rng
        dut.move_start_ready.value = int(self.move is None and rng.random() < 0.7)
        dut.map_req_ready.value = int(rng.random() < 0.6)
        dut.release_ready.value = int(self.erase_at is None and rng.random() < 0.5)

        rsp = self.advance_rsp_at is not None and self.cycle >= self.advance_rsp_at
        dut.map_rsp_valid.value = int(rsp)
        dut.map_rsp_kind.value = MAP_EPOCH
        dut.map_rsp_epoch.value = self.epoch

        done = self.move is not None and self.move["done"]
        dut.move_done_valid.value = int(done)
        if done:
            dut.move_done_epoch.value = self.move["epoch"]
            dut.move_done_resolved.value = int(self.move["resolved"])

        erased = self.erase_at is not None and self.cycle >= self.erase_at
        dut.erased_valid.value = int(erased)
        dut.erased_block.value = self.erase_block if erased else 0
        # The allocator writes the FREE state in the cycle of the erase report
        dut.closed_valid.value = int(erased)
        dut.closed_block.value = self.erase_block if erased else 0
        dut.closed.value = 0

        busy = 0
        slice_read = None
        for read in self.reads:
            if read.active():
                if read.slice_left > 0 and slice_read is None:
                    slice_read = read
                elif read.slice_left == 0:
                    busy |= 1 << read.epoch
        dut.epoch_busy.value = busy
        dut.lookup_valid.value = int(slice_read is not None)
        dut.lookup_epoch.value = slice_read.epoch if slice_read is not None else 0
        dut.free_count.value = self.free

        # Flag a victim for refresh while it is guarded or erased
        if self.flag_released:
            dut.refresh_flag_valid.value = int(bool(self.pending_flags))
            if self.pending_flags:
                block = self.pending_flags.pop(0)
                dut.refresh_flag.value = block
                self.model.flag(block)

    def start_reads(self):
        rng = self.rng
        if rng.random() < self.read_rate:
            if self.long_reads and rng.random() < 0.5:
                hold = rng.randrange(200, 900)
            else:
                hold = rng.randrange(1, 60)
            slice_cycles = rng.randrange(1, 12) if rng.random() < 0.2 else 0
            self.reads.append(Read(self.epoch, self.cycle, slice_cycles, hold))

    def late_result(self):
        """A lookup result of the old epoch that left the map just before the answer and waits in the
        result slice. It goes ahead of every result stamped after the advance."""
        old_epoch = (self.epoch - 1) % EPOCHS
        read = Read(old_epoch, self.advance_cycle, self.rng.randrange(5, 30), self.rng.randrange(1, 20))
        index = next((i for i, other in enumerate(self.reads) if other.start > self.advance_cycle), len(self.reads))
        self.reads.insert(index, read)

    def age_reads(self):
        for read in self.reads:
            if not read.active():
                continue
            if read.slice_left > 0:
                # Only the head of the slice moves on
                head = next(r for r in self.reads if r.active() and r.slice_left > 0)
                if head is read:
                    read.slice_left -= 1
                continue
            read.hold_left -= 1
            if read.hold_left <= 0:
                read.end = self.cycle
        self.reads = [read for read in self.reads if read.active() or self.cycle - read.end < 2000]

    async def observe(self):
        """Handshakes of this cycle, checked against the model."""
        dut = self.dut
        await ReadOnly()
        model = self.model

        if dut.move_start_valid.value and dut.move_start_ready.value:
            block = int(dut.move_start_block.value)
            expected = model.next_victim()
            model.selected.add(block)
            if len(self.victims) > self.erased_count + len(self.parked_seen):
                self.overlapped_starts += 1
            self.victims.append(block)
            if block != expected:
                self.errors.append(f"cycle {self.cycle}: victim {block}, model {expected}")
            live = [lpn for lpn, ppa in self.lpns.items() if ppa >> 20 == block]
            keep = min(self.fail.get(block, 0), len(live))
            self.move = {"block": block, "todo": live[keep:], "done": False, "resolved": False, "epoch": 0}

        if dut.move_done_valid.value and dut.move_done_ready.value:
            self.move = None

        if dut.map_req_valid.value and dut.map_req_ready.value:
            if int(dut.map_req_kind.value) != MAP_EPOCH:
                self.errors.append(f"cycle {self.cycle}: map request of kind {int(dut.map_req_kind.value)}")
            if self.advance_outstanding:
                self.errors.append(f"cycle {self.cycle}: second epoch advance outstanding")
            self.advance_outstanding = True
            self.advance_cycle = self.cycle
            # The map answers once the results stamped before the advance have left it
            self.advance_rsp_at = self.cycle + 1 + self.rng.randrange(0, 20)
            self.epoch = (self.epoch + 1) % EPOCHS

        if dut.map_rsp_valid.value and dut.map_rsp_ready.value:
            self.advance_rsp_at = None
            self.advance_outstanding = False
            self.advance_done_cycle = self.cycle
            if self.read_rate and self.rng.random() < 0.5:
                self.late_result()

        if dut.release_valid.value and self.release_first is None:
            self.release_first = self.cycle

        if dut.release_valid.value and dut.release_ready.value:
            block = int(dut.release_block.value)
            self.released.append(block)
            self.check_guard(block)
            if self.flag_released:
                self.pending_flags.append(block)
            self.erase_at = self.cycle + self.rng.randrange(*self.erase_cycles)
            self.erase_block = block
            self.release_first = None

        if dut.erased_valid.value:
            self.erased_count += 1
            self.erase_at = None
            model.erased(self.erase_block)
            self.free += 1

        state = int(dut.gc_state.value)
        parked = int(dut.gc_parked.value)
        await FallingEdge(dut.clk)
        self.cycle += 1
        return state, parked

    async def no_parity(self, block):
        dut = self.dut
        dut.no_parity_valid.value = 1
        dut.no_parity_block.value = block
        while True:
            await ReadOnly()
            taken = bool(dut.no_parity_ready.value)
            await self.edge()
            if taken:
                break
        dut.no_parity_valid.value = 0
        self.model.flag(block)

    def check_guard(self, block):
        if self.advance_cycle is None:
            self.errors.append(f"cycle {self.cycle}: superblock {block} released without an epoch advance")
            return
        if self.model.valid[block] != 0:
            self.errors.append(f"cycle {self.cycle}: superblock {block} released with valid count "
                               f"{self.model.valid[block]}")
        old = [read for read in self.reads if read.start <= self.advance_cycle]
        held = [read for read in old if read.active()]
        if held:
            self.errors.append(f"cycle {self.cycle}: superblock {block} released while {len(held)} reads "
                               f"from before the advance at cycle {self.advance_cycle} are held")
        else:
            last_end = max([read.end for read in old] + [self.advance_done_cycle])
            self.release_delays.append(self.release_first - last_end)
        if any(read.active() and read.start > self.advance_cycle for read in self.reads):
            self.release_with_new_reads += 1
        self.advance_cycle = None

    async def mover(self):
        """Relocation as the map would show it: one valid-count update per live slot, then done."""
        while True:
            if self.move is not None and not self.move["done"]:
                todo = self.move["todo"]
                if todo:
                    lpn = todo.pop(0)
                    old = self.lpns[lpn]
                    new = ppa_of(self.dest, lpn)
                    await self.vc_update(old, new, count=False)
                    self.lpns[lpn] = new
                    self.model.valid[old >> 20] -= 1
                    self.model.valid[self.dest] += 1
                    self.move["resolved"] = True
                else:
                    self.move["epoch"] = self.epoch
                    self.move["done"] = True
                    await self.edge(count=False)
            else:
                await self.edge(count=False)

    def quiet_agents(self):
        dut = self.dut
        for name in ("move_start_ready", "move_done_valid", "map_req_ready", "map_rsp_valid", "release_ready",
                     "erased_valid", "closed_valid", "epoch_busy", "lookup_valid"):
            getattr(dut, name).value = 0

    async def run_until_idle(self, limit, hook=None):
        """Clock the agents until GC has stopped, or fail at the cycle limit. A hook drives extra inputs
        before each edge."""
        idle_seen = 0
        for _ in range(limit):
            self.drive()
            if hook is not None:
                hook()
            self.start_reads()
            state, parked = await self.observe()
            self.age_reads()
            if parked != self.parked_total:
                self.parked_seen.append(self.victims[-1])
                self.model.parked[self.victims[-1]] = True
                self.model.selected.discard(self.victims[-1])
                self.parked_total = parked
            idle_seen = idle_seen + 1 if state == GC_IDLE and self.move is None else 0
            if idle_seen > 40:
                self.quiet_agents()
                return
        raise AssertionError(f"GC did not stop within {limit} cycles, victims {self.victims}")

    async def check_tables(self, blocks):
        for block in blocks:
            erase = await self.window_read(TBL_ERASE, block)
            reads = await self.window_read(TBL_READS, block)
            valid = await self.window_read(TBL_VALID, block)
            model = self.model
            expected_reads = (model.flagged[block] << FLAGGED_BIT) | (model.parked[block] << PARKED_BIT)
            if erase != model.erase[block]:
                self.errors.append(f"superblock {block}: erase count {erase}, model {model.erase[block]}")
            if reads & ~((1 << 24) - 1) != expected_reads:
                self.errors.append(f"superblock {block}: read entry {reads:#x}, model flags {expected_reads:#x}")
            if valid != model.valid[block]:
                self.errors.append(f"superblock {block}: valid count {valid}, model {model.valid[block]}")


def finish(env):
    for text in env.errors[:10]:
        env.dut._log.error("%s", text)
    assert not env.errors, f"{len(env.errors)} mismatches"


async def start(dut, seed, start_free, stop_free, weight=1):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    env = CtrlEnv(dut, seed, weight)
    await env.reset(start_free, stop_free)
    return env


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def victim_order_and_parking(dut):
    """Refresh queue first, then lowest score; parked victims stay out until trimmed to zero."""
    env = await start(dut, 11, start_free=3, stop_free=9, weight=2)
    rng = env.rng
    model = env.model
    dut._log.info("filling 14 closed superblocks")
    for block in range(BLOCKS - 2):
        await env.fill(block, rng.randrange(0, 7))
        erase = rng.randrange(0, 4)
        await env.window_write(TBL_ERASE, block, erase)
        model.erase[block] = erase
        await env.set_closed(block, True)
    # Superblock 14 is open, so its flag must wait at the back of the queue. Its erase count keeps
    # it last by score once it is closed.
    await env.fill(BLOCKS - 2, 3)
    await env.window_write(TBL_ERASE, BLOCKS - 2, 50)
    model.erase[BLOCKS - 2] = 50
    heavy = sorted(range(BLOCKS - 2), key=lambda b: -(model.valid[b] + 2 * model.erase[b]))[:3]
    dut._log.info("flagging %s and the open superblock %d", heavy, BLOCKS - 2)
    await env.flag(heavy[0])
    await env.flag(BLOCKS - 2)
    await env.flag(heavy[1])
    await env.flag(heavy[2])
    await env.flag(heavy[1])
    disturbed = sorted(range(BLOCKS - 2), key=lambda b: -(model.valid[b] + 2 * model.erase[b]))[3]
    dut._log.info("three reads flag superblock %d at a limit of 3", disturbed)
    await env.disturb(disturbed, 3)
    env.fail = {heavy[2]: 1, rng.choice([b for b in range(BLOCKS - 2) if b not in heavy]): 2}
    dut._log.info("slots that fail every recovery step: %s", env.fail)

    env.free = 2
    dut.gc_on.value = 1
    mover = cocotb.start_soon(env.mover())
    await env.run_until_idle(60000)
    dut._log.info("victims %s, erased %s, parked %s", env.victims, env.released, env.parked_seen)
    if env.victims[:4] != [heavy[0], heavy[1], heavy[2], disturbed]:
        env.errors.append(f"flagged superblocks not served first: {env.victims[:3]}")
    if int(dut.gc_erased.value) != len(env.released) or len(env.released) != 7:
        env.errors.append(f"GC_COUNT.ERASED {int(dut.gc_erased.value)}, {len(env.released)} released, 7 expected")
    if sorted(env.parked_seen) != sorted(b for b in env.fail if b in env.victims):
        env.errors.append(f"parked {env.parked_seen}, failing victims {env.fail}")
    if int(dut.gc_running.value):
        env.errors.append("GC_STATUS.RUNNING still set at the stop watermark")
    await env.check_tables(range(BLOCKS))

    # Trim a parked superblock to zero and let GC run again
    if env.parked_seen:
        block = env.parked_seen[0]
        dut._log.info("trimming parked superblock %d to zero", block)
        await env.trim_block(block)
        env.fail = {}
        dut._log.info("closing superblock %d, still in the refresh queue", BLOCKS - 2)
        await env.set_closed(BLOCKS - 2, True)
        first = len(env.victims)
        env.free = 3
        remaining = sum(model.candidate(b) for b in range(BLOCKS))
        dut.gc_stop.value = 3 + remaining
        dut._log.info("second run for %d candidates", remaining)
        await env.run_until_idle(60000)
        dut._log.info("second run: victims %s", env.victims)
        if block not in env.released:
            env.errors.append(f"parked superblock {block} was not erased after its trims")
        if env.victims[first:first + 1] != [BLOCKS - 2]:
            env.errors.append(f"queued superblock {BLOCKS - 2} not served first once closed: {env.victims[first:]}")
        await env.check_tables(range(BLOCKS))
    mover.cancel()
    finish(env)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def erase_guard(dut):
    """No victim is released while a read from before its epoch advance is held."""
    env = await start(dut, 23, start_free=20, stop_free=30)
    dut._log.info("12 empty closed superblocks under read traffic")
    for block in range(12):
        await env.set_closed(block, True)
    env.read_rate = 0.3
    env.long_reads = True
    env.free = 18
    dut.gc_on.value = 1
    mover = cocotb.start_soon(env.mover())
    await env.run_until_idle(120000)
    mover.cancel()
    dut._log.info("released %s, delay after the last old read %s, %d with newer reads held",
                  env.released, env.release_delays, env.release_with_new_reads)
    if len(env.released) != 12:
        env.errors.append(f"{len(env.released)} victims released, 12 expected")
    late = [delay for delay in env.release_delays if delay > GUARD_SLACK + 6]
    if late:
        env.errors.append(f"releases waited {late} cycles after the last older read")
    if env.release_with_new_reads == 0:
        env.errors.append("no release overlapped a read of the new epoch, so the guard waits too long")
    await env.check_tables(range(12))
    finish(env)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def late_lookup_result(dut):
    """A lookup result of the old epoch still in the slice to the command queue holds the release."""
    env = await start(dut, 31, start_free=20, stop_free=28)
    dut._log.info("8 empty closed superblocks under sparse short reads")
    for block in range(8):
        await env.set_closed(block, True)
    env.read_rate = 0.01
    env.free = 20
    dut.gc_on.value = 1
    mover = cocotb.start_soon(env.mover())
    await env.run_until_idle(60000)
    mover.cancel()
    dut._log.info("released %s, delay after the last old read %s", env.released, env.release_delays)
    if len(env.released) != 8:
        env.errors.append(f"{len(env.released)} victims released, 8 expected")
    finish(env)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def relocation_during_erase(dut):
    """Erases of 1,000 to 1,500 cycles: the next victim is selected and relocated while the one before is
    guarded and erased, and the guard still holds every release behind the reads before its advance. Each
    victim is flagged for refresh as it is released, so the refresh queue offers it while it is erased."""
    env = await start(dut, 41, start_free=20, stop_free=30)
    dut._log.info("12 empty closed superblocks under read traffic, long erases")
    for block in range(12):
        await env.set_closed(block, True)
    env.read_rate = 0.2
    env.long_reads = True
    env.erase_cycles = (1000, 1500)
    env.flag_released = True
    env.free = 18
    dut.gc_on.value = 1
    mover = cocotb.start_soon(env.mover())
    await env.run_until_idle(200000)
    mover.cancel()
    dut._log.info("released %s, %d of %d relocations started before the victim ahead was erased, %d cycles",
                  env.released, env.overlapped_starts, len(env.victims), env.cycle)
    if len(env.released) != 12:
        env.errors.append(f"{len(env.released)} victims released, 12 expected")
    if env.overlapped_starts < len(env.victims) - 1:
        env.errors.append(f"only {env.overlapped_starts} of {len(env.victims)} relocations overlapped an erase")
    await env.check_tables(range(12))
    finish(env)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def refresh_flag_cleared_and_set_again(dut):
    """Firmware clears refresh flags through the window and recovery sets them again, many more times than
    the queue has entries. Nothing is lost or queued twice, and the flagged superblocks go first in the
    order of their first flag."""
    env = await start(dut, 53, start_free=3, stop_free=9, weight=1)
    rng = env.rng
    model = env.model
    for block in range(BLOCKS - 2):
        await env.fill(block, rng.randrange(0, 7))
        await env.set_closed(block, True)
    hot = rng.sample(range(BLOCKS - 3), 3)
    rounds = 3 * BLOCKS
    dut._log.info("flagging %s, then clearing and setting their flags %d times", hot, rounds)
    for block in hot:
        await env.flag(block)
    for index in range(rounds):
        block = hot[index % len(hot)]
        await env.window_write(TBL_READS, block, 0)
        model.flagged[block] = False
        await ClockCycles(dut.clk, 2)
        await env.flag(block)
    dut._log.info("superblock %d flagged by a stripe without parity", BLOCKS - 3)
    await env.no_parity(BLOCKS - 3)
    expected_first = list(model.queue)
    env.free = 2
    dut.gc_on.value = 1
    mover = cocotb.start_soon(env.mover())
    await env.run_until_idle(60000)
    mover.cancel()
    dut._log.info("victims %s, queue order %s", env.victims, expected_first)
    if env.victims[:len(expected_first)] != expected_first:
        env.errors.append(f"flagged superblocks {expected_first} not served first: {env.victims}")
    await env.check_tables(range(BLOCKS))
    finish(env)


class FlagsAcrossErase:
    """Holds the read-count table with a host read every cycle from the victim's release until after its
    erase, so that the refresh flags raised in between stay queued across the erase."""

    def __init__(self, env, busy_block, other_block, errors_limit):
        self.env = env
        self.busy_block = busy_block
        self.other_block = other_block
        self.errors_limit = errors_limit
        self.victim = None
        self.started = None
        self.erased_total = None
        self.stop_at = None
        self.stopped = False
        self.raised = []
        self.waiting = None

    def __call__(self):
        env = self.env
        dut = env.dut
        if self.victim is None and env.released:
            self.victim = env.released[0]
            self.started = env.cycle
            self.erased_total = int(dut.gc_erased.value)
            dut._log.info("superblock %d released at cycle %d, holding the read-count table", self.victim,
                          env.cycle)
        dut.refresh_flag_valid.value = 0
        dut.l1_result_valid.value = 0
        dut.refetch_fail_valid.value = 0
        if self.victim is None or self.stopped:
            dut.read_valid.value = 0
            return

        # Stop the reads a few cycles after the erase has reached the tables
        if self.stop_at is None and int(dut.gc_erased.value) != self.erased_total:
            self.stop_at = env.cycle + 8
        if self.stop_at is not None and env.cycle >= self.stop_at:
            dut.read_valid.value = 0
            self.stopped = True
            self.waiting = int(dut.u_gc.u_reads.u_flag_queue.count.value)
            dut._log.info("reads stopped at cycle %d, flags raised %s, %d recovery flags still waiting", env.cycle,
                          self.raised, self.waiting)
            return
        dut.read_valid.value = 1
        dut.read_ppa.value = ppa_of(self.busy_block, env.rng.randrange(1 << 19))

        # Raise each kind of flag for the victim once, and one recovery flag for another superblock
        step = env.cycle - self.started
        if step == 2:
            dut.refresh_flag_valid.value = 1
            dut.refresh_flag.value = self.victim
            self.raised.append(("recovery", self.victim))
        elif step == 4:
            dut.refresh_flag_valid.value = 1
            dut.refresh_flag.value = self.other_block
            env.model.flag(self.other_block)
            self.raised.append(("recovery", self.other_block))
        elif step == 6 and dut.l1_result_ready.value:
            dut.l1_result_valid.value = 1
            dut.l1_result_ppa.value = ppa_of(self.victim, 7)
            dut.l1_result_errors.value = self.errors_limit
            self.raised.append(("corrected bits", self.victim))
        elif step == 8 and dut.refetch_fail_room.value:
            dut.refetch_fail_valid.value = 1
            dut.refetch_fail_block.value = self.victim
            self.raised.append(("refetch", self.victim))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def queued_flags_dropped_at_erase(dut):
    """Refresh flags of a victim that are still queued when it is erased are dropped: its READ_CNT entry
    reads no flag, and it is not taken again for them. A flag of another superblock queued at the same time
    is kept and served first."""
    env = await start(dut, 61, start_free=2, stop_free=3, weight=1)
    dut.refresh_errors.value = 8
    for block in range(8):
        await env.fill(block, 1 + block)
        await env.set_closed(block, True)
    hold = FlagsAcrossErase(env, busy_block=BLOCKS - 2, other_block=5, errors_limit=8)
    env.erase_cycles = (200, 300)
    env.free = 2
    dut.gc_on.value = 1
    mover = cocotb.start_soon(env.mover())
    dut._log.info("first run: one victim, flags raised between its release and its erase")
    await env.run_until_idle(60000, hook=hold)
    victim = hold.victim
    if victim is None:
        env.errors.append("no victim was released")
    elif len(hold.raised) != 4:
        env.errors.append(f"only {hold.raised} were raised")
    elif not hold.waiting:
        # The flag of the other superblock queued behind the victim's, so the victim's waited as well
        env.errors.append("no recovery flag waited across the erase")
    await ClockCycles(dut.clk, 40)
    await env.check_tables(range(BLOCKS))

    # Close the erased superblock again with the most live slots, so only a stale flag could pick it
    if victim is not None:
        await env.fill(victim, 12)
        await env.set_closed(victim, True)
        dut._log.info("second run: superblock %d closed again, superblock %d still flagged", victim,
                      hold.other_block)
        first = len(env.victims)
        env.free = 2
        await env.run_until_idle(60000)
        dut._log.info("victims %s", env.victims)
        if env.victims[first:first + 1] != [hold.other_block]:
            env.errors.append(f"second victim {env.victims[first:]}, superblock {hold.other_block} expected")
        await env.check_tables(range(BLOCKS))
    mover.cancel()
    finish(env)
