# Channel sequencer unit tests

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

# Simulated-time watchdog, about two and a half times the longest passing test
WATCHDOG_US = 600

CH_RESET = 0
CH_STATUS = 1
CH_READ = 2
CH_DATA_OUT = 3
CH_PROG_CW = 4
CH_ERASE = 5
CH_SUSPEND = 6
CH_RESUME = 7
CH_SET_FEAT = 8
CH_GET_FEAT = 9
CH_PROG_DROP = 10
TRANSFERS = (CH_DATA_OUT, CH_PROG_CW, CH_PROG_DROP)
# Short commands without a data phase, which may go inside another die's column change gap
INSET_OPS = (CH_RESET, CH_READ, CH_ERASE, CH_RESUME)

PHY_CMD = 0
PHY_ADDR = 1
PHY_DIN = 2
PHY_DOUT = 3
KIND_NAMES = ("CMD", "ADDR", "DIN", "DOUT")

CES = 8
BEATS = 288
CW_PER_SLOT = 4
FRAME = 288
FRAME_PHASE = 36
SLOT_BYTES = 4608
LATENCY_MAX = 8
# Bus quiet time after reset: the longest T_WB plus 8 * T_FEAT the registers hold
RESET_QUIET = 255 + 8 * 255
CHANNEL = int(os.environ.get("CHAN_CHANNEL", "1"))

CT_PREFIX = 0
CT_PROG_SUSPEND = 3
CT_PROG_RESUME = 4
CT_ERASE_SUSPEND = 5
CT_ERASE_RESUME = 6
CT_PROG_LEVEL_CONFIRM = 7
CT_FEAT_OFFSET = 8
CT_OFFSET_DEFAULT = 11
CT_OFFSET_VALUES = 16

TIMING = {"t_wb": 5, "t_whr": 7, "t_adl": 9, "t_ccs": 11, "t_rhw": 3, "t_rr": 4, "t_feat": 13}


def make_ppa(block, page, plane=0, slot=0, die=0):
    return (block << 20) | (page << 9) | (plane << 8) | (slot << 6) | die


def split_ppa(ppa):
    return (ppa >> 20) & 0xFFF, (ppa >> 9) & 0x7FF, (ppa >> 8) & 1, (ppa >> 6) & 3


def row_bytes(block, page, plane):
    row = (block << 12) | (plane << 11) | page
    return [row & 0xFF, (row >> 8) & 0xFF, (row >> 16) & 0xFF]


def make_table(rng):
    table = [0] * 64
    table[0:3] = [0x01, 0x02, 0x03]
    table[CT_PROG_SUSPEND:CT_PROG_LEVEL_CONFIRM + 1] = [0x84, 0x85, 0x61, 0xD2, 0x1A]
    table[CT_FEAT_OFFSET:CT_FEAT_OFFSET + 3] = [0x89, 0x8A, 0x8B]
    table[CT_OFFSET_DEFAULT] = rng.getrandbits(8)
    for index in range(CT_OFFSET_VALUES, CT_OFFSET_VALUES + 48):
        table[index] = rng.getrandbits(8)
    return table


class Item:
    """One expected PHY word."""

    def __init__(self, kind, ce, value, gap, role=None):
        self.kind = kind
        self.ce = ce
        self.value = value
        self.gap = gap
        self.role = role

    def __repr__(self):
        value = "-" if self.value is None else f"{self.value:#x}"
        return f"{KIND_NAMES[self.kind]} ce{self.ce} {value} gap>={self.gap} {self.role or ''}"


class ProtocolModel:
    """Reference PHY word sequence of every channel command."""

    def __init__(self, table, timing):
        self.table = table
        self.t = timing
        self.offsets = [[None] * 3 for _ in range(CES)]

    def gap(self, name):
        if name == "t_feat":
            return 8 * self.t[name]
        return self.t[name]

    def expand(self, cmd):
        """Words of one command and the gap owed after its last word. The gap
        before its first word comes from the command sent before it."""
        items = []
        op = cmd["op"]
        ce = cmd["ce"]
        block, page, plane, slot = split_ppa(cmd["ppa"])

        def word(kind, value, gap=0, role=None):
            items.append(Item(kind, ce, value, gap, role))

        def command(value, gap=0):
            word(PHY_CMD, value, gap)

        def address(values):
            for value in values:
                word(PHY_ADDR, value)

        end = 0
        if op == CH_RESET:
            command(0xFF)
            self.offsets[ce] = [None] * 3
            end = self.gap("t_wb")
        elif op == CH_STATUS:
            if cmd["multi_plane"]:
                command(0x78)
                address(row_bytes(block, page, plane))
            else:
                command(0x70)
            word(PHY_DOUT, None, self.gap("t_whr"), "capture")
            end = self.gap("t_rhw")
        elif op == CH_READ and cmd["cache"]:
            command(0x3F if cmd["cw_index"] & 1 else 0x31)
            end = self.gap("t_wb")
        elif op == CH_READ:
            level = page % 3
            offset = cmd["feat_addr"] >> 7
            step = cmd["feat_addr"] & 0xF
            gap = 0
            for lvl in range(3):
                value = None
                if not offset and self.offsets[ce][lvl] is not None:
                    value = self.table[CT_OFFSET_DEFAULT] * 0x01010101
                    self.offsets[ce][lvl] = None
                elif offset and lvl == level and self.offsets[ce][lvl] != step:
                    value = self.table[CT_OFFSET_VALUES + 16 * lvl + step] * 0x01010101
                    self.offsets[ce][lvl] = step
                if value is not None:
                    command(0xEF, gap)
                    address([self.table[CT_FEAT_OFFSET + lvl]])
                    word(PHY_DIN, value, self.gap("t_adl"))
                    gap = self.gap("t_feat")
            planes = [0, 1] if cmd["multi_plane"] else [plane]
            for index, pass_plane in enumerate(planes):
                if self.table[CT_PREFIX + level]:
                    command(self.table[CT_PREFIX + level], gap)
                    gap = 0
                command(0x00, gap)
                address([0, 0] + row_bytes(block, page, pass_plane))
                last = index == len(planes) - 1
                command(0x30 if last else 0x32)
                gap = self.gap("t_wb") + self.gap("t_feat")
            end = self.gap("t_wb")
        elif op == CH_DATA_OUT and cmd["recov"]:
            # A recovery data out moves its one codeword
            column = slot * SLOT_BYTES + cmd["desc_cw"] * BEATS * 4
            command(0x06)
            address([column & 0xFF, column >> 8] + row_bytes(block, page, plane))
            command(0xE0)
            for index in range(BEATS):
                first = max(self.gap("t_ccs"), self.gap("t_rr"))
                word(PHY_DOUT, None, first if index == 0 else 0, ("raw", index, 1))
            end = self.gap("t_rhw")
        elif op == CH_DATA_OUT:
            column = slot * SLOT_BYTES
            command(0x06)
            address([column & 0xFF, column >> 8] + row_bytes(block, page, plane))
            command(0xE0)
            for item in items:
                item.role = "column"
            for index in range(CW_PER_SLOT * BEATS):
                first = max(self.gap("t_ccs"), self.gap("t_rr"))
                word(PHY_DOUT, None, first if index == 0 else 0, ("raw", index, CW_PER_SLOT))
            end = self.gap("t_rhw")
        elif op == CH_PROG_CW:
            cw = cmd["cw_index"]
            level, prog_plane = cw >> 5, (cw >> 4) & 1
            gap = 0
            if cw % 16 == 0:
                if self.table[CT_PREFIX + level]:
                    command(self.table[CT_PREFIX + level])
                command(0x80)
                address([0, 0] + row_bytes(block, page + level, prog_plane))
                gap = self.gap("t_adl")
            for index in range(BEATS):
                word(PHY_DIN, None, gap if index == 0 else 0, "prog")
            if cw % 16 == 15:
                if prog_plane == 0:
                    command(0x11)
                else:
                    command(0x10 if level == 2 else self.table[CT_PROG_LEVEL_CONFIRM])
                end = self.gap("t_wb")
        elif op == CH_PROG_DROP:
            pass
        elif op == CH_ERASE:
            planes = [0, 1] if cmd["multi_plane"] else [plane]
            gap = 0
            for index, pass_plane in enumerate(planes):
                command(0x60, gap)
                address(row_bytes(block, 0, pass_plane))
                command(0xD0 if index == len(planes) - 1 else 0xD1)
                gap = self.gap("t_wb") + self.gap("t_feat")
            end = self.gap("t_wb")
        elif op in (CH_SUSPEND, CH_RESUME):
            erase = cmd["suspend_erase"]
            if op == CH_SUSPEND:
                command(self.table[CT_ERASE_SUSPEND if erase else CT_PROG_SUSPEND])
            else:
                command(self.table[CT_ERASE_RESUME if erase else CT_PROG_RESUME])
            end = self.gap("t_wb")
        elif op == CH_SET_FEAT:
            command(0xEF)
            address([cmd["feat_addr"]])
            word(PHY_DIN, cmd["feat_data"], self.gap("t_adl"))
            end = self.gap("t_feat")
        elif op == CH_GET_FEAT:
            command(0xEE)
            address([cmd["feat_addr"]])
            word(PHY_DOUT, None, self.gap("t_feat") + self.gap("t_whr"), "capture")
            end = self.gap("t_rhw")
        return items, end

    def resume(self, cmd, codeword, items):
        """Column change and remaining words of a data out stopped before this codeword."""
        ce = cmd["ce"]
        block, page, plane, slot = split_ppa(cmd["ppa"])
        base = slot * SLOT_BYTES + (cmd["desc_cw"] * BEATS * 4 if cmd["recov"] else 0)
        column = base + codeword * BEATS * 4
        words = [Item(PHY_CMD, ce, 0x06, 0, "resume")]
        words += [Item(PHY_ADDR, ce, value, 0, "resume")
                  for value in [column & 0xFF, column >> 8] + row_bytes(block, page, plane)]
        words.append(Item(PHY_CMD, ce, 0xE0, 0, "resume"))
        first = items[0]
        words.append(Item(first.kind, first.ce, first.value, max(self.gap("t_ccs"), self.gap("t_rr")), first.role))
        words.extend(list(items)[1:])
        return words


class Pending:
    """One accepted command and the words it still has to send."""

    def __init__(self, cmd, items, end, accepted):
        self.cmd = cmd
        self.items = collections.deque(items)
        self.end = end
        self.accepted = accepted
        self.stopped = False
        self.inset = False
        self.column_end = None

    @property
    def transfer(self):
        return self.cmd["op"] in TRANSFERS

    @property
    def slot_key(self):
        cmd = self.cmd
        if cmd["op"] != CH_DATA_OUT or cmd["recov"]:
            return None
        return (cmd["ce"],) + split_ppa(cmd["ppa"])


def command(op, ce, ppa=0, multi_plane=0, cache=0, suspend_erase=0, cw_index=0, feat_addr=0,
            feat_data=0, owner=0, recov=0, desc_cw=0):
    return {"op": op, "ce": ce, "ppa": ppa, "multi_plane": multi_plane, "cache": cache,
            "suspend_erase": suspend_erase, "cw_index": cw_index, "feat_addr": feat_addr,
            "feat_data": feat_data, "owner": owner, "recov": recov, "desc_cw": desc_cw}


class Bench:
    """Drives anf_chan_tb and checks every PHY word, descriptor, beat and done."""

    def __init__(self, dut, seed, timing=None, desc_rate=1.0, raw_rate=1.0, done_rate=1.0,
                 prog_rate=1.0, cmd_rate=1.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.timing = dict(TIMING if timing is None else timing)
        self.table = make_table(self.rng)
        self.model = ProtocolModel(self.table, self.timing)
        self.rates = {"desc": desc_rate, "raw": raw_rate, "done": done_rate,
                      "prog": prog_rate, "cmd": cmd_rate}
        self.commands = collections.deque()
        self.waiting_suspend = collections.deque()
        self.waiting_short = collections.deque()
        self.waiting_long = collections.deque()
        self.current = None
        self.parked = None
        self.previous = None
        self.expected_done = []
        self.expected_desc = collections.deque()
        self.expected_raw = collections.deque()
        self.captures = collections.deque()
        self.prog_beats = collections.deque()
        self.sent_prog = collections.deque()
        self.rx_pending = collections.deque()
        self.cycle = 0
        self.release_cycle = 0
        self.last_tx = None
        self.last_kind = None
        self.first_tx = None
        self.last_due = 0
        self.raw_count = 0
        self.desc_accepted = 0
        self.desc_for_current = 0
        self.out_words = 0
        self.prev_dout = None
        self.dout_busy = 0
        self.dout_span = None
        self.prev_was_data_out = False
        self.follows = 0
        self.read_on = 0
        self.insets = 0
        self.column_ends = {}
        self.pointer = {}
        self.column_changes = collections.Counter()
        self.aligned_starts = 0
        self.stops = []
        self.short_waits = []
        self.dones = 0
        self.errors = []

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        self.dut._log.error("cycle %d: %s", self.cycle, message)
        assert len(self.errors) < 20, "too many errors"

    def chance(self, name):
        rate = self.rates[name]
        return rate >= 1.0 or self.rng.random() < rate

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 1666, unit="ps").start())
        dut.rst_n.value = 0
        for name, value in self.timing.items():
            getattr(dut, name).value = value
        for name in ("tbl_wr_valid", "tbl_index", "tbl_data", "cmd_valid", "cmd_op", "cmd_ce",
                     "cmd_ppa", "cmd_multi_plane", "cmd_cache", "cmd_suspend_erase",
                     "cmd_cw_index", "cmd_feat_addr", "cmd_feat_data", "cmd_owner", "cmd_recov", "cmd_desc_cw",
                     "done_ready", "prog_valid", "prog_data", "prog_last", "raw_desc_ready",
                     "raw_ready", "phy_rx_valid", "phy_rx_data"):
            getattr(dut, name).value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.release_cycle = self.cycle
        cocotb.start_soon(self.run())

    def queue_resets(self):
        for ce in range(CES):
            self.commands.append(command(CH_RESET, ce))

    def queue_prog(self, cmd):
        beats = [self.rng.getrandbits(32) for _ in range(BEATS)]
        dropped = cmd["op"] == CH_PROG_DROP
        for index, data in enumerate(beats):
            self.prog_beats.append((data, int(index == BEATS - 1), dropped))
        self.commands.append(cmd)

    async def load_table(self):
        dut = self.dut
        for index, value in enumerate(self.table):
            dut.tbl_wr_valid.value = 1
            dut.tbl_index.value = index
            dut.tbl_data.value = value
            await RisingEdge(dut.clk)
        dut.tbl_wr_valid.value = 0

    def accept_command(self, cmd):
        items, end = self.model.expand(cmd)
        pending = Pending(cmd, items, end, self.cycle)
        if pending.transfer:
            self.waiting_long.append(pending)
        elif cmd["op"] == CH_SUSPEND:
            self.waiting_suspend.append(pending)
        else:
            self.waiting_short.append(pending)
        self.expected_done.append(cmd)
        if cmd["op"] == CH_DATA_OUT and cmd["recov"]:
            self.expected_desc.append((cmd["owner"], cmd["desc_cw"]))
        elif cmd["op"] == CH_DATA_OUT:
            for cw in range(CW_PER_SLOT):
                self.expected_desc.append((cmd["owner"], cw))

    async def run(self):
        dut = self.dut
        cmd_drive = None
        prog_drive = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1

            # Drive inputs for this cycle
            if cmd_drive is None and self.commands and self.chance("cmd"):
                cmd_drive = self.commands.popleft()
                for key in ("op", "ce", "ppa", "multi_plane", "cache", "suspend_erase",
                            "cw_index", "feat_addr", "feat_data", "owner", "recov", "desc_cw"):
                    getattr(dut, "cmd_" + key).value = cmd_drive[key]
            dut.cmd_valid.value = int(cmd_drive is not None)
            if prog_drive is None and self.prog_beats and self.chance("prog"):
                prog_drive = self.prog_beats.popleft()
                dut.prog_data.value = prog_drive[0]
                dut.prog_last.value = prog_drive[1]
            dut.prog_valid.value = int(prog_drive is not None)
            desc_ready = int(self.chance("desc"))
            raw_ready = int(self.chance("raw"))
            done_ready = int(self.chance("done"))
            dut.raw_desc_ready.value = desc_ready
            dut.raw_ready.value = raw_ready
            dut.done_ready.value = done_ready
            if self.rx_pending and self.rx_pending[0][0] <= self.cycle:
                _, data = self.rx_pending.popleft()
                dut.phy_rx_valid.value = 1
                dut.phy_rx_data.value = data
            else:
                dut.phy_rx_valid.value = 0

            await ReadOnly()

            # Take handshakes of this cycle
            if cmd_drive is not None and dut.cmd_ready.value:
                self.accept_command(cmd_drive)
                cmd_drive = None
            if prog_drive is not None and dut.prog_ready.value:
                self.sent_prog.append(prog_drive)
                prog_drive = None
            if desc_ready and dut.raw_desc_valid.value:
                self.check_desc(int(dut.raw_desc_owner.value), int(dut.raw_desc_cw_index.value))
            if raw_ready and dut.raw_valid.value:
                self.check_raw(int(dut.raw_data.value), int(dut.raw_last.value))
            if done_ready and dut.done_valid.value:
                self.check_done(int(dut.done_op.value), int(dut.done_ce.value),
                                int(dut.done_status.value), int(dut.done_feat_data.value))
            if dut.phy_tx_valid.value:
                self.check_tx(int(dut.phy_tx_kind.value), int(dut.phy_tx_ce.value),
                              int(dut.phy_tx_data.value))

    def check_desc(self, owner, cw_index):
        if not self.expected_desc:
            self.fail(f"unexpected raw_desc owner {owner} cw {cw_index}")
            return
        want = self.expected_desc.popleft()
        if (owner, cw_index) != want:
            self.fail(f"raw_desc {(owner, cw_index)} expected {want}")
        self.desc_accepted += 1

    def check_raw(self, data, last):
        if not self.expected_raw:
            self.fail("raw beat with no data out pending")
            return
        want = self.expected_raw.popleft()
        want_last = int(self.raw_count % BEATS == BEATS - 1)
        if data != want or last != want_last:
            self.fail(f"raw beat {self.raw_count}: {data:#x}/{last} expected {want:#x}/{want_last}")
        self.raw_count += 1

    def check_done(self, op, ce, status, feat_data):
        # Commands of one die complete in order, short commands may pass other dies' transfers
        same_die = [index for index, cmd in enumerate(self.expected_done) if cmd["ce"] == ce]
        if not same_die:
            self.fail(f"unexpected done op {op} ce {ce}")
            return
        cmd = self.expected_done.pop(same_die[0])
        if op != cmd["op"]:
            self.fail(f"done op {op} ce {ce} expected op {cmd['op']}")
        if op in (CH_STATUS, CH_GET_FEAT):
            if not self.captures:
                self.fail("done before its data out word")
            else:
                word = self.captures.popleft()
                if op == CH_STATUS and status != word & 0xFF:
                    self.fail(f"status {status:#x} expected {word & 0xFF:#x}")
                if op == CH_GET_FEAT and feat_data != word:
                    self.fail(f"feature data {feat_data:#x} expected {word:#x}")
        self.dones += 1

    def check_tx(self, kind, ce, data):
        idle = None if self.last_tx is None else self.cycle - self.last_tx - 1
        if self.first_tx is None:
            self.first_tx = self.cycle
        self.last_tx = self.cycle
        item = self.next_item(kind, ce, data, idle)
        self.last_kind = kind
        if item is None:
            return
        if kind != item.kind or ce != item.ce:
            self.fail(f"got {KIND_NAMES[kind]} ce{ce} {data:#x}, expected {item}")
            return
        if idle is not None and idle < item.gap:
            self.fail(f"{item}: only {idle} idle cycles")
        not_before = getattr(item, "not_before", None)
        if not_before is not None and self.cycle < not_before:
            self.fail(f"{item}: {not_before - self.cycle} cycles inside T_CCS of its column change")
        if kind == PHY_CMD and data == 0xE0 and self.current is not None:
            self.current.column_end = self.cycle
            self.column_ends[ce] = self.cycle
        if kind in (PHY_CMD, PHY_ADDR) and data != item.value:
            self.fail(f"got {KIND_NAMES[kind]} {data:#x}, expected {item}")
        if kind == PHY_DIN:
            if item.role == "prog":
                while self.sent_prog and self.sent_prog[0][2]:
                    self.sent_prog.popleft()
                if not self.sent_prog:
                    self.fail("DIN with no program beat taken")
                else:
                    want = self.sent_prog.popleft()[0]
                    if data != want:
                        self.fail(f"program DIN {data:#x} expected {want:#x}")
            elif data != item.value:
                self.fail(f"got DIN {data:#x}, expected {item}")
        if kind == PHY_CMD and data == 0x06:
            self.column_changes[ce] += 1
        if kind == PHY_DOUT:
            self.respond(item)
        elif self.dout_span is not None:
            self.dout_span = None

    def respond(self, item):
        word = self.rng.getrandbits(32)
        latency = self.rng.randrange(1, LATENCY_MAX + 1)
        due = max(self.cycle + latency, self.last_due + 1)
        self.last_due = due
        self.rx_pending.append((due, word))
        if item.role == "capture":
            self.captures.append(word)
            self.prev_dout = self.cycle
            return
        _, index, codewords = item.role
        self.expected_raw.append(word)
        self.dout_busy += 1
        if index % BEATS == 0:
            self.check_codeword_start(index // BEATS, codewords, getattr(item, "on_frame", False))
        self.prev_dout = self.cycle

    def check_codeword_start(self, cw, codewords, on_frame=False):
        if self.desc_accepted - self.desc_for_current <= cw:
            self.fail(f"codeword {cw} data out before its descriptor")
        if cw == codewords - 1:
            self.desc_for_current += codewords
        back_to_back = self.prev_dout == self.cycle - 1
        phase = (self.cycle - self.release_cycle) % FRAME
        aligned = phase == (FRAME_PHASE * CHANNEL) % FRAME
        # A queued data out continues the stream after its own seven words and gaps
        continued = (cw == 0 and self.prev_dout is not None and self.cycle - self.prev_dout
                     <= self.timing["t_rhw"] + max(self.timing["t_ccs"], self.timing["t_rr"]) + 7 + 4)
        if not (back_to_back or aligned or continued):
            self.fail(f"codeword {cw} starts at frame phase {phase}")
        if on_frame and not aligned:
            self.fail(f"slot read on behind a short command at frame phase {phase}")
        if not (back_to_back or continued):
            self.aligned_starts += 1

    def next_item(self, kind, ce, data, idle):
        """Expected word for this bus word: the next of the command on the bus, or the first
        of a command allowed to start now."""
        current = self.current
        if current is not None and current.items:
            item = current.items[0]
            if (kind != PHY_DOUT and item.kind == PHY_DOUT and isinstance(item.role, tuple)
                    and item.role[0] == "raw" and item.role[1] % BEATS == 0):
                return self.stop(kind, ce, data)
            return current.items.popleft()
        if current is not None:
            self.previous = current
            self.current = None
            if current.slot_key is not None:
                self.pointer[current.cmd["ce"]] = current.slot_key

        # Commands without bus words complete from the transfer lane in order
        while self.waiting_long and not self.waiting_long[0].items:
            self.waiting_long.popleft()

        # A data out parked for a short command inside its column gap may take another one
        if self.parked is not None and self.parked.inset and kind == PHY_CMD:
            parked = self.parked
            self.current = parked
            if self.inset_short(kind, ce, data, chained=True):
                return self.current.items.popleft()
            self.current = None

        candidates = []
        if self.parked is not None:
            candidates.append(self.parked)
            # A suspend may go ahead of a data out parked for a short command inside its column gap
            if self.parked.inset and self.waiting_suspend:
                candidates.append(self.waiting_suspend[0])
        else:
            if self.waiting_suspend:
                candidates.append(self.waiting_suspend[0])
            if self.waiting_short:
                candidates.append(self.waiting_short[0])
            if self.waiting_long:
                candidates.append(self.waiting_long[0])
        for pending in candidates:
            first = pending.items[0]
            ended = self.pointer.get(ce)
            follows = (kind == PHY_DOUT and first.role == "column" and ended is not None
                       and pending.slot_key is not None and ce == pending.cmd["ce"]
                       and pending.slot_key[:4] == ended[:4] and pending.slot_key[4] == ended[4] + 1)
            if follows:
                # A following slot reads on from the column pointer, straight after the last word
                for _ in range(7):
                    pending.items.popleft()
                if self.previous.slot_key == ended:
                    pending.items[0].gap = 0
                    self.follows += 1
                    if idle != 0:
                        self.fail(f"following slot starts after {idle} idle cycles")
                else:
                    # Behind other dies' short commands it waits for their end gap and the frame
                    pending.items[0].gap = self.previous.end
                    pending.items[0].on_frame = True
                    self.read_on += 1
            elif first.kind != kind or first.ce != ce or (kind == PHY_CMD and first.value != data):
                continue
            elif self.previous is not None:
                first.gap = max(first.gap, self.previous.end)
            self.start_command(pending)
            return self.current.items.popleft()
        self.fail(f"unexpected {KIND_NAMES[kind]} ce{ce} {data:#x}, could start "
                  f"{[pending.items[0] for pending in candidates]}")
        return None

    def start_command(self, pending):
        self.pointer.pop(pending.cmd["ce"], None)
        if pending is self.parked:
            self.parked = None
        elif pending.transfer:
            self.waiting_long.remove(pending)
        elif pending in self.waiting_suspend:
            self.waiting_suspend.remove(pending)
            self.short_waits.append((pending.cmd["op"], self.cycle - pending.accepted))
        else:
            self.waiting_short.remove(pending)
            self.short_waits.append((pending.cmd["op"], self.cycle - pending.accepted))
        self.current = pending

    def inset_short(self, kind, ce, data, chained=False):
        """Another die's short command without a data phase between a data out's column change and
        its first word. The data out keeps its column, T_CCS counts from its E0h, and its first
        codeword waits for the frame."""
        current = self.current
        short = self.waiting_short[0] if self.waiting_short else None
        if (short is None or kind != PHY_CMD or self.last_kind == PHY_DOUT or current.cmd["op"] != CH_DATA_OUT
                or short.cmd["op"] not in INSET_OPS or short.cmd["ce"] == current.cmd["ce"] or short.cmd["ce"] != ce
                or short.items[0].kind != PHY_CMD or short.items[0].value != data or data == 0xEF):
            return False
        first = current.items[0]
        if current.column_end is not None:
            first.not_before = current.column_end + 1 + max(self.model.gap("t_ccs"), self.model.gap("t_rr"))
        first.gap = 0
        first.on_frame = True
        if chained:
            short.items[0].gap = max(short.items[0].gap, self.previous.end)
        current.inset = True
        self.parked = current
        self.insets += 1
        self.start_command(short)
        return True

    def stop(self, kind, ce, data):
        """A data out stopped between its codewords, which only another die's suspend may do."""
        current = self.current
        codeword = current.items[0].role[1] // BEATS
        if codeword == 0 and self.inset_short(kind, ce, data):
            return self.current.items.popleft()
        suspend = self.waiting_suspend[0] if self.waiting_suspend else None
        if (current.cmd["op"] != CH_DATA_OUT or current.stopped or suspend is None
                or suspend.cmd["op"] != CH_SUSPEND or suspend.cmd["ce"] == current.cmd["ce"]
                or suspend.items[0].value != data or kind != PHY_CMD):
            self.fail(f"data out of ce{current.cmd['ce']} broken before codeword {codeword} by "
                      f"{KIND_NAMES[kind]} ce{ce} {data:#x}")
            return None
        current.stopped = True
        current.items = collections.deque(self.model.resume(current.cmd, codeword, current.items))
        current.items[0].gap = self.model.gap("t_wb")
        self.parked = current
        self.stops.append((suspend.accepted, self.cycle, codeword))
        suspend.items[0].gap = max(suspend.items[0].gap, current.end)
        self.start_command(suspend)
        return self.current.items.popleft()

    def words_left(self):
        return ((self.current is not None and bool(self.current.items)) or self.parked is not None
                or any(pending.items for pending in self.waiting_short + self.waiting_suspend)
                or any(pending.items for pending in self.waiting_long))

    async def drain(self, limit=200000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if (not self.commands and not self.words_left() and not self.expected_done
                    and not self.expected_raw and not self.rx_pending):
                break
        for _ in range(20):
            await RisingEdge(self.dut.clk)
        left = (len(self.commands), int(self.words_left()), len(self.expected_done),
                len(self.expected_raw), len(self.expected_desc))
        if any(left):
            self.fail(f"left over: commands, words, dones, raw, descriptors = {left}")
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


async def prepare(dut, seed, **kwargs):
    bench = Bench(dut, seed, **kwargs)
    await bench.start()
    bench.queue_resets()
    await bench.load_table()
    return bench


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_first(dut):
    """Every die gets FFh first, once the longest gap a word sent before the reset can
    still need has passed."""
    bench = Bench(dut, 1)
    bench.queue_resets()
    await bench.start()
    await bench.drain()
    delay = bench.first_tx - bench.release_cycle
    dut._log.info("reset of %d dies done, first FFh %d cycles after reset (quiet time %d)", bench.dones, delay,
                  RESET_QUIET)
    assert delay >= RESET_QUIET, f"first FFh {delay} cycles after reset, inside the quiet time of {RESET_QUIET}"
    assert delay <= RESET_QUIET + 8, f"first FFh only {delay} cycles after reset"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def basic_ops(dut):
    """Status, features, erase, suspend, reads and one data out."""
    bench = await prepare(dut, 2)
    for ce in (0, 5):
        ppa = make_ppa(block=0x5A3, page=301, plane=1, slot=2)
        bench.commands.extend([
            command(CH_STATUS, ce),
            command(CH_STATUS, ce, ppa=ppa, multi_plane=1),
            command(CH_SET_FEAT, ce, feat_addr=0x91, feat_data=0x04030201),
            command(CH_GET_FEAT, ce, feat_addr=0x91),
            command(CH_ERASE, ce, ppa=ppa),
            command(CH_ERASE, ce, ppa=ppa, multi_plane=1),
            command(CH_SUSPEND, ce), command(CH_RESUME, ce),
            command(CH_SUSPEND, ce, suspend_erase=1), command(CH_RESUME, ce, suspend_erase=1),
            command(CH_READ, ce, ppa=ppa),
            command(CH_READ, ce, ppa=make_ppa(7, 302, 0), multi_plane=1),
            command(CH_READ, ce, ppa=ppa, cache=1),
            command(CH_READ, ce, ppa=ppa, cache=1, cw_index=1),
            command(CH_DATA_OUT, ce, ppa=ppa, owner=ce + 17),
        ])
    await bench.drain()
    dut._log.info("%d commands checked", bench.dones)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_offsets(dut):
    """Offsets are set before a read and restored before the next plain read."""
    bench = await prepare(dut, 3)
    for page in (30, 31, 32):
        for step in (0, 5, 5, 15):
            bench.commands.append(command(CH_READ, 2, ppa=make_ppa(3, page), feat_addr=0x80 | step))
    bench.commands.append(command(CH_READ, 2, ppa=make_ppa(3, 33), multi_plane=1))
    bench.commands.append(command(CH_READ, 2, ppa=make_ppa(3, 34), feat_addr=0x83))
    bench.commands.append(command(CH_RESET, 2))
    bench.commands.append(command(CH_READ, 2, ppa=make_ppa(3, 34)))
    await bench.drain()
    dut._log.info("%d commands checked", bench.dones)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def program_wordline(dut):
    """One die-wordline of 96 codewords with status reads of another die between them."""
    bench = await prepare(dut, 4, prog_rate=0.7)
    ppa = make_ppa(block=0x123, page=3 * 77)
    for cw in range(96):
        bench.queue_prog(command(CH_PROG_CW, 6, ppa=ppa, cw_index=cw))
        if cw % 7 == 3:
            bench.commands.append(command(CH_STATUS, 1))
    await bench.drain()
    dut._log.info("%d commands checked", bench.dones)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def program_drop(dut):
    """Dropped codewords leave the encoder stream without a bus word, and the next
    program of the channel sends its own data."""
    bench = await prepare(dut, 9, prog_rate=0.7)
    ppa = make_ppa(block=0x44, page=3 * 5)
    for cw in range(16):
        bench.queue_prog(command(CH_PROG_CW, 6, ppa=ppa, cw_index=cw))
    bench.commands.append(command(CH_RESET, 6))
    for cw in range(16, 96):
        bench.queue_prog(command(CH_PROG_DROP, 6, ppa=ppa, cw_index=cw))
        if cw % 20 == 3:
            bench.commands.append(command(CH_STATUS, 1))
    for cw in range(16):
        bench.queue_prog(command(CH_PROG_CW, 3, ppa=make_ppa(block=0x45, page=0), cw_index=cw))
    await bench.drain()
    assert not bench.prog_beats, f"{len(bench.prog_beats)} program beats never taken"
    dut._log.info("%d commands checked, 80 codewords dropped without bus words", bench.dones)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def data_out_stream(dut):
    """Back-to-back slots: frame phase, continuity and bus use."""
    bench = await prepare(dut, 5)
    await bench.drain()
    start = bench.cycle
    busy_before = bench.dout_busy
    slots = 8
    for index in range(slots):
        ppa = make_ppa(block=9, page=12 + index // 8, plane=(index // 4) & 1, slot=index % 4)
        bench.commands.append(command(CH_DATA_OUT, index % 8, ppa=ppa, owner=index))
    await bench.drain()
    cycles = bench.cycle - start
    words = bench.dout_busy - busy_before
    dut._log.info("%d slots: %d data out words in %d cycles (%.1f%% of the bus)",
                  slots, words, cycles, 100.0 * words / cycles)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def data_out_page(dut):
    """The slots of one page register follow each other without a column change, and
    the other plane's data out continues the stream."""
    bench = await prepare(dut, 10)
    await bench.drain()
    start_words = bench.dout_busy
    aligned_before = bench.aligned_starts
    for plane in range(2):
        for slot in range(4):
            bench.commands.append(command(CH_DATA_OUT, 3, ppa=make_ppa(block=21, page=40, plane=plane, slot=slot),
                                          owner=plane * 4 + slot))
    await bench.drain()
    words = bench.dout_busy - start_words
    dut._log.info("%d data out words, %d slots followed without a column change", words, bench.follows)
    assert words == 8 * CW_PER_SLOT * BEATS
    assert bench.follows == 6, f"{bench.follows} following slots, expected 3 per plane"
    aligned = bench.aligned_starts - aligned_before
    assert aligned == 1, f"{aligned} codewords waited for their frame phase, expected only the first"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def data_out_recovery(dut):
    """A recovery data out moves only its codeword, between slot data outs."""
    bench = await prepare(dut, 11, desc_rate=0.5, raw_rate=0.7)
    for index, cw in enumerate((3, 0, 2)):
        bench.commands.append(command(CH_DATA_OUT, 2, ppa=make_ppa(7, 50, 1, 2), owner=60 + index, recov=1,
                                      desc_cw=cw))
        bench.commands.append(command(CH_DATA_OUT, 4, ppa=make_ppa(7, 51, 0, index), owner=70 + index))
    await bench.drain()
    dut._log.info("%d commands checked, %d data out words", bench.dones, bench.dout_busy)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def data_out_backpressure(dut):
    """Slow descriptor and raw acceptance never loses or overruns a word."""
    bench = await prepare(dut, 6, desc_rate=0.003, raw_rate=0.3, done_rate=0.5)
    for index in range(6):
        bench.commands.append(command(CH_DATA_OUT, index, ppa=make_ppa(2, 40, index & 1, index % 4),
                                      owner=100 + index))
        bench.commands.append(command(CH_STATUS, (index + 3) % 8))
    await bench.drain()
    dut._log.info("%d commands checked", bench.dones)


def random_command(bench, rng):
    ce = rng.randrange(CES)
    op = rng.choice([CH_STATUS, CH_READ, CH_READ, CH_DATA_OUT, CH_PROG_CW, CH_ERASE, CH_SUSPEND,
                     CH_RESUME, CH_SET_FEAT, CH_GET_FEAT, CH_RESET])
    ppa = make_ppa(rng.randrange(4096), rng.randrange(1536), rng.randrange(2), rng.randrange(4))
    cmd = command(op, ce, ppa=ppa, multi_plane=rng.randrange(2), cache=int(rng.random() < 0.2),
                  suspend_erase=rng.randrange(2), cw_index=rng.randrange(96),
                  feat_addr=rng.randrange(256), feat_data=rng.getrandbits(32),
                  owner=rng.randrange(1024))
    if op == CH_DATA_OUT and rng.random() < 0.25:
        cmd["recov"] = 1
        cmd["desc_cw"] = rng.randrange(4)
    if op == CH_PROG_CW:
        cmd["ppa"] = make_ppa(rng.randrange(4096), 3 * rng.randrange(512))
        bench.queue_prog(cmd)
    else:
        bench.commands.append(cmd)


async def random_mix(dut, seed, timing):
    rng = random.Random(seed)
    bench = await prepare(dut, seed, timing=timing, desc_rate=0.5, raw_rate=0.8, done_rate=0.6,
                          prog_rate=0.8, cmd_rate=0.5)
    for _ in range(120):
        random_command(bench, rng)
    await bench.drain(400000)
    dut._log.info("seed %d: %d commands checked", seed, bench.dones)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_commands(dut):
    """Random command mix with random back pressure."""
    await random_mix(dut, 7, TIMING)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_commands_zero_gaps(dut):
    """Random command mix with every ONFI gap at zero."""
    await random_mix(dut, 8, {name: 0 for name in TIMING})


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_commands_long_gaps(dut):
    """Random command mix with the longest gaps the registers hold."""
    timing = {"t_wb": 255, "t_whr": 200, "t_adl": 255, "t_ccs": 255, "t_rhw": 255, "t_rr": 255,
              "t_feat": 255}
    await random_mix(dut, 9, timing)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def suspend_stops_data_out(dut):
    """A suspend for another die stops a running data out after its codeword and goes ahead of
    the queued transfers and short commands, and the data out continues with a column change.
    A second suspend in the same slot waits for the end of the slot, and a status read never
    stops one."""
    bench = await prepare(dut, 12)
    await bench.drain()
    bound = BEATS + TIMING["t_rhw"] + 8
    rounds = ((command(CH_SUSPEND, 6), command(CH_SUSPEND, 7, suspend_erase=1)),
              (command(CH_STATUS, 6), command(CH_SUSPEND, 7)))
    for round_index, shorts in enumerate(rounds):
        for index in range(4):
            ce = 1 if index < 2 else index
            bench.commands.append(command(CH_DATA_OUT, ce, ppa=make_ppa(5, 60 + round_index, 0, index % 2),
                                          owner=10 * round_index + index))
        while bench.raw_count % (CW_PER_SLOT * BEATS) < BEATS + 40:
            await RisingEdge(dut.clk)
        stops = len(bench.stops)
        waits = len(bench.short_waits)
        bench.commands.extend(shorts)
        await bench.drain()
        made = bench.stops[stops:]
        suspend_waits = [wait for op, wait in bench.short_waits[waits:] if op == CH_SUSPEND]
        status_waits = [wait for op, wait in bench.short_waits[waits:] if op == CH_STATUS]
        dut._log.info("round %d: suspends waited %s cycles, status reads %s, %d data out stopped (bound %d)",
                      round_index, suspend_waits, status_waits, len(made), bound)
        assert len(made) == 1, f"{len(made)} data outs stopped, expected one"
        assert suspend_waits[0] <= bound, f"suspend waited {suspend_waits[0]} cycles, bound {bound}"
        if round_index == 0:
            assert suspend_waits[1] > bound, "a second suspend stopped the same slot"
        else:
            assert status_waits[0] > bound, "a status read went ahead of a running data out"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def short_between_page_slots(dut):
    """Another die's cache read or status read between two slots of one page costs the page no
    column change. The slot behind it reads on from the column pointer, on the frame."""
    bench = await prepare(dut, 13)
    await bench.drain()
    start_words = bench.dout_busy
    changes_before = bench.column_changes[3]
    slot_words = CW_PER_SLOT * BEATS
    shorts = ((0, command(CH_READ, 1, ppa=make_ppa(block=8, page=90), cache=1)),
              (1, command(CH_STATUS, 5)))

    # Queue each plane, and put a short command of another die in behind its first slot
    for plane, short in shorts:
        for slot in range(4):
            bench.commands.append(command(CH_DATA_OUT, 3, ppa=make_ppa(block=21, page=40, plane=plane, slot=slot),
                                          owner=plane * 4 + slot))
        while bench.raw_count < (4 * plane * slot_words) + BEATS + 40:
            await RisingEdge(dut.clk)
        dut._log.info("plane %d: short command queued at raw beat %d", plane, bench.raw_count)
        bench.commands.append(short)
    await bench.drain()

    words = bench.dout_busy - start_words
    changes = bench.column_changes[3] - changes_before
    dut._log.info("%d data out words, %d column changes, %d slots followed, %d read on behind a short command",
                  words, changes, bench.follows, bench.read_on)
    assert words == 8 * slot_words
    assert bench.read_on == 2, f"{bench.read_on} slots read on behind a short command, expected 2"
    assert changes == 2, f"{changes} column changes for a two-plane page, expected one per plane"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def short_inside_column_gap(dut):
    """The cache read of a die whose page has just ended goes inside the column change gap of the
    next die's data out. That data out keeps its column and starts on the frame, and its next slot
    follows in the stream."""
    timing = dict(TIMING, t_ccs=120, t_wb=20, t_rhw=10)
    bench = await prepare(dut, 15, timing=timing)
    await bench.drain()
    start_words = bench.dout_busy
    changes_before = bench.column_changes[2]

    # Queue the last slot of die 0 and two slots of die 2
    bench.commands.append(command(CH_DATA_OUT, 0, ppa=make_ppa(block=30, page=70, plane=1, slot=3), owner=1))
    for slot in range(2):
        bench.commands.append(command(CH_DATA_OUT, 2, ppa=make_ppa(block=31, page=71, slot=slot), owner=2 + slot))

    # Send die 0's cache read once die 2's column change is on the bus
    while 2 not in bench.column_ends:
        await RisingEdge(dut.clk)
    column_end = bench.column_ends[2]
    dut._log.info("column change of die 2 at cycle %d, cache read of die 0 queued", column_end)
    bench.commands.append(command(CH_READ, 0, ppa=make_ppa(block=30, page=71), cache=1))
    await bench.drain()

    words = bench.dout_busy - start_words
    changes = bench.column_changes[2] - changes_before
    waits = [wait for op, wait in bench.short_waits if op == CH_READ]
    dut._log.info("cache read waited %s cycles, %d short commands inside a column gap, %d slots followed, "
                  "%d column changes of die 2", waits, bench.insets, bench.follows, changes)
    assert words == 3 * CW_PER_SLOT * BEATS
    assert bench.insets == 1, f"{bench.insets} short commands inside a column gap, expected the cache read"
    assert waits[-1] < timing["t_ccs"], f"cache read waited {waits[-1]} cycles, past T_CCS"
    assert bench.follows == 1, f"{bench.follows} slots followed in the stream, expected die 2's second slot"
    assert changes == 1, f"{changes} column changes of die 2, expected one"
