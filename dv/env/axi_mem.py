"""AXI memories with error injection and write observers"""

import logging

from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.memory import Memory


class InjectedError(Exception):
    pass


class ErrorPlan:
    """Address ranges that answer SLVERR, each for a number of beats."""

    def __init__(self):
        self.ranges = []
        self.hits = 0

    def add(self, start, length, count=1):
        self.ranges.append([start, start + length, count])

    def clear(self):
        self.ranges = []

    def check(self, address):
        for entry in self.ranges:
            start, end, count = entry
            if start <= address < end and count != 0:
                if count > 0:
                    entry[2] -= 1
                self.hits += 1
                raise InjectedError(f"injected SLVERR at {address:#x}")


class ObservedWrite(AxiRamWrite):
    def __init__(self, owner, *args, **kwargs):
        self.owner = owner
        super().__init__(*args, **kwargs)

    async def _write(self, address, data):
        self.owner.write_errors.check(address)
        self.write(address % self.size, data)
        for observer in self.owner.observers:
            observer(address, data)


class ObservedRead(AxiRamRead):
    def __init__(self, owner, *args, **kwargs):
        self.owner = owner
        super().__init__(*args, **kwargs)

    async def _read(self, address, length):
        self.owner.reads += 1
        self.owner.read_errors.check(address)
        return self.read(address % self.size, length)


class TbAxiRam(Memory):
    """AxiRam with SLVERR on chosen addresses and callbacks on every written beat."""

    def __init__(self, dut, prefix, clock, reset, size):
        super().__init__(size)
        self.observers = []
        self.write_errors = ErrorPlan()
        self.read_errors = ErrorPlan()
        self.reads = 0
        bus = AxiBus.from_prefix(dut, prefix)
        self.write_if = ObservedWrite(self, bus.write, clock, reset, False, mem=self.mem)
        self.read_if = ObservedRead(self, bus.read, clock, reset, False, mem=self.mem)
        for interface in (self.write_if, self.read_if):
            interface.log.setLevel(logging.WARNING)
