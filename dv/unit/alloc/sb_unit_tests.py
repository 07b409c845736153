"""anf_alloc_sb: pending-row updates that meet an erase of the same superblock."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

STREAM_HOST = 0
TBL_BAD_DIE, TBL_SB_STATE = 0, 1
PENDING_BIT = 12
TABLE_INDEX_W = 16
ERASE_DONE_LATENCY = 6
ERASE_READ, ERASE_WRITE = 1, 6


def table_read(table, index):
    return table << TABLE_INDEX_W | index


def erase_done_word(die, block, passed=True):
    return (die << 12 | block) << 1 | int(passed)


def dies_of(row):
    return sorted(bit for bit in range(64) if row >> bit & 1)


class Bench:
    """Drives inputs after each falling edge and samples the settled values before
    the next rising edge, so combinational readies are seen in their own cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.erases = []
        self.done_queue = []
        self.hold_done = False
        self.cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 1, unit="ns").start())
        for name in ("host_stall", "gc_reserved", "open_valid", "close_valid", "stream_block", "stream_written",
                     "grown_valid", "grown", "mark_valid", "mark_block", "mark_die", "victim_valid", "victim_block",
                     "erase_done_valid", "erase_done", "tbl_wr_valid", "tbl_wr", "tbl_rd_valid", "tbl_rd"):
            getattr(dut, name).value = 0
        dut.erase_ready.value = 1
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        while not await self.sample("init_done"):
            pass
        self.dies = int(dut.dies.value)
        cocotb.start_soon(self.erase_die_model())
        await self.next_cycle()

    async def next_cycle(self):
        await FallingEdge(self.dut.clk)

    async def sample(self, *names):
        """Settled value of each signal in the current cycle, then on to the next cycle."""
        await ReadOnly()
        values = [int(getattr(self.dut, name).value) for name in names]
        await self.next_cycle()
        return values[0] if len(values) == 1 else values

    async def erase_die_model(self):
        """Take every erase job and answer it a few cycles later."""
        dut = self.dut
        while True:
            self.cycle += 1
            due = [entry for entry in self.done_queue if entry[0] <= self.cycle]
            answer = due[0] if due and not self.hold_done else None
            dut.erase_done_valid.value = int(answer is not None)
            if answer is not None:
                dut.erase_done.value = erase_done_word(answer[1], answer[2])
            await ReadOnly()
            if dut.erase_valid.value and dut.erase_ready.value:
                word = int(dut.erase.value)
                die, block = word >> 12, word & 0xFFF
                self.erases.append((die, block))
                self.done_queue.append((self.cycle + ERASE_DONE_LATENCY, die, block))
            if answer is not None and dut.erase_done_ready.value:
                self.done_queue.remove(answer)
            await self.next_cycle()

    async def handshake(self, valid, ready, **fields):
        dut = self.dut
        for name, value in fields.items():
            getattr(dut, name).value = value
        getattr(dut, valid).value = 1
        while not await self.sample(ready):
            pass
        getattr(dut, valid).value = 0

    async def table(self, table, index):
        dut = self.dut
        dut.tbl_rd.value = table_read(table, index)
        dut.tbl_rd_valid.value = 1
        await self.next_cycle()
        dut.tbl_rd_valid.value = 0
        for _ in range(8):
            valid, data = await self.sample("tbl_rsp_valid", "tbl_rsp_data")
            if valid:
                return data
        raise AssertionError("no table response")

    async def frozen_row(self, block):
        return dies_of(await self.table(TBL_BAD_DIE, block))

    async def pending_row(self, block):
        return dies_of(await self.table(TBL_BAD_DIE, 1 << PENDING_BIT | block))

    async def mark(self, block, die):
        await self.handshake("mark_valid", "mark_ready", mark_block=block, mark_die=die)
        await ClockCycles(self.dut.clk, 4)
        await self.next_cycle()

    async def open_and_close(self):
        """Take the pool head for the host stream and close it with data."""
        dut = self.dut
        await self.handshake("open_valid", "open_ready")
        while True:
            valid, block = await self.sample("opened_valid", "opened_block")
            if valid:
                break
        dut.stream_block.value = block
        dut.stream_written.value = 1
        await self.handshake("close_valid", "close_ready")
        return block

    async def victim(self, block):
        await self.handshake("victim_valid", "victim_ready", victim_block=block)

    async def wait_erased(self, block, limit=400):
        for _ in range(limit):
            valid, erased = await self.sample("erased_valid", "erased_block")
            if valid and erased == block:
                await ClockCycles(self.dut.clk, 4)
                await self.next_cycle()
                return
        raise AssertionError(f"superblock {block} was not erased")

    async def erase_state(self):
        await ReadOnly()
        state = int(self.dut.dut.u_erase.state.value)
        await self.next_cycle()
        return state


@cocotb.test()
async def test_sb_pending_update_erase_gap(dut):
    """An erase granted between a pending-row update's read and write of the same
    superblock clears the row, and the update then sets only its own die."""
    bench = Bench(dut)
    await bench.start()
    block = await bench.open_and_close()
    await bench.mark(block, 3)
    assert await bench.pending_row(block) == [3]
    dut._log.info("superblock %d: die 3 pending, erasing", block)

    # Hold every table user with window reads until the erase waits to write its rows
    await bench.victim(block)
    for _ in range(200):
        if len(bench.erases) == bench.dies - 1 and not bench.done_queue:
            break
        await bench.next_cycle()
    dut.tbl_rd.value = table_read(TBL_SB_STATE, block)
    dut.tbl_rd_valid.value = 1
    await ClockCycles(dut.clk, 8)
    await bench.next_cycle()
    assert await bench.erase_state() == ERASE_WRITE, "the erase is not waiting to write"

    # Release the window with a mark waiting, so the mark wins and the erase takes the next cycle
    dut.tbl_rd_valid.value = 0
    dut.mark_block.value = block
    dut.mark_die.value = 5
    dut.mark_valid.value = 1
    mark_ready, erased = await bench.sample("mark_ready", "erased_valid")
    assert mark_ready and not erased, "the mark was not taken ahead of the erase"
    dut.mark_valid.value = 0
    assert await bench.sample("erased_valid"), "the erase did not land between the update's read and write"
    dut._log.info("erase written in the cycle after the mark's read")
    await ClockCycles(dut.clk, 6)
    await bench.next_cycle()

    frozen = await bench.frozen_row(block)
    pending = await bench.pending_row(block)
    dut._log.info("after the erase: frozen %s, pending %s", frozen, pending)
    assert frozen == [3], f"frozen row {frozen}"
    assert pending == [5], f"pending row {pending}, the erase's clear was lost"


@cocotb.test()
async def test_sb_pending_update_during_erase(dut):
    """A die marked while its superblock is erased ends in the new frozen row."""
    bench = Bench(dut)
    await bench.start()
    block = await bench.open_and_close()
    bench.hold_done = True
    await bench.victim(block)
    await ClockCycles(dut.clk, 30)
    await bench.next_cycle()
    await bench.mark(block, 6)
    dut._log.info("superblock %d: die 6 marked with %d erases outstanding", block, len(bench.done_queue))
    bench.hold_done = False
    await bench.wait_erased(block)
    frozen = await bench.frozen_row(block)
    pending = await bench.pending_row(block)
    dut._log.info("after the erase: frozen %s, pending %s", frozen, pending)
    assert frozen == [6], f"frozen row {frozen}"
    assert pending == [], f"pending row {pending}"


@cocotb.test()
async def test_sb_pending_update_at_erase_read(dut):
    """An update whose write lands in the cycle after the erase read its rows is merged
    into the erase's row, and the marked die is not erased."""
    bench = Bench(dut)
    await bench.start()
    block = await bench.open_and_close()

    # Hold the window so the erase waits to read, then let a mark win the first free cycle
    dut.tbl_rd.value = table_read(TBL_SB_STATE, block)
    dut.tbl_rd_valid.value = 1
    await bench.victim(block)
    await ClockCycles(dut.clk, 4)
    await bench.next_cycle()
    assert await bench.erase_state() == ERASE_READ, "the erase is not waiting to read"
    dut.tbl_rd_valid.value = 0
    dut.mark_block.value = block
    dut.mark_die.value = 2
    dut.mark_valid.value = 1
    assert await bench.sample("mark_ready"), "the mark was not taken"
    dut.mark_valid.value = 0
    await ReadOnly()
    assert dut.dut.erase_grant.value, "the erase read did not follow the mark's read"
    await bench.next_cycle()
    await ReadOnly()
    assert dut.dut.erase_merge.value, "the mark's write did not meet the erase's row"
    await bench.next_cycle()
    await bench.wait_erased(block)
    frozen = await bench.frozen_row(block)
    pending = await bench.pending_row(block)
    dut._log.info("after the erase: frozen %s, pending %s", frozen, pending)
    assert frozen == [2], f"frozen row {frozen}"
    assert pending == [], f"pending row {pending}"
    assert (2, block) not in bench.erases, "die 2 was erased after it was marked"


@cocotb.test()
async def test_sb_erase_rounds(dut):
    """Open, close and erase every superblock once and keep the free count."""
    bench = Bench(dut)
    await bench.start()
    blocks = int(dut.blocks.value)
    assert int(dut.free_count.value) == blocks
    for round_number in range(blocks):
        block = await bench.open_and_close()
        await bench.victim(block)
        await bench.wait_erased(block)
        assert int(dut.free_count.value) == blocks, f"round {round_number}: free count {int(dut.free_count.value)}"
    dut._log.info("%d superblocks erased, free count %d", blocks, int(dut.free_count.value))
