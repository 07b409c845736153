"""Front-end command driver and response monitor"""

from collections import deque

from cocotb.triggers import Event, Lock, RisingEdge, ValueChange

from . import refmodel

FIFO_DEPTH = 64


def to_int(handle):
    return int(handle.value)


class FrontEnd:
    """Commands go through the testbench FIFO, which adds random valid gaps."""

    def __init__(self, dut, clock, model, data_ram, log):
        self.dut = dut
        self.clock = clock
        self.model = model
        self.data_ram = data_ram
        self.log = log
        self.push_seq = 0
        self.push_lock = Lock()
        self.pushed = deque()
        self.outstanding = {}
        self.errors = []
        self.responses = 0
        self.accepted = 0
        self.next_tag = 1
        self.listeners = []
        self.progress = Event()

    def start(self, cocotb_start):
        self.dut.push_seq.value = 0
        self.dut.push_flush.value = 0
        self.dut.push_op.value = 0
        self.dut.push_tag.value = 0
        self.dut.push_lpn.value = 0
        self.dut.push_addr.value = 0
        cocotb_start(self.accept_monitor())
        cocotb_start(self.response_monitor())

    def set_backpressure(self, request_gap, response_stall):
        """Chances out of 256 of an idle request cycle and a stalled response cycle."""
        self.dut.cfg_req_gap.value = request_gap
        self.dut.cfg_rsp_stall.value = response_stall

    def allocate_tag(self):
        while self.next_tag in self.outstanding or self.next_tag == 0:
            self.next_tag = (self.next_tag + 1) & 0xFFFF
        tag = self.next_tag
        self.next_tag = (self.next_tag + 1) & 0xFFFF
        return tag

    async def push(self, command):
        """Queue one command. The FIFO is never filled past its depth."""
        # Serialize callers, because two pushes in one cycle would share the push port
        async with self.push_lock:
            while to_int(self.dut.fifo_count) + 1 >= FIFO_DEPTH:
                await ValueChange(self.dut.fifo_count)
            command.tag = self.allocate_tag()
            command.done = Event()
            self.outstanding[command.tag] = command
            self.pushed.append(command)
            self.dut.push_flush.value = 0
            self.dut.push_op.value = command.op
            self.dut.push_tag.value = command.tag
            self.dut.push_lpn.value = command.lpn
            self.dut.push_addr.value = command.addr
            self.push_seq = (self.push_seq + 1) & 0xFFFFFFFF
            self.dut.push_seq.value = self.push_seq
            await RisingEdge(self.clock)
        return command

    async def drop_queued(self):
        """Empty the FIFO of commands not yet accepted, for a reset."""
        self.dut.push_flush.value = 1
        self.push_seq = (self.push_seq + 1) & 0xFFFFFFFF
        self.dut.push_seq.value = self.push_seq
        await RisingEdge(self.clock)
        self.dut.push_flush.value = 0
        for command in self.pushed:
            self.outstanding.pop(command.tag, None)
            command.lost = True
            command.done.set()
        self.pushed.clear()

    def reset(self):
        """Commands accepted before a reset get no response."""
        for command in list(self.outstanding.values()):
            if command.seq is not None:
                self.outstanding.pop(command.tag)
                command.lost = True
                command.done.set()
        self.model.reset()

    async def accept_monitor(self):
        expected = 0
        while True:
            await ValueChange(self.dut.acc_seq)
            seq = to_int(self.dut.acc_seq)
            if seq == 0:
                expected = 0
                continue
            if seq != expected + 1:
                self.errors.append(f"acceptances {expected + 1}-{seq - 1} missed")
            expected = seq
            tag = to_int(self.dut.acc_tag)
            if not self.pushed or self.pushed[0].tag != tag:
                self.errors.append(f"accepted tag {tag:#06x} is not the oldest queued command")
                continue
            command = self.pushed.popleft()
            self.accepted += 1
            self.model.on_accept(command, to_int(self.dut.acc_cycle))
            for listener in self.listeners:
                listener("accept", command)

    async def response_monitor(self):
        expected = 0
        while True:
            await ValueChange(self.dut.rsp_seq)
            seq = to_int(self.dut.rsp_seq)
            if seq == 0:
                expected = 0
                continue
            if seq != expected + 1:
                self.errors.append(f"responses {expected + 1}-{seq - 1} missed")
            expected = seq
            tag = to_int(self.dut.rsp_tag)
            status = to_int(self.dut.rsp_status)
            command = self.outstanding.pop(tag, None)
            if command is None:
                self.errors.append(f"response for tag {tag:#06x} with no command in flight")
                continue
            if command.seq is None:
                self.errors.append(f"{command.name()} responded before it was accepted")
            if command.op == refmodel.READ:
                command.read_data = self.data_ram.read(command.addr, refmodel.PAGE)
            self.responses += 1
            self.model.on_response(command, status, to_int(self.dut.rsp_cycle))
            for listener in self.listeners:
                listener("response", command)
            command.done.set()
            self.progress.set()
