"""Transaction-level reference model of the command interface"""

import struct
import zlib
from dataclasses import dataclass, field

READ, WRITE, TRIM, FLUSH = range(4)
OK, INVALID, UNCORRECTABLE, DATA_INTEGRITY, BUS_ERROR = range(5)
OP_NAMES = {READ: "READ", WRITE: "WRITE", TRIM: "TRIM", FLUSH: "FLUSH"}
STATUS_NAMES = ["OK", "INVALID", "UNCORRECTABLE", "DATA_INTEGRITY", "BUS_ERROR", "5", "6", "7"]
PAGE = 4096
CHUNK = 1024
MAGIC = b"ANFW"


def make_write_data(write_id, lpn, rng):
    """Four self-checking chunks: magic, write id, LPN, chunk index, CRC of the body, body.

    The CRC sits in the header, because a chunk that ended in the CRC of what precedes
    it would give every chunk the same CRC residue and blind the media tag check.
    """
    chunks = []
    for index in range(PAGE // CHUNK):
        body = rng.bytes(CHUNK - 20)
        head = MAGIC + struct.pack("<IIII", write_id, lpn, index, zlib.crc32(body))
        chunks.append(head + body)
    return b"".join(chunks)


def parse_chunk(chunk):
    """(write id, LPN, chunk index) of a written chunk, or None if it does not check."""
    if chunk[:4] != MAGIC:
        return None
    write_id, lpn, index, crc = struct.unpack("<IIII", chunk[4:20])
    if zlib.crc32(chunk[20:]) != crc:
        return None
    return write_id, lpn, index


@dataclass(eq=False)
class Command:
    op: int
    lpn: int = 0
    addr: int = 0
    tag: int = 0
    data: bytes = None
    write_id: int = None
    allowed: set = None
    seq: int = None
    accept_cycle: int = None
    response_cycle: int = None
    status: int = None
    read_data: bytes = None
    before_flush: list = None
    lost: bool = False
    observed: object = None
    chunks_written: set = field(default_factory=set)
    notes: list = field(default_factory=list)

    def name(self):
        op = OP_NAMES.get(self.op, f"OP{self.op}")
        return f"{op} tag {self.tag:#06x} lpn {self.lpn}"

    @property
    def effective(self):
        return self.op in (WRITE, TRIM) and self.status == OK


class ReferenceModel:
    def __init__(self, capacity, log):
        self.capacity = capacity
        self.log = log
        self.accepted = []
        self.updates = {}
        self.writes = {}
        self.errors = []
        self.checked_reads = 0
        self.unresolved_reads = 0
        self.epoch = 0
        self.lost_codewords = set()

    # Expected status at acceptance
    def expected_status(self, command):
        if command.op > FLUSH:
            return {INVALID}
        if command.op != FLUSH and command.lpn >= self.capacity:
            return {INVALID}
        if command.allowed is not None:
            return set(command.allowed)
        if command.op == READ and self.failing_chunks(command):
            return {UNCORRECTABLE}
        return {OK}

    # Codewords that fail every recovery step
    def declare_uncorrectable(self, lpn, cw_index):
        """The test made this codeword of the LPN's current content fail every enabled step."""
        self.lost_codewords.add((lpn, cw_index))

    def failing_chunks(self, read):
        return {index for lpn, index in self.lost_codewords if lpn == read.lpn}

    def check_uncorrectable(self, read):
        """The failed codeword's 1 KiB is never written to the read's buffer."""
        written = self.failing_chunks(read) & read.chunks_written
        if written:
            self.errors.append(f"{read.name()}: UNCORRECTABLE, but the failed 1 KiB at index "
                               f"{sorted(written)} was written")

    def register_write(self, command):
        self.writes[command.write_id] = command

    def on_accept(self, command, cycle):
        command.seq = len(self.accepted)
        command.accept_cycle = cycle
        self.accepted.append(command)
        if command.op in (WRITE, TRIM) and self.expected_status(command) != {INVALID}:
            self.updates.setdefault(command.lpn, []).append(command)
        if command.op == FLUSH:
            command.before_flush = [older for older in self.accepted[:-1]
                                    if older.op in (WRITE, TRIM) and not older.lost]

    def on_response(self, command, status, cycle):
        if command.status is not None:
            self.errors.append(f"{command.name()}: second response {STATUS_NAMES[status]}")
            return
        command.status = status
        command.response_cycle = cycle
        allowed = self.expected_status(command)
        if status not in allowed:
            names = "/".join(STATUS_NAMES[value] for value in sorted(allowed))
            self.errors.append(f"{command.name()}: status {STATUS_NAMES[status]}, expected {names}")
        if command.op == FLUSH:
            waiting = [older.name() for older in command.before_flush if older.status is None]
            if waiting:
                self.errors.append(f"{command.name()} responded before {', '.join(waiting[:4])}")

    def reset(self):
        """A block reset: commands in flight are lost and the media starts fresh."""
        for command in self.accepted:
            if command.status is None:
                command.lost = True
        self.epoch += 1
        self.updates = {}

    # Reads
    def content_of(self, update):
        if update is None or update.op == TRIM:
            return None
        return update

    def allowed_contents(self, read):
        """Allowed write commands (None for zeros), or None while an older update is open."""
        older = [update for update in self.updates.get(read.lpn, []) if update.seq < read.seq]
        if any(update.status is None and not update.lost for update in older):
            return None
        effective = [update for update in older if update.effective]
        allowed = {self.content_of(effective[-1] if effective else None)}
        for update in self.updates.get(read.lpn, []):
            if update.seq > read.seq and update.effective and update.accept_cycle < read.response_cycle:
                allowed.add(self.content_of(update))
        return allowed

    def check_read(self, read):
        allowed = self.allowed_contents(read)
        if allowed is None:
            self.unresolved_reads += 1
            return
        data = read.read_data
        self.checked_reads += 1
        if data == bytes(PAGE):
            if None not in allowed:
                self.errors.append(f"{read.name()}: zeros returned, expected {self.describe(allowed)}")
            return
        for write in allowed:
            if write is not None and data == write.data:
                read.observed = write
                return
        first = parse_chunk(data[:CHUNK])
        source = f"write id {first[0]}" if first else "unrecognized data"
        self.errors.append(f"{read.name()}: returned {source}, expected {self.describe(allowed)}")

    def check_read_after_read(self):
        """A read accepted after another read's response returns the same or newer data."""
        observed = {}
        for command in self.accepted:
            if getattr(command, "observed", None) is not None:
                observed.setdefault(command.lpn, []).append(command)
        for reads in observed.values():
            for earlier in reads:
                for later in reads:
                    if later.accept_cycle > earlier.response_cycle and later.observed.seq < earlier.observed.seq:
                        self.errors.append(f"{later.name()} returned write id {later.observed.write_id}, "
                                           f"older than write id {earlier.observed.write_id} seen by "
                                           f"{earlier.name()} before it")

    @staticmethod
    def describe(allowed):
        return ", ".join("zeros" if write is None else f"write id {write.write_id}" for write in allowed)

    def finish(self):
        """Check every read with status OK once all older updates have responded."""
        for command in self.accepted:
            if command.op == READ and command.status == OK and command.read_data is not None:
                self.check_read(command)
            if command.op == READ and command.status == UNCORRECTABLE:
                self.check_uncorrectable(command)
        self.check_read_after_read()
        lost = sum(1 for command in self.accepted if command.lost)
        self.log.info("model: %d commands accepted, %d reads checked, %d unresolved, %d lost at reset",
                      len(self.accepted), self.checked_reads, self.unresolved_reads, lost)
        return self.errors

    def expected_content(self, lpn):
        """Content after every update of the LPN (None for unmapped), once all responded."""
        effective = [update for update in self.updates.get(lpn, []) if update.effective]
        return self.content_of(effective[-1] if effective else None)
