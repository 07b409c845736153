"""AXI memories of anf_tb with planted faults and write observers"""

import ctypes

import numpy as np

import cocotb
from cocotb.triggers import First, ValueChange

# Word offsets of the C structure in dv/tb/anf_tb_axi_mem.cpp
PLAN_RANGES = 16
PLAN_WORDS = 2 + 3 * PLAN_RANGES
JOURNAL_ENTRIES = 1024
JOURNAL_WORDS = 2 + 2 * JOURNAL_ENTRIES
HEADER_WORDS = 3
READ_PLAN = HEADER_WORDS
WRITE_PLAN = READ_PLAN + PLAN_WORDS
READ_JOURNAL = WRITE_PLAN + PLAN_WORDS
WRITE_JOURNAL = READ_JOURNAL + JOURNAL_WORDS
STRUCT_WORDS = WRITE_JOURNAL + JOURNAL_WORDS

# Bits of the pause vector
PAUSE_BITS = {"aw": 0, "w": 1, "b": 2, "ar": 3, "r": 4}


def words_at(address, count, dtype):
    buffer = (ctypes.c_uint8 * (count * np.dtype(dtype).itemsize)).from_address(address)
    return np.frombuffer(buffer, dtype=dtype)


class ErrorPlan:
    """Address ranges that answer SLVERR, each for a number of beats (negative for every beat)."""

    def __init__(self, words):
        self.words = words

    def add(self, start, length, count=1):
        used = int(self.words[0])
        assert used < PLAN_RANGES, f"more than {PLAN_RANGES} fault ranges"
        self.words[2 + 3 * used:5 + 3 * used] = (start, start + length, count)
        self.words[0] = used + 1

    def clear(self):
        self.words[0] = 0

    @property
    def hits(self):
        return int(self.words[1])


class Channel:
    """pause holds one channel: ready low on a sink, valid low on a source."""

    def __init__(self, owner, bit):
        self.owner = owner
        self.mask = 1 << bit

    @property
    def pause(self):
        return bool(self.owner.paused & self.mask)

    @pause.setter
    def pause(self, value):
        self.owner.paused = self.owner.paused | self.mask if value else self.owner.paused & ~self.mask
        self.owner.pause_signal.value = self.owner.paused


class Port:
    def __init__(self, owner):
        self.owner = owner
        for name, bit in PAUSE_BITS.items():
            setattr(self, f"{name}_channel", Channel(owner, bit))


class ReadPort(Port):
    """Wrapping _read, as a test does to see each read beat, starts the beat journal."""

    def __init__(self, owner):
        super().__init__(owner)
        self.hook = None

    async def default_read(self, address, length):
        return self.owner.read(address, length)

    @property
    def _read(self):
        return self.hook or self.default_read

    @_read.setter
    def _read(self, function):
        if self.hook is None:
            self.owner.clear_journal(READ_JOURNAL)
            cocotb.start_soon(self.owner.replay_reads())
        self.hook = function


class TbAxiRam:
    """One anf_tb_axi_mem, reached through its C structure for back-door reads and writes."""

    def __init__(self, dut, instance, pause, size):
        self.instance = getattr(dut, instance)
        self.pause_signal = pause
        self.paused = 0
        pause.value = 0
        address = int(self.instance.storage.value)
        self.words = words_at(address, STRUCT_WORDS, np.int64)
        assert self.words[0] == size, f"{instance} holds {self.words[0]} bytes, the environment expects {size}"
        self.size = size
        self.lanes = int(self.words[1])
        self.mem = words_at(int(self.words[2]), size, np.uint8)
        self.observers = []
        self.read_errors = ErrorPlan(self.words[READ_PLAN:READ_PLAN + PLAN_WORDS])
        self.write_errors = ErrorPlan(self.words[WRITE_PLAN:WRITE_PLAN + PLAN_WORDS])
        self.read_if = ReadPort(self)
        self.write_if = Port(self)
        self.rst_n = dut.rst_n
        cocotb.start_soon(self.replay_writes())

    @property
    def reads(self):
        """Beats read through the port."""
        return int(self.instance.read_beats.value)

    def read(self, address, length):
        start = address % self.size
        return self.mem[start:start + length].tobytes()

    def write(self, address, data):
        start = address % self.size
        self.mem[start:start + len(data)] = np.frombuffer(bytes(data), dtype=np.uint8)

    def clear_journal(self, offset):
        self.words[offset:offset + 2] = 0

    def take_journal(self, offset):
        count = int(self.words[offset])
        lost = int(self.words[offset + 1])
        assert lost == 0, f"{lost} accesses of {self.instance._name} missed the journal"
        entries = self.words[offset + 2:offset + 2 + 2 * count].reshape(count, 2).tolist()
        self.words[offset] = 0
        return entries

    async def replay_writes(self):
        """Hand every written run to the observers at the end of its burst or at a reset."""
        while True:
            await First(ValueChange(self.instance.write_bursts), ValueChange(self.rst_n))
            entries = self.take_journal(WRITE_JOURNAL)
            if not self.observers:
                continue
            for address, length in entries:
                data = self.read(address, length)
                for observer in self.observers:
                    observer(address, data)

    async def replay_reads(self):
        while True:
            await First(ValueChange(self.instance.read_bursts), ValueChange(self.rst_n))
            for address, length in self.take_journal(READ_JOURNAL):
                await self.read_if.hook(address, length)
