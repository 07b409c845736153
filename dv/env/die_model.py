"""TLC die model behind the testbench PHY"""

from collections import Counter
from dataclasses import dataclass, field

import numpy as np

from dv.models import channel, ldpc_enc

from . import codeword, onfi

# Full-size array read (50 us) against one page transfer (4,608 cycles at 600 MHz)
ARRAY_READ_US = 50.0
READ_TO_TRANSFER = ARRAY_READ_US / (onfi.PAGE_TRANSFER_CYCLES / onfi.CORE_MHZ)
STUCK_CYCLES = 1 << 30
# Raw bit error rate of the streaming read target
STREAM_BER = 0.003
FAILED_PAGE_BER = 0.05


@dataclass
class DieTiming:
    """Array times in core cycles."""

    t_r: int
    t_prog: int
    t_bers: int
    t_rst: int
    t_plbsy: int
    t_level: int
    t_susp: int
    t_rcbsy: int

    @classmethod
    def realistic(cls):
        """Full-size times: read 50 us, TLC program 2 ms, erase 5 ms."""
        t_r = round(READ_TO_TRANSFER * onfi.PAGE_TRANSFER_CYCLES)
        return cls(t_r=t_r, t_prog=40 * t_r, t_bers=100 * t_r, t_rst=6 * t_r,
                   t_plbsy=300, t_level=300, t_susp=15 * 600, t_rcbsy=3 * 600)

    @classmethod
    def scaled(cls, scale):
        """Every array time of the realistic profile times one factor."""
        base = cls.realistic()
        return cls(**{name: max(8, round(value * scale)) for name, value in vars(base).items()})

    @classmethod
    def short(cls, t_r=1200):
        """Functional-test profile. Program and erase are shortened more than the
        read, so the read-to-transfer ratio of the realistic profile is not kept."""
        return cls(t_r=t_r, t_prog=4 * t_r, t_bers=6 * t_r, t_rst=200, t_plbsy=40,
                   t_level=40, t_susp=60, t_rcbsy=40)

    def read_to_transfer(self):
        return self.t_r / onfi.PAGE_TRANSFER_CYCLES


@dataclass
class ErrorModel:
    """Raw bit error rate of a read: base + slope * |block shift - applied offset|.

    With sigma set, reads come from the threshold-voltage channel instead: every
    cell keeps one voltage per program, and a read compares it with the read
    level (offset - block shift) * step, so strobe reads at neighbouring offset
    steps agree with each other and with the hard read.
    """

    base_ber: float = 0.0
    slope: float = 0.002
    shift_max: int = 0
    sigma: float = None
    step: float = channel.STROBE_STEP

    @classmethod
    def voltage(cls, hard_ber):
        """Threshold-voltage reads with the noise that gives hard_ber at the default read levels."""
        return cls(sigma=channel.sigma_for_crossover(hard_ber))


@dataclass
class Injection:
    kind: str
    die: int
    block: int = None
    page: int = None
    count: int = 1


@dataclass
class ReadRecord:
    cycle: int
    die: int
    block: int
    page: int
    plane: int
    offsets: tuple


@dataclass
class FeatureRecord:
    cycle: int
    die: int
    level: int
    value: int
    previous: int


@dataclass
class Busy:
    ce: int
    cycles: int
    status: int


@dataclass
class Load:
    ce: int
    plane: int
    data: bytes


@dataclass
class Inflight:
    kind: str
    end: int
    pages: list = field(default_factory=list)
    blocks: list = field(default_factory=list)


class Die:
    def __init__(self, number, channel, ce, planes):
        self.number = number
        self.channel = channel
        self.ce = ce
        self.status = onfi.STATUS_WP_N
        self.inflight = None
        self.suspended = None
        self.pending_program = {}
        self.read_queue = []
        self.erase_queue = []
        self.data_reg = {plane: None for plane in range(planes)}
        self.cache_pages = {}
        self.needs_reset = False
        self.load_order = []
        self.array_ready_at = 0
        self.offsets = [0] * onfi.LEVELS
        self.data_out = None


class Flash:
    """Every die of one instance, keyed by die number."""

    def __init__(self, geometry=onfi.CI_GEOMETRY, timing=None, errors=None,
                 vendor=None, rows=None, seed=1, start_erased=True, strict_erased_read=True,
                 whole_codewords=True):
        self.geometry = geometry
        self.timing = timing or DieTiming.short()
        self.error_model = errors or ErrorModel()
        self.vendor = vendor or onfi.VendorOpcodes()
        self.rows = rows or onfi.RowLayout()
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.strict_erased_read = strict_erased_read
        self.whole_codewords = whole_codewords
        self.full_pages = True
        self.pages = {}
        self.failed_pages = set()
        self.next_wordline = {}
        self.shifts = {}
        self.injections = []
        self.errors = []
        self.stats = Counter()
        self.log = []
        self.tags = {}
        self.tag_index = {}
        self.reset_order = {}
        self.bit_errors = {}
        self.generation = Counter()
        self.dead_dies = set()
        self.read_log = []
        self.feature_log = []
        self.corrupted = {}
        self.now = 0
        self.dies = {}
        for channel in range(geometry.channels):
            for ce in range(geometry.ces):
                number = geometry.die_number(channel, ce)
                self.dies[number] = Die(number, channel, ce, geometry.planes)
                for block in range(geometry.blocks):
                    for plane in range(geometry.planes):
                        self.next_wordline[(number, block, plane)] = 0 if start_erased else None

    # Bookkeeping
    def error(self, die, text):
        message = f"die {die.number} (ch{die.channel} ce{die.ce}): {text}"
        self.errors.append(message)
        self.stats["errors"] += 1

    def inject(self, kind, die, block=None, page=None, count=1):
        self.injections.append(Injection(kind, die, block, page, count))

    def take_injection(self, kind, die, block=None, page=None):
        for item in self.injections:
            if item.kind != kind or item.die != die.number or item.count <= 0:
                continue
            if item.block is not None and item.block != block:
                continue
            if item.page is not None and item.page != page:
                continue
            item.count -= 1
            self.stats[f"injected_{kind}"] += 1
            return True
        return False

    def fail_die(self, die_number):
        """Every later read of the die returns random bytes."""
        self.dead_dies.add(die_number)

    def set_block_shift(self, die_number, block, shifts):
        """Read-level shift in offset steps of each level of one block."""
        assert len(shifts) == onfi.LEVELS
        self.shifts[(die_number, block)] = [int(value) for value in shifts]

    def reads_of(self, die_number, since=0):
        return [record for record in self.read_log if record.die == die_number and record.cycle >= since]

    def features_of(self, die_number, since=0):
        return [record for record in self.feature_log if record.die == die_number and record.cycle >= since]

    def block_shift(self, die_number, block):
        key = (die_number, block)
        if key not in self.shifts:
            limit = self.error_model.shift_max
            self.shifts[key] = [int(value) for value in self.rng.integers(-limit, limit + 1, onfi.LEVELS)]
        return self.shifts[key]

    def programmed_pages(self, die_number=None):
        return sorted(key for key in self.pages if die_number is None or key[0] == die_number)

    def block_reset(self):
        """The design was reset, so every die must see FFh before anything else."""
        for die in self.dies.values():
            die.needs_reset = True
        self.reset_order = {channel: -1 for channel in range(self.geometry.channels)}

    def format(self):
        """Replace the media with a freshly erased one, as for a new drive."""
        self.pages = {}
        self.failed_pages = set()
        self.bit_errors = {}
        self.tags = {}
        self.tag_index = {}
        for key in self.next_wordline:
            self.next_wordline[key] = 0

    def codeword_tag(self, die_number, block, page, plane, position):
        return self.tags.get((die_number, block, page, plane, position))

    def find_codewords(self, lpn, cw_index):
        return self.tag_index.get((lpn, cw_index), [])

    # Time
    def settle(self, die, now):
        flight = die.inflight
        if flight is None or die.suspended is not None or now < flight.end:
            return
        die.inflight = None
        self.stats[f"{flight.kind}_done"] += 1

    def busy(self, die, cycles, now, kind=None):
        if kind is not None:
            die.inflight = Inflight(kind, now + cycles)
        return Busy(die.ce, cycles, die.status)

    # Raw reads
    def add_bit_errors(self, die_number, block, page, plane, positions):
        """Flip these page bits (bit b is bit b % 8 of byte b / 8) in every read of the page
        until it is programmed again."""
        key = (die_number, block, page, plane)
        chosen = np.unique(np.concatenate([self.bit_errors.get(key, np.zeros(0, np.int64)),
                                           np.asarray(positions, dtype=np.int64)]))
        self.bit_errors[key] = chosen

    def cell_voltages(self, key, stored):
        """Voltages of one programmed page, the same for every read until it is programmed again."""
        bits = np.unpackbits(np.frombuffer(stored, dtype=np.uint8)[:onfi.PAGE_DATA_BYTES], bitorder="little")
        rng = np.random.default_rng([self.seed, *key, self.generation[key]])
        return channel.cell_voltages(bits, self.error_model.sigma, rng)

    def voltage_read(self, die, key, stored, level):
        shift = self.block_shift(die.number, key[1])[level]
        level_volts = (die.offsets[level] - shift) * self.error_model.step
        bits = channel.compare(self.cell_voltages(key, stored), level_volts)
        data = bytearray(stored)
        data[:onfi.PAGE_DATA_BYTES] = np.packbits(bits, bitorder="little").tobytes()
        difference = np.frombuffer(bytes(data), dtype=np.uint8) ^ np.frombuffer(stored, dtype=np.uint8)
        self.stats["voltage_reads"] += 1
        self.stats["raw_bit_errors"] += int(np.unpackbits(difference).sum())
        return np.frombuffer(bytes(data), dtype=np.uint8).copy()

    def codeword_bits(self, key, offset_value=0):
        """Bits of one stored codeword (die, block, page, plane, position) as a voltage read
        at one signed offset value returns them, chosen bit errors included."""
        die_number, block, page, plane, position = key
        page_key = (die_number, block, page, plane)
        stored = self.pages[page_key]
        level = page % onfi.LEVELS
        shift = self.block_shift(die_number, block)[level]
        bits = channel.compare(self.cell_voltages(page_key, stored), (offset_value - shift) * self.error_model.step)
        chosen = self.bit_errors.get(page_key)
        if chosen is not None:
            flips = np.zeros(bits.size, dtype=np.uint8)
            np.bitwise_xor.at(flips, chosen, 1)
            bits ^= flips
        start = position * onfi.CW_BYTES * 8
        return bits[start:start + onfi.CW_BYTES * 8].copy()

    def raw_page(self, die, block, page, plane):
        key = (die.number, block, page, plane)
        stored = self.pages.get(key)
        if stored is None:
            if self.strict_erased_read:
                self.error(die, f"read of erased page block {block} page {page} plane {plane}")
            self.stats["erased_reads"] += 1
            return bytes([0xFF]) * onfi.PAGE_BYTES
        stored = self.with_corruption(key, stored)

        level = page % onfi.LEVELS
        self.read_log.append(ReadRecord(self.now, die.number, block, page, plane, tuple(die.offsets)))
        if die.number in self.dead_dies:
            self.stats["dead_die_reads"] += 1
            return self.rng.bytes(onfi.PAGE_BYTES)
        shift = self.block_shift(die.number, block)[level]
        rate = self.error_model.base_ber + self.error_model.slope * abs(shift - die.offsets[level])
        voltage = self.error_model.sigma is not None
        if voltage:
            rate = 0.0
        if key in self.failed_pages or self.take_injection("read_fail", die, block, page):
            rate = FAILED_PAGE_BER
        self.stats["page_reads"] += 1
        chosen = self.bit_errors.get(key)
        if rate <= 0.0 and chosen is None and not voltage:
            return stored

        data = self.voltage_read(die, key, stored, level) if voltage else \
            np.frombuffer(stored, dtype=np.uint8).copy()
        total_bits = onfi.PAGE_DATA_BYTES * 8
        count = int(self.rng.binomial(total_bits, min(rate, 0.5))) if rate > 0.0 else 0
        positions = self.rng.integers(0, total_bits, count)
        if chosen is not None:
            positions = np.concatenate([positions, chosen])
        np.bitwise_xor.at(data, positions >> 3, (1 << (positions & 7)).astype(np.uint8))
        self.stats["raw_bit_errors"] += len(positions)
        return data.tobytes()

    # Corrupt codewords
    def corrupt_codeword(self, key, flips=8):
        """Store a valid codeword of changed user bytes in place of one codeword (die, block,
        page, plane, position), so that it decodes cleanly and fails only its CRC. The stored tag
        is kept for the checks, and the change lasts until the page is programmed again."""
        page_key = key[:4]
        stored = self.pages[page_key]
        start = key[4] * onfi.CW_BYTES
        seed_value = codeword.seed(*key)
        info = bytearray(codeword.derandomize(stored[start:start + codeword.INFO_BYTES], seed_value))
        for bit in self.rng.choice(codeword.USER_BYTES * 8, flips, replace=False):
            info[bit >> 3] ^= 1 << (bit & 7)
        plain = np.frombuffer(codeword.randomize(bytes(info), seed_value), dtype=np.uint8)
        word = ldpc_enc.encode(np.unpackbits(plain, bitorder="little"))
        replacement = np.packbits(word, bitorder="little").tobytes()
        self.corrupted.setdefault(page_key, {})[key[4]] = (self.generation[page_key], replacement)

    def with_corruption(self, key, stored):
        found = self.corrupted.get(key)
        if not found:
            return stored
        data = bytearray(stored)
        for position, (generation, replacement) in list(found.items()):
            if generation != self.generation[key]:
                del found[position]
                continue
            data[position * onfi.CW_BYTES:(position + 1) * onfi.CW_BYTES] = replacement
            self.stats["corrupt_codeword_reads"] += 1
        return bytes(data)

    # Operation decode
    def handle(self, op):
        """Apply one closed PHY operation and return the busy, status and load actions."""
        die = self.dies[self.geometry.die_number(op.channel, op.ce)]
        now = op.end
        self.now = now
        self.settle(die, now)
        self.stats["ops"] += 1
        if op.violations:
            self.error(die, f"bus violation {onfi.flag_text(op.violations)} in {op.describe()}")
        self.follow_data_out(die, op)
        if op.status_op:
            self.stats["status_reads"] += 1
            return []

        cmds = op.cmds
        closing = cmds[-1]
        first = cmds[0]
        vendor = self.vendor

        if closing in (onfi.RESET, onfi.RESET_SYNC, onfi.RESET_LUN):
            if die.needs_reset:
                last = self.reset_order.get(die.channel, -1)
                if die.ce < last:
                    self.error(die, f"start-up reset out of chip-enable order (after ce{last})")
                self.reset_order[die.channel] = die.ce
                die.needs_reset = False
            return self.do_reset(die, op, now)
        if die.needs_reset:
            self.error(die, f"operation before the start-up reset: {op.describe()}")
            die.needs_reset = False
        if first == onfi.SET_FEATURES:
            return self.do_set_features(die, op)
        if first in (onfi.GET_FEATURES, onfi.READ_ID, onfi.PARAM_PAGE):
            self.stats["feature_reads"] += 1
            return []
        if closing == onfi.READ_MULTI:
            return self.do_read_queue(die, op, now)
        if closing == onfi.READ_END:
            return self.do_read(die, op, now)
        if closing in (onfi.CACHE_SEQ, onfi.CACHE_END):
            return self.do_cache_read(die, op, now)
        if closing == onfi.COLUMN_END:
            return self.do_column(die, op)
        if closing in (onfi.PROGRAM_MULTI, vendor.level_confirm, onfi.PROGRAM_END, onfi.PROGRAM_CACHE):
            return self.do_program(die, op, now)
        if closing in (onfi.ERASE_MULTI, onfi.ERASE_END):
            return self.do_erase(die, op, now)
        if closing in (vendor.prog_suspend, vendor.erase_suspend):
            return self.do_suspend(die, op, now)
        if closing in (vendor.prog_resume, vendor.erase_resume):
            return self.do_resume(die, op, now)
        if cmds == [onfi.READ_MODE] and op.flags & onfi.FLAG_CLOSED_BY_DOUT:
            return []
        self.error(die, f"unknown operation {op.describe()}")
        return []

    def check_prefix(self, die, op, page, main_opcode):
        level = page % onfi.LEVELS
        expected = self.vendor.prefix[level]
        index = op.cmds.index(main_opcode) if main_opcode in op.cmds else 0
        before = op.cmds[:index]
        if expected == 0x00:
            if before:
                self.error(die, f"unexpected prefix before {main_opcode:02X}h: {op.describe()}")
        elif before != [expected]:
            self.error(die, f"page {page} (level {level}) needs prefix {expected:02X}h: {op.describe()}")

    def decode_row(self, die, op, row):
        block, page, plane = self.rows.decode(row)
        geometry = self.geometry
        if block >= geometry.blocks or page >= geometry.pages_per_block or plane >= geometry.planes:
            self.error(die, f"row {row:06X} out of range: {op.describe()}")
            return None
        return block, page, plane

    def read_target(self, die, op):
        row = op.row()
        if row is None:
            self.error(die, f"read without a full address: {op.describe()}")
            return None
        target = self.decode_row(die, op, row)
        if target is None:
            return None
        block, page, plane = target
        self.check_prefix(die, op, page, onfi.READ_MODE)
        if die.inflight is not None and die.suspended is None:
            self.error(die, f"read while {die.inflight.kind} runs: {op.describe()}")
        if die.inflight is not None and (die.number, block, page, plane) in die.inflight.pages:
            self.error(die, f"read of a page still being programmed: {op.describe()}")
        return target

    def do_read_queue(self, die, op, now):
        target = self.read_target(die, op)
        if target is not None:
            if any(queued[2] == target[2] for queued in die.read_queue):
                self.error(die, f"plane {target[2]} queued twice for a multi-plane read")
            die.read_queue.append(target)
        self.stats["multi_plane_reads"] += 1
        return [self.busy(die, self.timing.t_plbsy, now)]

    def do_read(self, die, op, now):
        target = self.read_target(die, op)
        targets = die.read_queue + ([target] if target is not None else [])
        die.read_queue = []
        if len({(block, page) for block, page, _ in targets}) > 1:
            self.error(die, f"multi-plane read of different pages {targets}")
        actions = []
        die.cache_pages = {}
        for block, page, plane in targets:
            actions.append(Load(die.ce, plane, self.raw_page(die, block, page, plane)))
            die.data_reg[plane] = (block, page)
            die.cache_pages[plane] = (block, page)
        self.stats["array_reads"] += 1
        cycles = self.timing.t_r
        block, page = targets[0][:2] if targets else (None, None)
        if self.take_injection("stuck_busy", die) or self.take_injection("stuck_read", die, block, page):
            cycles = STUCK_CYCLES
            self.log.append(("stuck_read", die.number, block, page, now))
        die.array_ready_at = now + cycles
        actions.append(Busy(die.ce, cycles, onfi.STATUS_WP_N | (die.status & onfi.STATUS_SUSPENDED)))
        return actions

    def do_cache_read(self, die, op, now):
        """31h moves the page register to the cache register and reads the next page
        on the same planes. 3Fh moves the last page without a new read."""
        if not die.cache_pages:
            self.error(die, f"cache read without an earlier page read: {op.describe()}")
            return [self.busy(die, self.timing.t_rcbsy, now)]
        actions = []
        sequential = op.cmds[-1] == onfi.CACHE_SEQ
        for plane, (block, page) in sorted(die.cache_pages.items()):
            actions.append(Load(die.ce, plane, self.raw_page(die, block, page, plane)))
            die.data_reg[plane] = (block, page)
        wait = max(0, die.array_ready_at - now)
        cycles = self.timing.t_rcbsy + wait
        if sequential:
            next_pages = {}
            for plane, (block, page) in die.cache_pages.items():
                if page + 1 >= self.geometry.pages_per_block:
                    self.error(die, f"sequential cache read past the last page of block {block}")
                next_pages[plane] = (block, page + 1)
            die.cache_pages = next_pages
            die.array_ready_at = now + cycles + self.timing.t_r
            self.stats["cache_reads"] += 1
        else:
            die.cache_pages = {}
        actions.append(Busy(die.ce, cycles, onfi.STATUS_WP_N))
        return actions

    def follow_data_out(self, die, op):
        """Note where the die's last data out ended. The next operation carries its DOUT count.
        A data out that ends inside a slot was stopped for another die's suspend, and only a
        column change to the codeword it stopped before may continue that slot."""
        stopped = None
        if die.data_out is not None:
            row, start = die.data_out
            die.data_out = None
            end = start + 4 * op.dout_words
            if op.dout_words and end % onfi.SLOT_BYTES:
                if self.whole_codewords and op.dout_words % onfi.CW_WORDS:
                    self.error(die, f"data out from column {start} stopped inside a codeword after "
                                    f"{op.dout_words} words")
                stopped = (row, start, end)
        if op.status_op or op.cmds[-1] != onfi.COLUMN_END or op.cmds[0] != onfi.COLUMN_CHANGE_ENH:
            return
        column = op.column()
        die.data_out = (op.row(), column)
        if stopped is None:
            return
        row, start, end = stopped
        if row != op.row() or column // onfi.SLOT_BYTES != end // onfi.SLOT_BYTES or column <= start:
            return
        if column != end:
            self.error(die, f"column change to {column} in a slot whose data out stopped at {end}: "
                            f"{op.describe()}")
        else:
            self.stats["data_outs_continued"] += 1

    def do_column(self, die, op):
        self.stats["data_outs"] += 1
        if op.cmds[0] == onfi.COLUMN_CHANGE_ENH:
            row = op.row()
            target = self.decode_row(die, op, row) if row is not None else None
            if target is not None:
                block, page, plane = target
                if die.data_reg.get(plane) != (block, page):
                    self.error(die, f"data out of block {block} page {page} plane {plane}, "
                                    f"register holds {die.data_reg.get(plane)}: {op.describe()}")
        elif op.cmds[0] != onfi.COLUMN_CHANGE:
            self.error(die, f"column change with unknown first command: {op.describe()}")
        return []

    def do_program(self, die, op, now):
        closing = op.cmds[-1]
        row = op.row()
        if row is None or onfi.PROGRAM not in op.cmds:
            self.error(die, f"program without 80h and full address: {op.describe()}")
            return [self.busy(die, self.timing.t_plbsy, now)]
        target = self.decode_row(die, op, row)
        if target is None:
            return [self.busy(die, self.timing.t_plbsy, now)]
        block, page, plane = target
        level = page % onfi.LEVELS
        self.check_prefix(die, op, page, onfi.PROGRAM)
        if die.inflight is not None:
            self.error(die, f"program while {die.inflight.kind} runs or is suspended: {op.describe()}")

        data = bytearray(b"\xff" * onfi.PAGE_BYTES)
        column = op.column()
        if column + len(op.din) > onfi.PAGE_BYTES:
            self.error(die, f"data in past the page end: {op.describe()}")
        data[column:column + len(op.din)] = op.din[:onfi.PAGE_BYTES - column]
        if self.full_pages and len(op.din) != onfi.PAGE_DATA_BYTES:
            self.error(die, f"page data in of {len(op.din)} bytes, expected {onfi.PAGE_DATA_BYTES}")
        expected_order = [(level_, plane_) for level_ in range(onfi.LEVELS) for plane_ in range(2)]
        position = len(die.load_order)
        if position >= len(expected_order) or expected_order[position] != (level, plane):
            self.error(die, f"page level {level} plane {plane} loaded at position {position} "
                            f"of the wordline program order: {op.describe()}")
        die.load_order.append((level, plane))
        if (plane, level) in die.pending_program:
            self.error(die, f"page level {level} plane {plane} loaded twice: {op.describe()}")
        die.pending_program[(plane, level)] = (block, page, bytes(data))
        self.stats["page_loads"] += 1

        if closing == onfi.PROGRAM_MULTI:
            return [self.busy(die, self.timing.t_plbsy, now)]
        if closing == self.vendor.level_confirm:
            if level == onfi.LEVELS - 1:
                self.error(die, f"level confirm after an upper page: {op.describe()}")
            return [self.busy(die, self.timing.t_level, now)]
        return self.commit_program(die, op, now)

    def commit_program(self, die, op, now):
        pending = die.pending_program
        die.pending_program = {}
        die.load_order = []
        blocks = {block for block, _, _ in pending.values()}
        wordlines = {page // onfi.LEVELS for _, page, _ in pending.values()}
        planes = {plane for plane, _ in pending}
        if len(blocks) != 1 or len(wordlines) != 1:
            self.error(die, f"one program covers blocks {blocks} wordlines {wordlines}")
        block = min(blocks)
        wordline = min(wordlines)
        for plane in planes:
            levels = {level for pending_plane, level in pending if pending_plane == plane}
            if levels != set(range(onfi.LEVELS)):
                self.error(die, f"plane {plane} of wordline {wordline} programmed with levels {sorted(levels)}")
            expected = self.next_wordline[(die.number, block, plane)]
            if expected is None:
                self.error(die, f"program of block {block} plane {plane} before its erase")
            elif wordline != expected:
                self.error(die, f"block {block} plane {plane} wordline {wordline} programmed, "
                                f"expected wordline {expected}")
            self.next_wordline[(die.number, block, plane)] = wordline + 1

        failed = self.take_injection("program_fail", die, block)
        keys = []
        for (plane, level), (page_block, page, data) in pending.items():
            key = (die.number, page_block, page, plane)
            self.pages[key] = data
            self.generation[key] += 1
            self.bit_errors.pop(key, None)
            keys.append(key)
            self.record_tags(die.number, page_block, page, plane, data)
            if failed:
                self.failed_pages.add(key)
            else:
                self.failed_pages.discard(key)
        self.stats["programs"] += 1
        die.status = onfi.STATUS_WP_N | (onfi.STATUS_FAIL if failed else 0)
        cycles = self.timing.t_prog
        if self.take_injection("stuck_program", die):
            cycles = STUCK_CYCLES
        die.inflight = Inflight("program", now + cycles, pages=keys)
        self.log.append(("program", die.number, block, wordline, sorted(planes), failed, now))
        return [Busy(die.ce, cycles, die.status)]

    def record_tags(self, die_number, block, page, plane, data):
        for position in range(onfi.CW_PER_PAGE):
            tag = codeword.read_tag(data, die_number, block, page, plane, position)
            key = (die_number, block, page, plane, position)
            self.tags[key] = tag
            if tag.crc_ok:
                self.tag_index.setdefault((tag.lpn, tag.cw_index), []).append(key)
                self.stats["data_codewords"] += 1
            else:
                self.stats["codewords_without_tag"] += 1

    def forget_tags(self, key):
        for position in range(onfi.CW_PER_PAGE):
            tag = self.tags.pop(key + (position,), None)
            if tag is not None and tag.crc_ok:
                entries = self.tag_index.get((tag.lpn, tag.cw_index), [])
                if key + (position,) in entries:
                    entries.remove(key + (position,))

    def do_erase(self, die, op, now):
        if op.cmds[0] != onfi.ERASE or len(op.addrs) != 3:
            self.error(die, f"erase needs 60h and three row cycles: {op.describe()}")
            return [self.busy(die, self.timing.t_plbsy, now)]
        row = op.addrs[0] | op.addrs[1] << 8 | op.addrs[2] << 16
        target = self.decode_row(die, op, row)
        if target is not None:
            die.erase_queue.append((target[0], target[2]))
        if die.inflight is not None:
            self.error(die, f"erase while {die.inflight.kind} runs: {op.describe()}")
        if op.cmds[-1] == onfi.ERASE_MULTI:
            return [self.busy(die, self.timing.t_plbsy, now)]

        blocks = die.erase_queue
        die.erase_queue = []
        failed = any(self.take_injection("erase_fail", die, block) for block, _ in blocks[:1])
        for block, plane in blocks:
            for key in [key for key in self.pages if key[0] == die.number and key[1] == block and key[3] == plane]:
                del self.pages[key]
                self.bit_errors.pop(key, None)
                self.forget_tags(key)
                self.failed_pages.discard(key)
            self.next_wordline[(die.number, block, plane)] = 0
        self.stats["erases"] += 1
        die.status = onfi.STATUS_WP_N | (onfi.STATUS_FAIL if failed else 0)
        cycles = self.timing.t_bers
        if self.take_injection("stuck_erase", die):
            cycles = STUCK_CYCLES
        die.inflight = Inflight("erase", now + cycles, blocks=blocks)
        self.log.append(("erase", die.number, blocks, failed, now))
        return [Busy(die.ce, cycles, die.status)]

    def do_suspend(self, die, op, now):
        kind = "program" if op.cmds[-1] == self.vendor.prog_suspend else "erase"
        flight = die.inflight
        self.stats[f"{kind}_suspends"] += 1
        if die.suspended is not None:
            self.error(die, f"suspend while already suspended: {op.describe()}")
        elif flight is None or flight.kind != kind:
            # Nothing of that kind to suspend: the die ignores the opcode and stays ready
            self.stats["suspend_ignored"] += 1
            return [Busy(die.ce, 0, die.status)]
        else:
            die.suspended = max(0, flight.end - now)
            die.status |= onfi.STATUS_SUSPENDED
        return [Busy(die.ce, self.timing.t_susp, die.status)]

    def do_resume(self, die, op, now):
        kind = "program" if op.cmds[-1] == self.vendor.prog_resume else "erase"
        flight = die.inflight
        if die.suspended is None or flight is None or flight.kind != kind:
            self.stats["resume_ignored"] += 1
            return [Busy(die.ce, 0, die.status)]
        remaining = die.suspended
        die.suspended = None
        flight.end = now + remaining
        die.status &= ~onfi.STATUS_SUSPENDED
        self.stats[f"{kind}_resumes"] += 1
        return [Busy(die.ce, remaining, die.status)]

    def do_reset(self, die, op, now):
        if len(op.cmds) > 1:
            self.stats["reset_aborts"] += 1
        if die.inflight is not None and die.inflight.kind == "program":
            self.failed_pages.update(die.inflight.pages)
            self.stats["programs_aborted"] += 1
        die.inflight = None
        die.suspended = None
        die.pending_program = {}
        die.read_queue = []
        die.erase_queue = []
        die.cache_pages = {}
        die.load_order = []
        die.offsets = [0] * onfi.LEVELS
        die.status = onfi.STATUS_WP_N
        self.stats["resets"] += 1
        return [Busy(die.ce, self.timing.t_rst, die.status)]

    def do_set_features(self, die, op):
        if len(op.addrs) != 1 or len(op.din) != 4:
            self.error(die, f"set features needs one address and four bytes: {op.describe()}")
            return []
        address = op.addrs[0]
        self.stats["set_features"] += 1
        if address in self.vendor.feat_offset:
            level = self.vendor.feat_offset.index(address)
            value = op.din[0]
            if len(set(op.din)) != 1:
                self.error(die, f"read-offset feature data differs between its four bytes: {op.describe()}")
            previous = die.offsets[level]
            die.offsets[level] = value - 256 if value >= 128 else value
            self.feature_log.append(FeatureRecord(self.now, die.number, level, die.offsets[level], previous))
        return []
