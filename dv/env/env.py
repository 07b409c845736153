"""Top-level testbench environment around anf_tb"""

import struct
import zlib

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import First, RisingEdge, Timer, ValueChange

from dv.models import channel

from . import die_model, onfi, refmodel
from .axi_mem import TbAxiRam
from .frontend import FrontEnd
from .phy import PhyChannel
from .regs import Registers, parse_header

CLOCK_NS = 2
MAP_RAM_BYTES = 1 << 21
MAP_BASE = 0x10_0000
DATA_RAM_BYTES = 1 << 25
BUFFER_BASE = 0x40_0000
BUFFERS = (DATA_RAM_BYTES - BUFFER_BASE) // refmodel.PAGE
READY_LIMIT_CI = 192
TABLE_CROSSOVER = 0.003
TIMING_FIELDS = {
    "ONFI_TIMING0": ("T_WB", "T_WHR", "T_ADL", "T_CCS"),
    "ONFI_TIMING1": ("T_RHW", "T_RR", "T_FEAT"),
}


class WatchdogError(AssertionError):
    pass


class AnfEnv:
    def __init__(self, dut, seed=1, timing=None, errors=None, capacity=4096, fill_timeout=3000,
                 backpressure=True, geometry=onfi.CI_GEOMETRY):
        self.dut = dut
        self.log = dut._log
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.capacity = capacity
        self.fill_timeout = fill_timeout
        self.backpressure = backpressure
        self.geometry = geometry
        self.vendor = onfi.VendorOpcodes()
        self.rows = onfi.RowLayout()
        self.flash = die_model.Flash(geometry=geometry, timing=timing or die_model.DieTiming.short(),
                                     errors=errors, vendor=self.vendor, rows=self.rows, seed=seed)
        self.defs = parse_header()
        self.check_codes()
        self.model = refmodel.ReferenceModel(capacity, self.log)
        self.errors = []
        self.free_buffers = list(range(BUFFERS))
        self.buffer_owner = {}
        self.chunks = {}
        self.chunk_stats = {"checked": 0, "zeros": 0}
        self.next_write_id = 1
        self.lpn_order = self.rng.permutation(capacity)
        self.lpn_cursor = 0
        self.watchdog_window = 200_000
        self.command_age_limit = 2_000_000
        self.failure = None
        self.aw_listeners = []
        self.frame_offset = None
        self.phase_errors = 0
        self.last_codeword = {}
        self.llr_entries = self.default_llr_table()

    def default_llr_table(self):
        """Quantized LLR table of the die model's channel: the threshold-voltage table when
        the die model reads voltages, else the hard table of its raw bit error rate."""
        model = self.flash.error_model
        if model.sigma is not None:
            return channel.quantize(channel.tv_table(model.sigma, model.step))
        crossover = model.base_ber if model.base_ber > 0.0 else TABLE_CROSSOVER
        return channel.quantize(channel.bsc_table(crossover))

    def check_codes(self):
        """The model's opcodes and status codes must be the header's."""
        for name, value in (("OP_READ", refmodel.READ), ("OP_WRITE", refmodel.WRITE), ("OP_TRIM", refmodel.TRIM),
                            ("OP_FLUSH", refmodel.FLUSH), ("ST_OK", refmodel.OK), ("ST_INVALID", refmodel.INVALID),
                            ("ST_UNCORRECTABLE", refmodel.UNCORRECTABLE),
                            ("ST_DATA_INTEGRITY", refmodel.DATA_INTEGRITY), ("ST_BUS_ERROR", refmodel.BUS_ERROR)):
            header = self.defs[f"ANF_{name}"]
            assert header == value, f"ANF_{name} is {header} in sw/anf_regs.h, the model uses {value}"

    # Bring-up
    async def start(self, clock=True):
        """clock=False leaves the clock and the testbench reset to another instance's
        environment, which must have started first."""
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
            dut.tb_rst_n.value = 0
        dut.rst_n.value = 0
        dut.cfg_req_gap.value = 0
        dut.cfg_rsp_stall.value = 0
        dut.cfg_axi_stall.value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, "s_apb_" + name).value = 0
        if clock:
            await Timer(3 * CLOCK_NS, unit="ns")
            dut.tb_rst_n.value = 1

        self.map_ram = TbAxiRam(dut, "u_map_mem", dut.map_mem_pause, MAP_RAM_BYTES)
        self.data_ram = TbAxiRam(dut, "u_dat_mem", dut.dat_mem_pause, DATA_RAM_BYTES)
        self.data_ram.observers.append(self.observe_data_write)
        self.regs = Registers(dut, dut.clk, self.log, self.defs)
        self.frontend = FrontEnd(dut, dut.clk, self.model, self.data_ram, self.log)
        self.frontend.start(cocotb.start_soon)
        self.phys = []
        for channel in range(self.geometry.channels):
            handle = self.phy_handle(channel)
            phy = PhyChannel(handle, channel, self.flash, dut.clk, self.log)
            phy.configure(self.vendor, self.onfi_timing(), self.rows)
            phy.start(cocotb.start_soon)
            self.phys.append(phy)
        if self.backpressure:
            self.set_backpressure(40, 60, 0.2)
        for phy in self.phys:
            phy.codeword_listeners.append(self.check_frame_phase)
        cocotb.start_soon(self.watch_aw())
        cocotb.start_soon(self.watchdog())
        self.fill_map()

    def phy_handle(self, channel):
        """The generate scope is an array or a plain name, depending on what VPI exposes."""
        try:
            return self.dut.g_phy[channel].u_phy
        except (TypeError, AttributeError, IndexError, KeyError):
            return self.dut[f"g_phy[{channel}]"].u_phy

    def set_backpressure(self, request_gap, response_stall, axi_stall):
        """Chances out of 256: an idle request cycle, a stalled response cycle and a
        stalled cycle on every AXI channel (applied in anf_tb, not in Python).
        A chance of 255 holds the port."""
        self.frontend.set_backpressure(request_gap, response_stall)
        self.dut.cfg_axi_stall.value = min(254, int(axi_stall * 256))

    def fill_map(self):
        length = (4 * self.capacity + 15) // 16 * 16
        self.map_ram.write(MAP_BASE, b"\xff" * length)

    def onfi_timing(self, overrides=None):
        """Gaps the checker enforces: the header's reset values unless written."""
        values = {}
        for register, fields in TIMING_FIELDS.items():
            reset = self.defs[f"ANF_{register}_RESET"]
            for name in fields:
                shift = self.defs[f"ANF_{register}_{name}_SHIFT"]
                mask = self.defs[f"ANF_{register}_{name}_MASK"]
                values[name.lower()] = (reset & mask) >> shift
        values.update(overrides or {})
        values["check_ccs"] = True
        return values

    def cycle(self):
        return int(self.dut.cycle.value)

    async def cycles(self, count):
        await Timer(count * CLOCK_NS, unit="ns")

    async def reset_dut(self, cycles=8, before_release=None):
        """Assert rst_n for a few cycles. Dies keep their state, as on a board.
        before_release can queue accesses for the first cycle after reset."""
        self.log.info("asserting rst_n for %d cycles", cycles)
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        self.flash.block_reset()
        await self.frontend.drop_queued()
        self.frontend.reset()
        await self.cycles(cycles)
        self.frame_offset = None
        self.last_codeword = {}
        if before_release is not None:
            await before_release()
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.released_at = self.cycle()

    def compose(self, register, **fields):
        value = 0
        for name, field_value in fields.items():
            shift = self.defs.get(f"ANF_{register}_{name}_SHIFT", 0)
            mask = self.defs[f"ANF_{register}_{name}_MASK"]
            value |= (field_value << shift) & mask
        return value

    async def wait_ready(self, limit=READY_LIMIT_CI + 64):
        """Poll STATUS.READY, which must rise within the specified walk time."""
        start = self.cycle()
        mask = self.defs["ANF_STATUS_READY_MASK"]
        while not await self.regs.read("STATUS") & mask:
            if self.cycle() - start > limit:
                raise AssertionError(f"STATUS.READY still low {self.cycle() - start} cycles after reset")
        self.log.info("STATUS.READY after %d cycles", self.cycle() - start)

    async def write_table(self, table, entries, start_index=0):
        auto = self.defs["ANF_TBL_CTRL_AUTO_INC_MASK"]
        await self.regs.write("TBL_CTRL", table | auto)
        await self.regs.write("TBL_INDEX", start_index)
        for value in entries:
            await self.regs.write("TBL_DATA_LO", value & 0xFFFFFFFF)
            await self.regs.write("TBL_DATA_HI", value >> 32 & 0xFFFFFFFF)
            await self.regs.write("TBL_CMD", self.defs["ANF_TBL_CMD_WRITE_MASK"])

    async def read_table(self, table, index, limit=200):
        """One table window read. Returns None when the owner does not answer."""
        await self.regs.write("TBL_CTRL", table)
        await self.regs.write("TBL_INDEX", index)
        await self.regs.write("TBL_CMD", self.defs["ANF_TBL_CMD_READ_MASK"])
        for _ in range(limit):
            status = await self.regs.read("TBL_STATUS")
            if not status & self.defs["ANF_TBL_STATUS_BUSY_MASK"]:
                break
        if status & self.defs["ANF_TBL_STATUS_TIMEOUT_MASK"]:
            await self.regs.write("TBL_STATUS", self.defs["ANF_TBL_STATUS_TIMEOUT_MASK"])
            return None
        low = await self.regs.read("TBL_DATA_LO")
        high = await self.regs.read("TBL_DATA_HI")
        return low | high << 32

    def channel_table(self):
        vendor = self.vendor
        entries = [0] * 32
        entries[0:3] = vendor.prefix
        entries[3] = vendor.prog_suspend
        entries[4] = vendor.prog_resume
        entries[5] = vendor.erase_suspend
        entries[6] = vendor.erase_resume
        entries[7] = vendor.level_confirm
        entries[8:11] = vendor.feat_offset
        entries[11] = vendor.offset_default
        entries += [0] * 32
        for level in range(onfi.LEVELS):
            for step, value in enumerate(vendor.offset_values):
                entries[16 + 16 * level + step] = (value & 0xFF) * 0x01010101
        return entries

    async def init(self, reset_cycles=8, suspend=True, extra=None):
        """Reset the block, program the policy registers and tables, enable intake."""
        await self.reset_dut(reset_cycles)
        await self.wait_ready()
        await self.configure(suspend, extra)

    async def configure(self, suspend=True, extra=None, restore=None):
        """Program the registers and tables, let restore(env) load a drive that holds data, then
        enable intake."""
        await self.regs.write("LPN_CAPACITY", self.capacity)
        await self.regs.write("MAP_BASE_LO", MAP_BASE & 0xFFFFFFFF)
        await self.regs.write("MAP_BASE_HI", MAP_BASE >> 32)
        await self.regs.write("FILL_TIMEOUT", self.fill_timeout)
        timing = self.flash.timing
        await self.regs.write("TIMEOUT_READ", min(0xFFFFFF, 20 * timing.t_r))
        await self.regs.write("TIMEOUT_PROG", min(0xFFFFFF, 20 * timing.t_prog))
        await self.regs.write("TIMEOUT_ERASE", min(0xFFFFFF, 20 * timing.t_bers))
        await self.regs.write("TIMEOUT_RESET", min(0xFFFFFF, 20 * timing.t_rst))
        for name, value in (extra or {}).items():
            await self.regs.write(name, value)
        await self.write_table(self.defs["ANF_TBL_CHAN_OP"], self.channel_table())
        await self.write_table(self.defs["ANF_TBL_LLR"], [value & self.defs["ANF_LLR_VALUE_MASK"]
                                                          for value in self.llr_entries])
        if restore is not None:
            await restore(self)
        control = self.defs["ANF_CTRL_INTAKE_ENABLE_MASK"]
        if suspend:
            control |= self.defs["ANF_CTRL_SUSPEND_ENABLE_MASK"]
        await self.regs.write("CTRL", control)
        self.log.info("firmware set-up done at cycle %d", self.cycle())

    # Commands
    def take_buffer(self, command):
        index = self.free_buffers.pop(0)
        command.buffer = index
        command.addr = BUFFER_BASE + index * refmodel.PAGE
        self.buffer_owner[command.addr] = command
        for chunk in range(refmodel.PAGE // refmodel.CHUNK):
            self.chunks.pop(command.addr + chunk * refmodel.CHUNK, None)

    def fresh_lpns(self, count):
        """LPNs not handed out before in this test, spread over the capacity."""
        chosen = self.lpn_order[self.lpn_cursor:self.lpn_cursor + count]
        self.lpn_cursor += count
        assert len(chosen) == count, "LPN capacity used up"
        return [int(value) for value in chosen]

    def release_buffer(self, command):
        if getattr(command, "buffer", None) is not None:
            self.buffer_owner.pop(command.addr, None)
            self.free_buffers.append(command.buffer)
            command.buffer = None

    async def submit(self, command):
        if command.op in (refmodel.READ, refmodel.WRITE):
            self.take_buffer(command)
        if command.op == refmodel.WRITE:
            command.write_id = self.next_write_id
            self.next_write_id += 1
            command.data = refmodel.make_write_data(command.write_id, command.lpn, self.rng)
            self.data_ram.write(command.addr, command.data)
            self.model.register_write(command)
        await self.frontend.push(command)
        cocotb.start_soon(self.retire(command))
        return command

    async def retire(self, command):
        await command.done.wait()
        self.release_buffer(command)

    async def write(self, lpn, allowed=None):
        return await self.submit(refmodel.Command(refmodel.WRITE, lpn=lpn, allowed=allowed))

    async def read(self, lpn, allowed=None):
        return await self.submit(refmodel.Command(refmodel.READ, lpn=lpn, allowed=allowed))

    async def trim(self, lpn):
        return await self.submit(refmodel.Command(refmodel.TRIM, lpn=lpn))

    async def flush(self):
        return await self.submit(refmodel.Command(refmodel.FLUSH))

    async def raw(self, op, lpn, addr=0):
        return await self.submit(refmodel.Command(op, lpn=lpn, addr=addr))

    async def wait_done(self, commands, limit_cycles=2_000_000):
        """Wait for every command to respond (or be lost at a reset)."""
        deadline = self.cycle() + limit_cycles
        for command in commands:
            while not command.done.is_set():
                if self.failure:
                    raise WatchdogError(self.failure)
                if self.cycle() > deadline:
                    pending = [item.name() for item in commands if not item.done.is_set()]
                    raise WatchdogError(f"{len(pending)} commands without response after "
                                        f"{limit_cycles} cycles: {', '.join(pending[:6])}")
                await First(command.done.wait(), Timer(2000 * CLOCK_NS, unit="ns"))

    async def wait_quiet(self, quiet_cycles=2000, limit_cycles=500_000):
        """Wait until no die operation has closed for a while and every die is ready."""
        deadline = self.cycle() + limit_cycles
        while self.cycle() < deadline:
            before = sum(phy.expected_seq for phy in self.phys)
            await self.cycles(quiet_cycles)
            after = sum(phy.expected_seq for phy in self.phys)
            ready = all(int(phy.handle.phy_rb_n.value) & 0xF == 0xF for phy in self.phys)
            if before == after and ready:
                return
        raise WatchdogError("dies never went quiet")

    # Invariant: no failing byte reaches AXI
    def observe_data_write(self, address, data):
        offset = 0
        while offset < len(data):
            region = (address + offset) & ~(refmodel.CHUNK - 1)
            start = (address + offset) - region
            length = min(len(data) - offset, refmodel.CHUNK - start)
            entry = self.chunks.setdefault(region, [0, bytearray(refmodel.CHUNK)])
            entry[1][start:start + length] = data[offset:offset + length]
            entry[0] += length
            if entry[0] >= refmodel.CHUNK:
                del self.chunks[region]
                self.check_chunk(region, bytes(entry[1]))
            offset += length

    def check_chunk(self, region, chunk):
        page = region & ~(refmodel.PAGE - 1)
        index = (region - page) // refmodel.CHUNK
        command = self.buffer_owner.get(page)
        if command is None or command.op != refmodel.READ or command.status is not None:
            self.errors.append(f"1 KiB written at {region:#x} with no read in flight there")
            return
        command.chunks_written.add(index)
        if chunk == bytes(refmodel.CHUNK):
            self.chunk_stats["zeros"] += 1
            return
        parsed = refmodel.parse_chunk(chunk)
        if parsed is None or parsed[1] != command.lpn or parsed[2] != index:
            self.errors.append(f"{command.name()}: 1 KiB at index {index} fails its check: {parsed}")
            return
        head = struct.pack("<I", command.lpn)
        for key in self.flash.find_codewords(command.lpn, index):
            tag = self.flash.codeword_tag(*key)
            trailer = head + struct.pack("<Q", index | tag.sequence << 2)
            if zlib.crc32(chunk + trailer) == tag.crc:
                self.chunk_stats["checked"] += 1
                return
        self.errors.append(f"{command.name()}: 1 KiB at index {index} matches no tag CRC on the media")

    # Codeword data-out phase
    def check_frame_phase(self, channel, ce, start, end, between):
        """Aligned codewords start at the channel's phase of one 288-cycle frame. A codeword
        that continues a stream (right after the last one, or after only a queued data
        out's own seven words and gaps) may start anywhere."""
        previous = self.last_codeword.get(channel)
        self.last_codeword[channel] = end
        timing = self.onfi_timing()
        data_out_gap = timing["t_rhw"] + timing["t_ccs"] + 7 + 4
        if previous is not None and (start == previous + 1 or (between == 7 and start - previous <= data_out_gap)):
            return
        offset = (start - onfi.FRAME_PHASE * channel) % onfi.FRAME_CYCLES
        if self.frame_offset is None:
            self.frame_offset = offset
        elif offset != self.frame_offset:
            self.phase_errors += 1
            if self.phase_errors <= 4:
                self.errors.append(f"ch{channel} ce{ce}: codeword data out at cycle {start} is "
                                   f"{(offset - self.frame_offset) % onfi.FRAME_CYCLES} cycles off its frame phase")

    # Data-port address stamps
    async def watch_aw(self):
        while True:
            await ValueChange(self.dut.dat_aw_seq)
            address = int(self.dut.dat_aw_addr.value)
            stamp = int(self.dut.dat_aw_cycle.value)
            for listener in self.aw_listeners:
                listener(address, stamp)

    # Watchdog
    def progress_count(self):
        return (self.frontend.responses + self.frontend.accepted
                + sum(phy.expected_seq for phy in self.phys) + self.data_ram.reads + self.map_ram.reads
                + self.chunk_stats["checked"] + self.chunk_stats["zeros"])

    async def watchdog(self):
        last = self.progress_count()
        while True:
            await self.cycles(self.watchdog_window)
            now = self.cycle()
            count = self.progress_count()
            waiting = [command for command in self.frontend.outstanding.values() if command.seq is not None]
            if waiting and count == last:
                self.failure = (f"no progress for {self.watchdog_window} cycles with "
                                f"{len(waiting)} commands in flight")
            for command in waiting:
                if now - command.accept_cycle > self.command_age_limit:
                    self.failure = f"{command.name()} in flight for {now - command.accept_cycle} cycles"
            if self.failure:
                self.log.error("watchdog: %s", self.failure)
                raise WatchdogError(self.failure)
            last = count

    # End of test
    def finish(self, expect_flash_clean=True):
        errors = list(self.errors)
        errors += self.frontend.errors
        errors += self.model.finish()
        for phy in self.phys:
            count, mask = phy.violations()
            if count:
                errors.append(f"ch{phy.channel}: {count} bus violations ({onfi.flag_text(mask)})")
            errors += phy.errors
        if expect_flash_clean:
            errors += self.flash.errors
        if self.failure:
            errors.append(self.failure)
        stats = self.flash.stats
        self.log.info("die model: %d programs, %d array reads, %d erases, %d raw bit errors",
                      stats["programs"], stats["array_reads"], stats["erases"], stats["raw_bit_errors"])
        self.log.info("data buffer: %d chunks checked against media tags, %d zero chunks",
                      self.chunk_stats["checked"], self.chunk_stats["zeros"])
        for text in errors[:20]:
            self.log.error("%s", text)
        assert not errors, f"{len(errors)} errors, first: {errors[0]}"
