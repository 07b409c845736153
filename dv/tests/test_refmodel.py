"""Reference model rules without a simulator"""

import logging

import numpy as np

from dv.env import refmodel
from dv.env.refmodel import BUS_ERROR, FLUSH, OK, READ, TRIM, WRITE, Command, ReferenceModel

LOG = logging.getLogger("refmodel")


class Bench:
    def __init__(self):
        self.model = ReferenceModel(capacity=100, log=LOG)
        self.rng = np.random.default_rng(3)
        self.cycle = 0
        self.next_id = 1

    def accept(self, op, lpn=0, allowed=None):
        command = Command(op, lpn=lpn, allowed=allowed)
        if op == WRITE:
            command.write_id = self.next_id
            self.next_id += 1
            command.data = refmodel.make_write_data(command.write_id, lpn, self.rng)
            self.model.register_write(command)
        self.cycle += 10
        self.model.on_accept(command, self.cycle)
        return command

    def respond(self, command, status=OK, data=None):
        self.cycle += 10
        if command.op == READ:
            command.read_data = data if data is not None else bytes(refmodel.PAGE)
        self.model.on_response(command, status, self.cycle)


def test_read_sees_older_write_or_younger():
    bench = Bench()
    first = bench.accept(WRITE, 5)
    read = bench.accept(READ, 5)
    second = bench.accept(WRITE, 5)
    bench.respond(first)
    bench.respond(second)
    bench.respond(read, data=second.data)
    late = bench.accept(READ, 5)
    bench.respond(late, data=first.data)
    errors = bench.model.finish()
    LOG.info("errors: %s", errors)
    assert len(errors) == 1 and "lpn 5" in errors[0] and "write id 1" in errors[0]


def test_failed_write_has_no_effect():
    bench = Bench()
    first = bench.accept(WRITE, 7)
    failing = bench.accept(WRITE, 7, allowed={BUS_ERROR})
    read = bench.accept(READ, 7)
    bench.respond(first)
    bench.respond(failing, BUS_ERROR)
    bench.respond(read, data=failing.data)
    assert any("write id 2" in text for text in bench.model.finish())

    bench = Bench()
    first = bench.accept(WRITE, 7)
    failing = bench.accept(WRITE, 7, allowed={BUS_ERROR})
    read = bench.accept(READ, 7)
    bench.respond(first)
    bench.respond(failing, BUS_ERROR)
    bench.respond(read, data=first.data)
    assert bench.model.finish() == []


def test_trim_and_unmapped():
    bench = Bench()
    write = bench.accept(WRITE, 9)
    trim = bench.accept(TRIM, 9)
    read = bench.accept(READ, 9)
    never = bench.accept(READ, 10)
    for command in (write, trim):
        bench.respond(command)
    bench.respond(read)
    bench.respond(never)
    assert bench.model.finish() == []
    bench.model.errors.clear()
    read.read_data = write.data
    assert bench.model.finish()


def test_status_and_flush_order():
    bench = Bench()
    invalid = bench.accept(READ, 100)
    bench.respond(invalid, OK)
    assert "expected INVALID" in bench.model.errors[-1]
    write = bench.accept(WRITE, 1)
    flush = bench.accept(FLUSH)
    bench.respond(flush)
    assert "responded before WRITE" in bench.model.errors[-1]
    bench.respond(write)


def test_chunks_check_themselves():
    rng = np.random.default_rng(1)
    data = refmodel.make_write_data(42, 77, rng)
    assert refmodel.parse_chunk(data[1024:2048]) == (42, 77, 1)
    broken = bytearray(data[:1024])
    broken[500] ^= 1
    assert refmodel.parse_chunk(bytes(broken)) is None


def test_read_after_read_never_goes_back():
    bench = Bench()
    first = bench.accept(WRITE, 3)
    early = bench.accept(READ, 3)
    second = bench.accept(WRITE, 3)
    bench.respond(first)
    bench.respond(second)
    bench.respond(early, data=second.data)
    late = bench.accept(READ, 3)
    bench.respond(late, data=first.data)
    errors = bench.model.finish()
    assert any("write id 1" in text and "lpn 3" in text for text in errors), errors


def test_uncorrectable_codeword():
    bench = Bench()
    write = bench.accept(WRITE, 9)
    bench.respond(write)
    bench.model.declare_uncorrectable(9, 2)
    ok_read = bench.accept(READ, 9)
    bench.respond(ok_read, data=write.data)
    lost = bench.accept(READ, 9)
    lost.chunks_written = {0, 1}
    bench.respond(lost, status=refmodel.UNCORRECTABLE)
    leaked = bench.accept(READ, 9)
    leaked.chunks_written = {2}
    bench.respond(leaked, status=refmodel.UNCORRECTABLE)
    other = bench.accept(READ, 10)
    bench.respond(other)
    errors = bench.model.finish()
    LOG.info("errors: %s", errors)
    assert len(errors) == 2
    assert "status OK, expected UNCORRECTABLE" in errors[0]
    assert "index [2] was written" in errors[1]
