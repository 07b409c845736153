"""Loopback of anf_tb_phy and the die model without the design"""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer

from dv.env import codeword, die_model, onfi
from dv.env.phy import PhyChannel

KIND_CMD, KIND_ADDR, KIND_DIN, KIND_DOUT = range(4)
RX_LATENCY = 4
TIMING = {"t_wb": 2, "t_adl": 3, "t_whr": 3, "t_rhw": 2, "t_rr": 2, "t_feat": 1, "t_ccs": 3, "check_ccs": True}


class Bus:
    """Per-cycle word driver, acceptable here because the loopback is tiny."""

    def __init__(self, dut):
        self.dut = dut
        self.rx = []
        self.dout_cycles = []
        self.cycle = 0

    async def count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.dut.phy_rx_valid.value == 1:
                self.rx.append((self.cycle, int(self.dut.phy_rx_data.value)))
            self.dut.cycle.value = self.cycle

    async def word(self, kind, ce, data=0):
        self.dut.phy_tx.value = kind << 35 | ce << 32 | data
        self.dut.phy_tx_valid.value = 1
        await RisingEdge(self.dut.clk)
        if kind == KIND_DOUT:
            self.dout_cycles.append(self.cycle)
        self.dut.phy_tx_valid.value = 0

    async def idle(self, cycles):
        self.dut.phy_tx_valid.value = 0
        await ClockCycles(self.dut.clk, cycles)

    async def cmd(self, ce, *values):
        for value in values:
            await self.word(KIND_CMD, ce, value)

    async def address(self, ce, column, row=None):
        await self.word(KIND_ADDR, ce, column & 0xFF)
        await self.word(KIND_ADDR, ce, column >> 8 & 0xFF)
        if row is not None:
            for shift in (0, 8, 16):
                await self.word(KIND_ADDR, ce, row >> shift & 0xFF)

    async def row(self, ce, row):
        for shift in (0, 8, 16):
            await self.word(KIND_ADDR, ce, row >> shift & 0xFF)

    async def wait_ready(self, ce, limit=100000):
        for _ in range(limit):
            if int(self.dut.phy_rb_n.value) >> ce & 1:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"ce{ce} stayed busy")

    async def read_words(self, ce, count):
        first = len(self.rx)
        for _ in range(count):
            await self.word(KIND_DOUT, ce)
        await self.idle(RX_LATENCY + 2)
        return [data for _, data in self.rx[first:first + count]]


def make_page(die, block, page, plane):
    """Sixteen data codewords with valid tags (parity left zero)."""
    data = bytearray()
    for position in range(onfi.CW_PER_PAGE):
        lpn = 1000 + page * 64 + plane * 32 + position
        info = codeword.make_info(bytes([position]) * 1024, lpn, position % 4, 9)
        data += codeword.randomize(info, codeword.seed(die, block, page, plane, position))
        data += bytes(onfi.CW_BYTES - len(info))
    return bytes(data)


def words_to_bytes(words):
    return b"".join(word.to_bytes(4, "little") for word in words)


async def setup(dut, flash):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bus = Bus(dut)
    dut.phy_tx_valid.value = 0
    dut.phy_tx.value = 0
    dut.dut_rst_n.value = 1
    dut.cycle.value = 0
    dut.tb_rst_n.value = 0
    await Timer(5, unit="ns")
    dut.tb_rst_n.value = 1
    phy = PhyChannel(dut, 0, flash, dut.clk, dut._log)
    phy.configure(flash.vendor, TIMING, flash.rows)
    phy.keep_ops = True
    phy.start(cocotb.start_soon)
    cocotb.start_soon(bus.count())
    await ClockCycles(dut.clk, 2)
    return bus, phy


async def program_wordline(bus, flash, ce, block, wordline, pages):
    vendor = flash.vendor
    for level in range(onfi.LEVELS):
        page = wordline * onfi.LEVELS + level
        for plane in range(2):
            await bus.cmd(ce, vendor.prefix[level], onfi.PROGRAM)
            await bus.address(ce, 0, flash.rows.encode(block, page, plane))
            await bus.idle(TIMING["t_adl"])
            data = pages[(page, plane)]
            length = onfi.PAGE_TRANSFER_CYCLES if flash.full_pages else len(data)
            for index in range(length):
                await bus.word(KIND_DIN, ce, data[index] if index < len(data) else 0)
            if plane == 0:
                closing = onfi.PROGRAM_MULTI
            elif level < onfi.LEVELS - 1:
                closing = vendor.level_confirm
            else:
                closing = onfi.PROGRAM_END
            await bus.cmd(ce, closing)
            await bus.idle(2)
            await bus.wait_ready(ce)


async def read_back(bus, flash, ce, block, page, plane, column, count):
    await bus.cmd(ce, flash.vendor.prefix[page % 3], onfi.READ_MODE)
    await bus.address(ce, 0, flash.rows.encode(block, page, plane))
    await bus.cmd(ce, onfi.READ_END)
    await bus.idle(2)
    await bus.wait_ready(ce)
    await bus.idle(TIMING["t_rr"])
    await bus.cmd(ce, onfi.COLUMN_CHANGE_ENH)
    await bus.address(ce, column, flash.rows.encode(block, page, plane))
    await bus.cmd(ce, onfi.COLUMN_END)
    await bus.idle(TIMING["t_ccs"])
    return await bus.read_words(ce, count)


async def status(bus, ce):
    await bus.idle(TIMING["t_rr"])
    await bus.cmd(ce, onfi.STATUS)
    await bus.idle(TIMING["t_whr"])
    words = await bus.read_words(ce, 1)
    return words[0] & 0xFF


@cocotb.test()
async def loopback_program_read(dut):
    """Program one wordline, read it back, check latency, status and ready/busy."""
    flash = die_model.Flash(geometry=onfi.Geometry(channels=1), timing=die_model.DieTiming.short(t_r=200),
                            whole_codewords=False)
    bus, phy = await setup(dut, flash)
    ce, block, wordline = 1, 3, 0
    die = flash.geometry.die_number(0, ce)
    pages = {}
    for page in range(3):
        for plane in range(2):
            raw = make_page(die, block, page, plane)
            pages[(page, plane)] = [int.from_bytes(raw[4 * index:4 * index + 4], "little")
                                    for index in range(onfi.PAGE_TRANSFER_CYCLES)]

    dut._log.info("programming block %d wordline %d on ce%d", block, wordline, ce)
    await program_wordline(bus, flash, ce, block, wordline, pages)
    assert not flash.errors, flash.errors
    assert flash.stats["programs"] == 1
    assert flash.stats["data_codewords"] == 96, flash.stats
    assert flash.codeword_tag(die, block, 2, 1, 13).lpn == 1000 + 2 * 64 + 32 + 13
    value = await status(bus, ce)
    dut._log.info("status after program %02Xh", value)
    assert value & onfi.STATUS_RDY and not value & onfi.STATUS_FAIL

    dut._log.info("reading every page back at column 16")
    for (page, plane), words in pages.items():
        got = await read_back(bus, flash, ce, block, page, plane, 16, 8)
        assert got == words[4:12], f"page {page} plane {plane}: {got} != {words[4:12]}"

    latencies = {rx_cycle - dout_cycle for dout_cycle, (rx_cycle, _) in zip(bus.dout_cycles, bus.rx)}
    dut._log.info("data-out latency %s cycles", sorted(latencies))
    # The Python cycle count samples one edge late, so the figure reads one above the SV latency
    assert len(latencies) == 1 and min(latencies) - 1 == RX_LATENCY
    assert not flash.errors, flash.errors
    assert phy.violations()[0] == 0, onfi.flag_text(phy.violations()[1])
    assert not phy.errors, phy.errors


@cocotb.test()
async def loopback_errors_and_features(dut):
    """Program failure status, features, a timing violation and an erased-page read."""
    flash = die_model.Flash(geometry=onfi.Geometry(channels=1), timing=die_model.DieTiming.short(t_r=200),
                            whole_codewords=False)
    flash.full_pages = False
    bus, phy = await setup(dut, flash)
    ce = 2
    pages = {(page, plane): [page] * 16 for page in range(3) for plane in range(2)}

    dut._log.info("program with an injected failure")
    flash.inject("program_fail", flash.geometry.die_number(0, ce))
    await program_wordline(bus, flash, ce, 0, 0, pages)
    value = await status(bus, ce)
    assert value & onfi.STATUS_FAIL, f"status {value:02X}h"

    dut._log.info("set and get a read-offset feature")
    await bus.cmd(ce, onfi.SET_FEATURES)
    await bus.word(KIND_ADDR, ce, flash.vendor.feat_offset[1])
    await bus.idle(TIMING["t_adl"])
    await bus.word(KIND_DIN, ce, 0xFDFDFDFD)
    await bus.idle(TIMING["t_feat"] * 8)
    await bus.cmd(ce, onfi.GET_FEATURES)
    await bus.word(KIND_ADDR, ce, flash.vendor.feat_offset[1])
    await bus.idle(TIMING["t_feat"] * 8 + TIMING["t_rr"])
    words = await bus.read_words(ce, 1)
    assert [word & 0xFF for word in words] == [0xFD], words
    assert flash.dies[flash.geometry.die_number(0, ce)].offsets == [0, -3, 0]

    dut._log.info("data in too soon after the address")
    before = phy.violations()[0]
    await bus.cmd(ce, onfi.PROGRAM)
    await bus.address(ce, 0, flash.rows.encode(0, 3, 0))
    await bus.word(KIND_DIN, ce, 0)
    await bus.cmd(ce, onfi.PROGRAM_MULTI)
    await bus.idle(2)
    await bus.wait_ready(ce)
    count, mask = phy.violations()
    assert count > before and mask & 1, onfi.flag_text(mask)

    dut._log.info("a word on the channel inside T_WB after a reset")
    await bus.cmd(ce, onfi.RESET)
    await bus.cmd(ce, onfi.STATUS)
    await bus.idle(2)
    await bus.wait_ready(ce)
    assert phy.violations()[1] >> onfi.FLAG_NAMES.index("t_wb") & 1, onfi.flag_text(phy.violations()[1])
    flash.errors.clear()
    flash.dies[flash.geometry.die_number(0, ce)].pending_program = {}

    dut._log.info("erase both planes, then read an erased page")
    for plane, closing in ((0, onfi.ERASE_MULTI), (1, onfi.ERASE_END)):
        await bus.cmd(ce, onfi.ERASE)
        await bus.row(ce, flash.rows.encode(0, 0, plane))
        await bus.cmd(ce, closing)
        await bus.idle(2)
        await bus.wait_ready(ce)
    assert flash.stats["erases"] == 1
    await read_back(bus, flash, ce, 0, 0, 0, 0, 1)
    assert any("erased page" in text for text in flash.errors), flash.errors


@cocotb.test()
async def loopback_suspend(dut):
    """A read inside an erase suspend, then resume with the remaining time."""
    timing = die_model.DieTiming.short(t_r=200)
    timing.t_bers = 3000
    flash = die_model.Flash(geometry=onfi.Geometry(channels=1), timing=timing, whole_codewords=False)
    flash.full_pages = False
    bus, phy = await setup(dut, flash)
    ce = 0
    pages = {(page, plane): [0x55AA0000 | page] * 8 for page in range(3) for plane in range(2)}
    await program_wordline(bus, flash, ce, 5, 0, pages)

    await bus.cmd(ce, onfi.ERASE)
    await bus.row(ce, flash.rows.encode(7, 0, 0))
    await bus.cmd(ce, onfi.ERASE_END)
    await bus.idle(500)
    start = bus.cycle
    await bus.cmd(ce, flash.vendor.erase_suspend)
    await bus.idle(2)
    await bus.wait_ready(ce)
    dut._log.info("erase suspended after %d cycles", bus.cycle - start)
    got = await read_back(bus, flash, ce, 5, 1, 1, 0, 2)
    assert got == pages[(1, 1)][:2]
    await bus.cmd(ce, flash.vendor.erase_resume)
    await bus.idle(2)
    resumed = bus.cycle
    await bus.wait_ready(ce)
    remaining = bus.cycle - resumed
    dut._log.info("erase finished %d cycles after resume", remaining)
    assert 2000 < remaining < 3000
    assert flash.stats["erase_resumes"] == 1
    assert not flash.errors, flash.errors
    single = [op.cmds for op in phy.ops if op.cmds[-1] in flash.vendor.busy_opcodes() and not op.din]
    assert [flash.vendor.erase_suspend] in single and [flash.vendor.erase_resume] in single, single
