"""cocotb binding of anf_tb_phy: operations in, busy, status and pages out"""

from collections import deque

from cocotb.triggers import Event, RisingEdge, ValueChange

from . import die_model, onfi


def to_int(handle):
    return int(handle.value)


class PhyChannel:
    def __init__(self, handle, channel, flash, clock, log):
        self.handle = handle
        self.channel = channel
        self.flash = flash
        self.clock = clock
        self.log = log
        self.queue = deque()
        self.wake = Event()
        self.listeners = []
        self.codeword_listeners = []
        self.codewords = 0
        self.ops = []
        self.keep_ops = False
        self.expected_seq = 0
        self.errors = []
        self.ctl_seq = 0
        self.load_seq = 0

    def configure(self, vendor, timing, rows):
        handle = self.handle
        handle.cfg_vendor_mask.value = vendor.vendor_mask()
        handle.cfg_t_wb.value = timing.get("t_wb", 0)
        handle.cfg_t_adl.value = timing.get("t_adl", 0)
        handle.cfg_t_whr.value = timing.get("t_whr", 0)
        handle.cfg_t_ccs.value = timing.get("t_ccs", 0)
        handle.cfg_t_rhw.value = timing.get("t_rhw", 0)
        handle.cfg_t_rr.value = timing.get("t_rr", 0)
        handle.cfg_t_feat.value = timing.get("t_feat", 0)
        handle.cfg_check_ccs.value = 1 if timing.get("check_ccs") else 0
        handle.cfg_plane_bit.value = rows.plane_bit
        handle.cfg_meter_enable.value = 0
        handle.cfg_meter_window.value = 0
        handle.cfg_suspend_program.value = vendor.prog_suspend
        handle.cfg_suspend_erase.value = vendor.erase_suspend
        handle.ctl_seq.value = 0
        handle.load_seq.value = 0
        handle.ctl_ce.value = 0
        handle.ctl_busy_valid.value = 0
        handle.ctl_busy_cycles.value = 0
        handle.ctl_status_valid.value = 0
        handle.ctl_status.value = 0
        handle.load_ce.value = 0
        handle.load_plane.value = 0

    def start(self, cocotb_start):
        cocotb_start(self.monitor())
        cocotb_start(self.driver())
        cocotb_start(self.codeword_monitor())

    def read_op(self):
        handle = self.handle
        cmd_count = to_int(handle.txn_cmd_count)
        addr_count = to_int(handle.txn_addr_count)
        din_words = to_int(handle.txn_din_words)
        cmd_bits = to_int(handle.txn_cmds)
        addr_bits = to_int(handle.txn_addrs)
        din = b""
        if din_words:
            raw = to_int(handle.txn_din).to_bytes(onfi.PAGE_BYTES, "little")
            din = raw[:4 * din_words]
        return onfi.PhyOp(
            channel=self.channel,
            ce=to_int(handle.txn_ce),
            status_op=bool(to_int(handle.txn_status_op)),
            cmds=[cmd_bits >> (8 * index) & 0xFF for index in range(cmd_count)],
            addr_after=to_int(handle.txn_addr_after),
            addrs=[addr_bits >> (8 * index) & 0xFF for index in range(addr_count)],
            din=din,
            dout_words=to_int(handle.txn_dout_words),
            start=to_int(handle.txn_start),
            end=to_int(handle.txn_end),
            flags=to_int(handle.txn_flags),
        )

    async def monitor(self):
        while True:
            await ValueChange(self.handle.txn_seq)
            seq = to_int(self.handle.txn_seq)
            if seq == 0:
                self.expected_seq = 0
                continue
            if seq != self.expected_seq + 1:
                self.errors.append(f"ch{self.channel}: operations {self.expected_seq + 1}-{seq - 1} missed")
            self.expected_seq = seq
            op = self.read_op()
            op.seq = seq
            if self.keep_ops:
                self.ops.append(op)
            actions = self.flash.handle(op)
            for listener in self.listeners:
                listener(op)
            loads = [action for action in actions if isinstance(action, die_model.Load)]
            others = [action for action in actions if not isinstance(action, die_model.Load)]
            self.queue.extend(loads + others)
            if self.queue:
                self.wake.set()

    async def driver(self):
        handle = self.handle
        while True:
            if not self.queue:
                self.wake.clear()
                await self.wake.wait()
                continue
            action = self.queue.popleft()
            if isinstance(action, die_model.Load):
                handle.load_ce.value = action.ce
                handle.load_plane.value = action.plane
                handle.load_data.value = int.from_bytes(action.data, "little")
                self.load_seq = (self.load_seq + 1) & 0xFFFFFFFF
                handle.load_seq.value = self.load_seq
            else:
                handle.ctl_ce.value = action.ce
                handle.ctl_busy_valid.value = 1
                handle.ctl_busy_cycles.value = min(action.cycles, 0xFFFFFFFF)
                handle.ctl_status_valid.value = 1
                handle.ctl_status.value = action.status
                self.ctl_seq = (self.ctl_seq + 1) & 0xFFFFFFFF
                handle.ctl_seq.value = self.ctl_seq
            await RisingEdge(self.clock)

    async def codeword_monitor(self):
        """One report per codeword moved out of a page register."""
        while True:
            await ValueChange(self.handle.cw_seq)
            self.codewords += 1
            report = (to_int(self.handle.cw_ce), to_int(self.handle.cw_start), to_int(self.handle.cw_end),
                      to_int(self.handle.cw_between))
            for listener in self.codeword_listeners:
                listener(self.channel, *report)

    def violations(self):
        return to_int(self.handle.viol_count), to_int(self.handle.viol_mask)
