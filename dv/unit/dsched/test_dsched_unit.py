# Die scheduler unit tests

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

# Simulated-time watchdog, about two and a half times the longest passing test
WATCHDOG_US = 1500

CHANNELS = 2
CES = 4
DIES = CHANNELS * CES
CE_W = 3
PPA_W = 32
OP_W = 10
STG_SLOT_W = 6
OWNER_W = 10

CH_RESET = 0
CH_STATUS = 1
CH_READ = 2
CH_DATA_OUT = 3
CH_PROG_CW = 4
CH_ERASE = 5
CH_SUSPEND = 6
CH_RESUME = 7
CH_PROG_DROP = 10
OP_NAMES = {0: "RESET", 1: "STATUS", 2: "READ", 3: "DATA_OUT", 4: "PROG_CW", 5: "ERASE", 6: "SUSPEND", 7: "RESUME",
            10: "PROG_DROP"}

RC_HOST = 0
RC_GC = 1
RC_RECOV = 2
SC_HOST_READ = 0
SC_GC = 2

# Scaled die and bus times in core cycles
BUS_CYCLES = {
    CH_RESET: 4,
    CH_STATUS: 6,
    CH_READ: 8,
    CH_DATA_OUT: 120,
    CH_PROG_CW: 12,
    CH_ERASE: 8,
    CH_SUSPEND: 4,
    CH_RESUME: 4,
    CH_PROG_DROP: 12,
}
T_READ = 300
T_PROG = 900
T_CONFIRM = 30
T_ERASE = 1500
T_RESET = 80
T_SUSPEND = 40
T_CACHE = 20
GRANT_DELAY = 6
CHAN_QUEUE = 3
T_WB = 4
HANG = 1 << 40

# One read from issue to the end of its data out, with margin for the slices
READ_SERVICE = BUS_CYCLES[CH_READ] + T_READ + T_WB + BUS_CYCLES[CH_DATA_OUT] + GRANT_DELAY + 80


def make_ppa(block, page, plane, slot, die):
    return (block << 20) | (page << 9) | (plane << 8) | (slot << 6) | die


def split_ppa(value):
    return {
        "block": (value >> 20) & 0xFFF,
        "page": (value >> 9) & 0x7FF,
        "plane": (value >> 8) & 1,
        "slot": (value >> 6) & 3,
        "die": value & 0x3F,
    }


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.log = []
        self.queue = [deque() for _ in range(CHANNELS)]
        self.busy_until = [0] * DIES
        self.hang = set()
        self.fail_status = set()
        self.last_array = [None] * DIES
        self.reads = deque()
        self.recov_reads = deque()
        self.recov_accepted = []
        self.jobs = deque()
        self.parity = deque()
        self.erases = deque()
        self.grants = []
        self.held_classes = set()
        self.next_slot = 0
        self.read_accepted = []
        self.job_accepted = []
        self.starts = []
        self.job_dones = []
        self.erase_dones = []
        self.stg_requests = []
        self.grant_log = []
        self.events = []
        self.init_cycle = None
        self.in_reset = False
        self.outs_per_die = [0] * DIES
        self.saved = [0] * DIES
        self.t_prog = T_PROG
        self.encoder_wait = 0
        self.t_erase = T_ERASE
        self.array_until = [0] * DIES
        self.register = [None] * DIES
        self.pending = [None] * DIES
        self.errors = []
        self.fails = []
        self.fail_ready = True
        self.marks = []
        self.mark_ready = True
        self.stage_blocked = False

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------

    def read(self, die, block, page, plane, slot, owner, rclass=RC_HOST):
        self.reads.append(
            {"ppa": make_ppa(block, page, plane, slot, die), "owner": owner, "lpn": owner, "rclass": rclass}
        )

    def recov_read(self, die, block, page, plane, slot, cw, owner, stg, offset=None, raw_only=0, peer=0):
        self.recov_reads.append({"ppa": make_ppa(block, page, plane, slot, die), "owner": owner, "lpn": 7000 + owner,
                                 "stg": stg, "cw": cw, "raw_only": raw_only, "offset": offset, "peer": peer})

    def job(self, job, die, block, wordline, ready=1, kind=0):
        self.jobs.append({"job": job, "die": die, "block": block, "wordline": wordline, "ready": ready, "kind": kind})

    def erase(self, die, block):
        self.erases.append({"die": die, "block": block})

    def parity_go(self, job, drop=0):
        self.parity.append((job, drop))

    # -------------------------------------------------------------------------
    # Queries
    # -------------------------------------------------------------------------

    def commands(self, die=None, op=None, since=0):
        return [
            c
            for c in self.log
            if (die is None or c["die"] == die) and (op is None or c["op"] == op) and c["cycle"] >= since
        ]

    def data_outs(self, die=None, since=0):
        return self.commands(die, CH_DATA_OUT, since)

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------

    def drive(self):
        dut = self.dut
        if self.reads:
            request = self.reads[0]
            dut.rd_valid.value = 1
            dut.rd_rclass.value = request["rclass"]
            dut.rd_owner.value = request["owner"]
            dut.rd_lpn.value = request["lpn"]
            dut.rd_ppa.value = request["ppa"]
        else:
            dut.rd_valid.value = 0
        if self.recov_reads:
            request = self.recov_reads[0]
            dut.rr_valid.value = 1
            dut.rr_owner.value = request["owner"]
            dut.rr_lpn.value = request["lpn"]
            dut.rr_ppa.value = request["ppa"]
            dut.rr_stg.value = request["stg"]
            dut.rr_cw.value = request["cw"]
            dut.rr_raw_only.value = request["raw_only"]
            dut.rr_peer.value = request["peer"]
            dut.rr_offset_valid.value = int(request["offset"] is not None)
            dut.rr_offset.value = request["offset"] or 0
        else:
            dut.rr_valid.value = 0
        if self.jobs:
            job = self.jobs[0]
            dut.job_valid.value = 1
            dut.job_id.value = job["job"]
            dut.job_kind.value = job["kind"]
            dut.job_die.value = job["die"]
            dut.job_block.value = job["block"]
            dut.job_wordline.value = job["wordline"]
            dut.job_is_ready.value = job["ready"]
        else:
            dut.job_valid.value = 0
        if self.parity:
            dut.pgo_valid.value = 1
            dut.pgo_job.value = self.parity[0][0]
            dut.pgo_drop.value = self.parity[0][1]
        else:
            dut.pgo_valid.value = 0
        if self.erases:
            dut.er_valid.value = 1
            dut.er_die.value = self.erases[0]["die"]
            dut.er_block.value = self.erases[0]["block"]
        else:
            dut.er_valid.value = 0
        dut.rf_ready.value = int(self.fail_ready)
        dut.rt_ready.value = int(self.mark_ready)
        dut.sa_ready.value = int(not self.stage_blocked)
        grant = self.next_grant()
        if grant is not None:
            dut.sg_valid.value = 1
            dut.sg_slot.value = grant["slot"]
            dut.sg_class.value = grant["sclass"]
            dut.sg_tag.value = grant["tag"]
        else:
            dut.sg_valid.value = 0

        ready = 0
        done_valid = 0
        done_op = 0
        done_ce = 0
        done_status = 0
        for ch in range(CHANNELS):
            if len(self.queue[ch]) < CHAN_QUEUE:
                ready |= 1 << ch
            current = self.queue[ch][0] if self.queue[ch] else None
            if current is not None and current["finish"] <= self.cycle:
                done_valid |= 1 << ch
                done_op |= current["op"] << (4 * ch)
                done_ce |= current["ce"] << (CE_W * ch)
                status = 0x40
                if current["op"] == CH_STATUS and (current["die"], self.last_array[current["die"]]) in self.fail_status:
                    status |= 1
                done_status |= status << (8 * ch)
        dut.cmd_ready.value = ready
        dut.done_valid.value = done_valid
        dut.done_op.value = done_op
        dut.done_ce.value = done_ce
        dut.done_status.value = done_status

        rb_n = 0
        for die in range(DIES):
            if self.busy_until[die] <= self.cycle:
                ch = die % CHANNELS
                ce = die // CHANNELS
                rb_n |= 1 << (ch * 8 + ce)
        for ch in range(CHANNELS):
            rb_n |= 0xF0 << (ch * 8)
        dut.rb_n.value = rb_n

    def next_grant(self):
        """Oldest grant that is due, in request order within each class. Classes in
        held_classes are taken but not answered, so other classes overtake them."""
        for grant in self.grants:
            if grant["cycle"] <= self.cycle and grant["sclass"] not in self.held_classes:
                return grant
        return None

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        if self.in_reset:
            return
        if self.init_cycle is None and int(dut.init_done.value):
            self.init_cycle = cycle
        if int(dut.rd_valid.value) and int(dut.rd_ready.value):
            request = self.reads.popleft()
            request["accepted"] = cycle
            self.read_accepted.append(request)
        if int(dut.rr_valid.value) and int(dut.rr_ready.value):
            request = self.recov_reads.popleft()
            request["accepted"] = cycle
            self.recov_accepted.append(request)
        if int(dut.job_valid.value) and int(dut.job_ready.value):
            job = self.jobs.popleft()
            job["accepted"] = cycle
            self.job_accepted.append(job)
        if int(dut.pgo_valid.value) and int(dut.pgo_ready.value):
            self.parity.popleft()
        if int(dut.er_valid.value) and int(dut.er_ready.value):
            self.erases.popleft()
        if int(dut.start_valid.value):
            self.starts.append((cycle, int(dut.start_job.value)))
        if int(dut.jd_valid.value):
            self.job_dones.append((cycle, int(dut.jd_job.value), int(dut.jd_pass.value)))
        if int(dut.ed_valid.value):
            self.erase_dones.append((cycle, int(dut.ed_die.value), int(dut.ed_block.value), int(dut.ed_pass.value)))
        if int(dut.sa_valid.value) and int(dut.sa_ready.value):
            slot = self.next_slot
            self.next_slot = (self.next_slot + 1) % 64
            sclass = int(dut.sa_class.value)
            self.stg_requests.append((cycle, sclass, int(dut.sa_owner.value), slot))
            self.grants.append({"cycle": cycle + GRANT_DELAY, "slot": slot, "sclass": sclass,
                                "tag": int(dut.sa_tag.value)})
        if int(dut.sg_valid.value) and int(dut.sg_ready.value):
            grant = self.next_grant()
            self.grants.remove(grant)
            self.grant_log.append((cycle, grant["slot"]))
        if int(dut.rf_valid.value) and int(dut.rf_ready.value):
            self.fails.append({"cycle": cycle, "rclass": int(dut.rf_rclass.value), "owner": int(dut.rf_owner.value),
                               "stg": int(dut.rf_stg.value), "cw": int(dut.rf_cw.value), "lpn": int(dut.rf_lpn.value),
                               "ppa": split_ppa(int(dut.rf_ppa.value)), "peer": int(dut.rf_peer.value)})
        if int(dut.rt_valid.value) and int(dut.rt_ready.value):
            self.marks.append((cycle, int(dut.rt_block.value), int(dut.rt_die.value)))
        for name in ("die_timeout", "prog_fail", "erase_fail"):
            if int(getattr(dut, name).value):
                self.events.append((cycle, name))

        done_valid = int(dut.done_valid.value)
        for ch in range(CHANNELS):
            if done_valid >> ch & 1:
                self.complete(ch, cycle)

        cmd_valid = int(dut.cmd_valid.value)
        cmd_ready = int(dut.cmd_ready.value)
        if cmd_valid & cmd_ready:
            ops = int(dut.cmd_op.value)
            ces = int(dut.cmd_ce.value)
            ppas = int(dut.cmd_ppa.value)
            multi = int(dut.cmd_multi_plane.value)
            cws = int(dut.cmd_cw.value)
            desc_ops = int(dut.cmd_desc_op.value)
            desc_stgs = int(dut.cmd_desc_stg.value)
            desc_owners = int(dut.cmd_desc_owner.value)
            desc_classes = int(dut.cmd_desc_rclass.value)
            feat_addrs = int(dut.cmd_feat_addr.value)
            desc_cws = int(dut.cmd_desc_cw.value)
            raw_only = int(dut.cmd_desc_raw_only.value)
            peers = int(dut.cmd_desc_peer.value)
            for ch in range(CHANNELS):
                if not (cmd_valid & cmd_ready) >> ch & 1:
                    continue
                op = field(ops, ch, 4)
                ce = field(ces, ch, CE_W)
                die = ce * CHANNELS + ch
                command = {
                    "cycle": cycle,
                    "ch": ch,
                    "ce": ce,
                    "die": die,
                    "op": op,
                    "ppa": split_ppa(field(ppas, ch, PPA_W)),
                    "multi_plane": multi >> ch & 1,
                    "suspend_erase": int(dut.cmd_suspend_erase.value) >> ch & 1,
                    "cache": int(dut.cmd_cache.value) >> ch & 1,
                    "cw": field(cws, ch, 7),
                    "desc_op": field(desc_ops, ch, OP_W),
                    "stg": field(desc_stgs, ch, STG_SLOT_W),
                    "owner": field(desc_owners, ch, OWNER_W),
                    "rclass": field(desc_classes, ch, 2),
                    "feat_addr": field(feat_addrs, ch, 8),
                    "desc_cw": field(desc_cws, ch, 2),
                    "raw_only": raw_only >> ch & 1,
                    "peer": peers >> ch & 1,
                    "start": None,
                    "finish": None,
                }
                self.log.append(command)
                self.queue[ch].append(command)
                if op == CH_DATA_OUT:
                    self.outs_per_die[die] += 1

        # Start the next queued command of each channel
        for ch in range(CHANNELS):
            if self.queue[ch] and self.queue[ch][0]["start"] is None:
                self.begin(self.queue[ch][0], cycle + 1)

    def begin(self, command, cycle):
        die = command["die"]
        command["start"] = cycle
        command["finish"] = cycle + BUS_CYCLES.get(command["op"], 4)
        if command["op"] == CH_PROG_CW and command["cw"] == 0:
            command["finish"] += self.encoder_wait
        command["die_busy"] = self.busy_until[die] > cycle
        if command["op"] == CH_DATA_OUT:
            page = (command["ppa"]["block"], command["ppa"]["page"])
            if self.register[die] != page:
                self.errors.append(f"die {die} data out of {page} with {self.register[die]} in the register")

    def complete(self, ch, cycle):
        command = self.queue[ch].popleft()
        die = command["die"]
        op = command["op"]
        busy = 0
        if op == CH_RESET:
            # A die that hangs on its reset stays hung until the test lets it go
            self.hang = {entry for entry in self.hang if entry[0] != die or entry[1] == CH_RESET}
            self.saved[die] = 0
            busy = T_RESET
        elif op == CH_READ and command["cache"]:
            busy = max(0, self.array_until[die] - cycle) + T_CACHE
            if self.pending[die] is not None:
                self.register[die] = self.pending[die]
            if command["cw"] & 1:
                self.pending[die] = None
                self.array_until[die] = 0
            else:
                block, page = self.register[die]
                self.pending[die] = (block, page + 1)
                self.array_until[die] = cycle + 2 + busy + T_READ
        elif op == CH_READ:
            busy = T_READ
            self.register[die] = (command["ppa"]["block"], command["ppa"]["page"])
            self.pending[die] = None
        elif op == CH_ERASE:
            busy = self.t_erase
            self.last_array[die] = op
        elif op == CH_PROG_CW and command["cw"] % 16 == 15:
            busy = self.t_prog if command["cw"] == 95 else T_CONFIRM
            self.last_array[die] = op
        elif op == CH_SUSPEND:
            self.saved[die] = max(0, self.busy_until[die] - cycle)
            busy = T_SUSPEND
        elif op == CH_RESUME:
            busy = self.saved[die]
            self.saved[die] = 0
        if busy:
            if (die, op) in self.hang:
                busy = HANG
            self.busy_until[die] = cycle + 2 + busy

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.drive()
            await ReadOnly()
            self.sample()
            self.cycle += 1

    async def reset(self, cycles=5):
        dut = self.dut
        self.in_reset = True
        dut.rst_n.value = 0
        for name in ("rd_valid", "rr_valid", "job_valid", "pgo_valid", "er_valid", "sg_valid", "cmd_ready",
                     "done_valid", "rf_ready", "rt_ready"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk, cycles)
        self.queue = [deque() for _ in range(CHANNELS)]
        self.grants.clear()
        self.init_cycle = None
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False

    async def drain(self):
        await self.wait_for(lambda: not any(self.queue), 5000, "channel queues to drain")

    async def wait_for(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise AssertionError(f"timed out after {limit} cycles waiting for {what}")
            await FallingEdge(self.dut.clk)


def check_ready_dies(bench):
    """Only resets and suspends may go to a busy die, and data out reads the page in the register.
    A dropped codeword never reaches the bus, so it may be taken for a busy die."""
    assert bench.errors == [], bench.errors[:4]
    for c in bench.log:
        if c["op"] not in (CH_RESET, CH_SUSPEND, CH_PROG_DROP) and c["start"] is not None:
            assert not c["die_busy"], f"{OP_NAMES[c['op']]} sent to busy die {c['die']} at cycle {c['cycle']}"


async def check_pool_idle(bench):
    """Every op and read group is back on its free list once the work is done."""
    await bench.drain()
    await ClockCycles(bench.dut.clk, 50)
    pool = bench.dut.u_dut.u_pool
    assert int(pool.u_free_ops.stored.value) == int(pool.u_free_ops.fresh.value), \
        "ops still held after all work finished"
    assert int(pool.u_free_groups.stored.value) == int(pool.u_free_groups.fresh.value), "read groups still held"


async def setup(dut, age_limit=4000, suspend=False, resume_window=0, budget=0):
    # Drop the completions that a test ended by a failure left on the port
    dut.done_valid.value = 0
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    dut.timeout_read.value = 5000
    dut.timeout_prog.value = 20000
    dut.timeout_erase.value = 20000
    dut.timeout_reset.value = 5000
    dut.age_limit.value = age_limit
    dut.suspend_enable.value = int(suspend)
    dut.resume_window.value = resume_window
    dut.suspend_budget.value = budget
    dut.t_wb.value = T_WB
    for name in ("rd_valid", "rr_valid", "rr_peer", "job_valid", "pgo_valid", "pgo_drop", "er_valid", "sg_valid",
                 "xor_folded"):
        getattr(dut, name).value = 0
    dut.start_ready.value = 1
    dut.jd_ready.value = 1
    dut.ed_ready.value = 1
    dut.sa_ready.value = 1
    Clock(dut.clk, 10, unit="ns").start()
    bench = Bench(dut)
    await bench.reset()
    cocotb.start_soon(bench.run())
    await bench.wait_for(lambda: bench.init_cycle is not None, 2000, "init_done")
    dut._log.info("init_done at cycle %d", bench.init_cycle)
    return bench


def check_program(bench, die, job, block, wordline):
    """Check the 96 codewords of one job on one die."""
    cws = [c for c in bench.commands(die, CH_PROG_CW) if c["ppa"]["block"] == block]
    cws = [c for c in cws if c["ppa"]["page"] // 3 == wordline]
    assert [c["cw"] for c in cws] == list(range(96)), f"job {job}: codeword order {[c['cw'] for c in cws]}"
    for c in cws:
        assert c["ppa"]["page"] == wordline * 3, f"job {job}: page {c['ppa']} at cw {c['cw']}"
        assert c["ppa"]["plane"] == (c["cw"] >> 4) & 1
        assert c["ppa"]["slot"] == (c["cw"] >> 2) & 3
        assert not c["die_busy"], f"job {job}: cw {c['cw']} sent while the die was busy"
    return cws


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_startup_resets(dut):
    """Every die is reset before any other command, also after a reset in mid-erase."""
    bench = await setup(dut)
    for die in range(DIES):
        first = bench.commands(die)[0]
        assert first["op"] == CH_RESET, f"die {die} first command {OP_NAMES[first['op']]}"
    last_reset = max(c["cycle"] for c in bench.commands(op=CH_RESET))
    assert bench.init_cycle >= last_reset + T_RESET, "init_done before the dies were ready"
    dut._log.info("all %d dies reset, init_done %d cycles after the last reset", DIES, bench.init_cycle - last_reset)

    # Erase die 0, then reset the block while the die is busy
    bench.erase(0, 3)
    await bench.wait_for(lambda: bench.commands(0, CH_ERASE), 500, "erase command")
    await ClockCycles(dut.clk, 100)
    assert bench.busy_until[0] > bench.cycle, "die 0 should still be erasing"
    dut._log.info("block reset in mid-erase at cycle %d", bench.cycle)
    mark = len(bench.log)
    await bench.reset(3)
    bench.read(0, 3, 0, 0, 0, owner=5)
    await bench.wait_for(lambda: bench.init_cycle is not None, 3000, "init_done after reset")
    assert bench.read_accepted == [] or bench.read_accepted[-1]["accepted"] >= bench.init_cycle
    after = bench.log[mark:]
    for die in range(DIES):
        first = [c for c in after if c["die"] == die][0]
        assert first["op"] == CH_RESET, f"die {die} first command after reset {OP_NAMES[first['op']]}"
    await bench.wait_for(lambda: bench.data_outs(0, since=bench.init_cycle), 3000, "data out after reset")
    dut._log.info("read after reset served at cycle %d", bench.data_outs(0)[-1]["cycle"])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reads_first(dut):
    """Queued reads go ahead of a queued program and erase on the same die."""
    bench = await setup(dut)
    die = 4
    bench.read(die, 1, 0, 0, 0, owner=1)
    await bench.wait_for(lambda: bench.commands(die, CH_READ), 200, "first read")
    bench.job(20, die, 2, 0)
    bench.erase(die, 9)
    for page in (3, 6):
        bench.read(die, 1, page, 0, 1, owner=page)
    await bench.wait_for(lambda: bench.erase_dones and bench.job_dones, 20000, "program and erase")
    reads = [c["cycle"] for c in bench.commands(die, CH_READ)]
    first_prog = bench.commands(die, CH_PROG_CW)[0]["cycle"]
    erase = bench.commands(die, CH_ERASE)[0]["cycle"]
    assert len(reads) == 3, f"expected 3 array reads, saw {len(reads)}"
    assert max(reads) < first_prog and max(reads) < erase, "a program or erase went ahead of a queued read"
    check_program(bench, die, 20, 2, 0)
    assert bench.job_dones[0][1:] == (20, 1)
    assert bench.erase_dones[0][1:] == (die, 9, 1)
    check_ready_dies(bench)
    dut._log.info("reads at %s, program from %d, erase at %d", reads, first_prog, erase)
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_multi_plane(dut):
    """Reads of one page on both planes share one array read, GC reads reserve first."""
    bench = await setup(dut)
    die = 2
    bench.read(die, 5, 0, 0, 0, owner=99)
    await bench.wait_for(lambda: bench.commands(die, CH_READ), 200, "first read")
    owners = []
    for plane in range(2):
        for slot in range(4):
            owner = 100 + plane * 4 + slot
            owners.append(owner)
            bench.read(die, 5, 7, plane, slot, owner=owner)
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 9, 8000, "nine data outs")
    await bench.drain()
    page_reads = [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 7]
    assert len(page_reads) == 1, f"{len(page_reads)} array reads for page 7"
    assert page_reads[0]["multi_plane"] == 1
    outs = [c for c in bench.data_outs(die) if c["ppa"]["page"] == 7]
    assert sorted(c["owner"] for c in outs) == owners
    for c in outs:
        assert (c["ppa"]["plane"] * 4 + c["ppa"]["slot"] + 100) == c["owner"]
    gaps = [b["start"] - a["finish"] for a, b in zip(outs, outs[1:])]
    dut._log.info("gaps between data outs of one die: %s", gaps)
    assert max(gaps) <= 1, "the next data out of a die should be queued before the last one ends"
    host = [r for r in bench.stg_requests if r[1] == SC_HOST_READ and r[2] in owners]
    assert len(host) == 8, "one host-read staging slot per slot moved"
    for c in outs:
        request = [r for r in host if r[2] == c["owner"]][0]
        assert request[0] > page_reads[0]["cycle"], "host slot reserved before the array read finished"
        assert c["stg"] == request[3]
    dut._log.info("page 7: one multi-plane read, %d data outs", len(outs))

    # GC reads of one page reserve their slots before the array read
    die = 6
    bench.read(die, 4, 3, 0, 0, owner=200)
    await bench.wait_for(lambda: bench.commands(die, CH_READ), 200, "read on die 6")
    for slot in range(4):
        bench.read(die, 8, 3, 0, slot, owner=300 + slot, rclass=RC_GC)
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 5, 8000, "GC data outs")
    gc_read = [c for c in bench.commands(die, CH_READ) if c["ppa"]["block"] == 8]
    assert len(gc_read) == 1 and gc_read[0]["multi_plane"] == 0
    gc_slots = [r for r in bench.stg_requests if r[1] == SC_GC]
    assert len(gc_slots) == 4
    assert max(r[0] for r in gc_slots) < gc_read[0]["cycle"], "GC slots must be reserved before the array read"
    gc_outs = [c for c in bench.data_outs(die) if c["ppa"]["block"] == 8]
    assert sorted(c["stg"] for c in gc_outs) == sorted(r[3] for r in gc_slots)
    assert all(c["rclass"] == RC_GC for c in gc_outs)
    check_ready_dies(bench)
    dut._log.info("GC page: 4 slots reserved ahead, one array read")
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_late_join(dut):
    """Host reads that arrive after their page read was sent join its group while it
    moves data, when their plane was read."""
    bench = await setup(dut)
    die = 3
    bench.read(die, 6, 9, 0, 0, owner=400)
    bench.read(die, 6, 9, 1, 0, owner=401)
    await bench.wait_for(lambda: bench.commands(die, CH_READ), 200, "page read")
    first = bench.commands(die, CH_READ)[0]
    assert first["multi_plane"] == 1, "both planes were queued before the page read"
    owners = [402, 403, 404]
    bench.read(die, 6, 9, 0, 1, owner=402)
    bench.read(die, 6, 9, 1, 2, owner=403)
    bench.read(die, 6, 9, 0, 3, owner=404)
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 5, 8000, "five data outs")
    await bench.drain()
    reads = [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 9]
    dut._log.info("page 9: %d page reads for five slots", len(reads))
    assert len(reads) == 1, f"{len(reads)} page reads, late reads should join the issued group"
    assert sorted(c["owner"] for c in bench.data_outs(die)) == [400, 401] + owners
    check_ready_dies(bench)

    # A late read of a plane that was not read opens its own group
    bench.read(die, 6, 12, 0, 0, owner=410)
    await bench.wait_for(lambda: [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 12], 200,
                         "single-plane read")
    bench.read(die, 6, 12, 1, 0, owner=411)
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 7, 8000, "plane 1 data out")
    reads = [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 12]
    assert len(reads) == 2 and [c["ppa"]["plane"] for c in reads] == [0, 1]
    check_ready_dies(bench)
    await check_pool_idle(bench)


async def late_join_trial(bench, die, block, page, group, late, delay, owner):
    """Queue the reads of group (plane and slot pairs) on one page behind a read of another
    block, send one more read of the page delay cycles after its page read, and return the
    page reads and timings."""
    since = bench.cycle
    bench.read(die, block + 1, page, 0, 0, owner=owner + 7)
    owners = []
    for plane, slot in group:
        bench.read(die, block, page, plane, slot, owner=owner + len(owners))
        owners.append(owner + len(owners))

    def page_reads():
        return [c for c in bench.commands(die, CH_READ, since)
                if c["ppa"]["page"] == page and c["ppa"]["block"] == block]

    await bench.wait_for(page_reads, 2000, f"page read of page {page}")
    start = page_reads()[0]["cycle"]
    late_owner = owner + len(owners)
    if late is not None:
        await bench.wait_for(lambda: bench.cycle >= start + delay, delay + 1, "the late read's cycle")
        bench.read(die, block, page, late[0], late[1], owner=late_owner)
        owners.append(late_owner)

    def outs():
        return [c for c in bench.data_outs(die, since) if c["owner"] in owners]

    await bench.wait_for(lambda: len(outs()) >= len(owners), 4000, f"data outs of page {page}")
    await bench.drain()
    assert sorted(c["owner"] for c in outs()) == owners, f"page {page}: owners served {[c['owner'] for c in outs()]}"
    for c in outs():
        assert c["ppa"]["page"] == page and c["ppa"]["block"] == block
        plane, slot = (late if c["owner"] == late_owner else group[c["owner"] - owner])
        assert (c["ppa"]["plane"], c["ppa"]["slot"]) == (plane, slot)
    sent = {(c["ppa"]["plane"], c["ppa"]["slot"]): c["cycle"] for c in outs() if c["owner"] != late_owner}
    accepted = None
    if late is not None:
        accepted = [r for r in bench.read_accepted if r["owner"] == late_owner][-1]["accepted"]
    check_ready_dies(bench)
    return {"reads": page_reads(), "start": start, "sent": sent, "accepted": accepted}


async def join_last_slot_sweep(dut, plane, die, block, stride=3):
    """Sweep late reads of one plane over the pops of the last slots of an issued group,
    with the other plane read as well or not at all, one trial every stride cycles."""
    other = 1 - plane
    bench = await setup(dut)
    both = [(plane, 0), (plane, 2), (other, 0)]
    one = [(plane, 0), (plane, 2)]
    bench.read(die, 1, 0, 0, 0, owner=700)
    await bench.wait_for(lambda: bench.data_outs(die), 1000, "first data out")
    await bench.drain()

    # Measure when the data outs of the group are sent
    base = await late_join_trial(bench, die, block, 100, both, None, 0, 710)
    assert len(base["reads"]) == 1
    sent = {key: cycle - base["start"] for key, cycle in base["sent"].items()}
    dut._log.info("plane %d: data outs %s cycles after the page read", plane, sent)

    # Sweep the late reads over the pop of slot 2 and the pop of the group's last op, which
    # follows as soon as the data out of slot 2 is sent
    page = 101
    owner = 720
    variants = (("slot 1", both, (plane, 1)), ("slot 3", both, (plane, 3)), ("other plane", one, (other, 0)))
    outcomes = {name: [] for name, _, _ in variants}
    for step in range(-27, 18, stride):
        for name, group, late in variants:
            trial = await late_join_trial(bench, die, block, page, group, late, sent[(plane, 2)] + step, owner)
            assert len(trial["reads"]) in (1, 2), f"page {page}: {len(trial['reads'])} page reads"
            joined = len(trial["reads"]) == 1
            if not joined:
                second = trial["reads"][1]
                assert second["ppa"]["plane"] == late[0] and second["multi_plane"] == 0
            outcomes[name].append((trial["accepted"] - trial["start"], joined))
            if trial["accepted"] >= max(trial["sent"].values()):
                assert not joined, f"{name}: joined after the last data out of its group"
            if name == "slot 1" and trial["accepted"] >= trial["sent"][(plane, 2)]:
                assert not joined, "slot 1 joined after the data out of slot 2"
            page += 1
            owner = 720 + (owner - 712) % 256
    for name, results in outcomes.items():
        dut._log.info("plane %d, %s: joined at %s, read again at %s", plane, name,
                      [t for t, j in results if j], [t for t, j in results if not j])
    assert not any(j for _, j in outcomes["other plane"]), "a read of a plane that was not read joined"
    for name in ("slot 3", "slot 1"):
        joined = [t for t, j in outcomes[name] if j]
        again = [t for t, j in outcomes[name] if not j]
        assert joined and again, f"{name}: the sweep did not cross the end of the join window"
        assert max(joined) < min(again), f"{name}: joins after a refused read"
    assert max(t for t, j in outcomes["slot 1"] if j) < max(t for t, j in outcomes["slot 3"] if j), \
        "slot 1 should stop joining once slot 2 is popped, and slot 3 only when the group closes"
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_join_last_slot(dut):
    """Host reads that land in the cycles around the pops of an issued group's last slots
    join it only while the group is open and their slot is still ahead of the data out of
    their plane, and a read of the plane that was not read never joins. Every read is
    served once from its page."""
    await join_last_slot_sweep(dut, 0, 1, 9, stride=6)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_join_last_slot_other_plane(dut):
    """The same sweep on plane 1, whose data outs come first, with plane 0 read last or
    not at all."""
    await join_last_slot_sweep(dut, 1, 2, 10, stride=6)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_join_last_slot_long(dut):
    """The plane 0 sweep with a trial every third cycle."""
    await join_last_slot_sweep(dut, 0, 1, 9)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_join_last_slot_other_plane_long(dut):
    """The plane 1 sweep with a trial every third cycle."""
    await join_last_slot_sweep(dut, 1, 2, 10)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_recovery_settings(dut):
    """Recovery reads of one page never join, so each offset step and strobe reaches the die
    with its own setting, and a host read of that page opens a group of its own."""
    bench = await setup(dut)
    die = 7
    bench.read(die, 3, 50, 0, 0, owner=600)
    await bench.wait_for(lambda: bench.commands(die, CH_READ), 200, "host read")

    # Queue a sweep, a repeated step and two strobes of one codeword at once
    settings = list(range(16)) + [5, None, 13, 14]
    for index, offset in enumerate(settings):
        bench.recov_read(die, 3, 51, 1, 2, index % 4, owner=index % 4, stg=20 + index % 8, offset=offset)
    bench.read(die, 3, 51, 1, 2, owner=601)
    bench.read(die, 3, 51, 1, 3, owner=602)
    await bench.wait_for(lambda: len(bench.data_outs(die)) == len(settings) + 3, 30000, "every data out")
    await bench.drain()
    reads = [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 51]
    features = [c["feat_addr"] for c in reads]
    dut._log.info("page 51: %d page reads, feature bytes %s", len(reads), [hex(f) for f in features])
    expected = [0 if offset is None else 0x80 | offset for offset in settings]
    assert features[:len(settings)] == expected, "each recovery read must reach the die with its own setting"
    assert len(reads) == len(settings) + 1 and features[-1] == 0, "the host reads share one default read"
    recov_outs = [c for c in bench.data_outs(die) if c["rclass"] == RC_RECOV]
    assert [c["desc_cw"] for c in recov_outs] == [index % 4 for index in range(len(settings))]
    host = [c for c in bench.data_outs(die) if c["rclass"] == RC_HOST and c["ppa"]["page"] == 51]
    assert sorted(c["owner"] for c in host) == [601, 602]
    check_ready_dies(bench)
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_recovery_read(dut):
    """A recovery read waits with the host reads of its die, reads its page with its
    offset, reserves no staging slot and moves one codeword with its descriptor."""
    bench = await setup(dut)
    die = 5
    bench.read(die, 2, 30, 0, 0, owner=500)
    await bench.wait_for(lambda: bench.commands(die, CH_READ), 200, "host read")
    bench.recov_read(die, 2, 31, 1, 2, 3, owner=3, stg=41, offset=6, raw_only=1)
    bench.read(die, 2, 30, 1, 1, owner=501)
    bench.recov_read(die, 2, 31, 1, 2, 1, owner=2, stg=42, peer=1)
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 4, 8000, "four data outs")
    await bench.drain()
    recov_reads = [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 31]
    recov_outs = [c for c in bench.data_outs(die) if c["rclass"] == RC_RECOV]
    dut._log.info("recovery: %d page reads, feature bytes %s, data outs %s", len(recov_reads),
                  [hex(c["feat_addr"]) for c in recov_reads], [(c["owner"], c["stg"], c["desc_cw"]) for c in recov_outs])
    assert len(recov_reads) == 2, "each recovery read reads its page"
    assert [c["feat_addr"] for c in recov_reads] == [0x80 | 6, 0], "offset step 6, then no offset"
    assert all(c["multi_plane"] == 0 and c["ppa"]["plane"] == 1 for c in recov_reads)
    assert [(c["owner"], c["stg"], c["desc_cw"], c["raw_only"], c["peer"]) for c in recov_outs] == [
        (3, 41, 3, 1, 0), (2, 42, 1, 0, 1)]
    assert all(c["ppa"]["slot"] == 2 for c in recov_outs)
    assert not [r for r in bench.stg_requests if r[1] == 3], "a recovery read reserved a staging slot"
    host = [c for c in bench.data_outs(die) if c["rclass"] == 0]
    assert sorted(c["owner"] for c in host) == [500, 501]
    check_ready_dies(bench)
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_age_rule(dut):
    """A program behind a steady read stream on its die starts within the age limit plus one read."""
    age_limit = 3000
    bench = await setup(dut, age_limit=age_limit)
    die = 0
    page = [0]

    def feed():
        if page[0] - bench.outs_per_die[die] < 3:
            bench.read(die, 6, page[0] % 2000, 0, 0, owner=page[0] % 1000)
            page[0] += 1

    async def stream(stop):
        while not stop():
            feed()
            await FallingEdge(dut.clk)

    stopped = [False]
    cocotb.start_soon(stream(lambda: stopped[0]))
    await ClockCycles(dut.clk, 2000)
    bench.job(30, die, 7, 0)
    bench.job(31, die, 7, 1)
    await bench.wait_for(lambda: len(bench.job_accepted) == 2, 100, "job intake")
    arrival = bench.job_accepted[0]["accepted"]
    dut._log.info("program queued at cycle %d behind a steady read stream", arrival)
    await bench.wait_for(lambda: bench.starts, age_limit + 4 * READ_SERVICE, "program start")
    started = bench.starts[0][0]
    wait = started - arrival
    backlog = page[0] - bench.outs_per_die[die]
    dut._log.info("program started after %d cycles (limit %d + one read %d), %d reads still queued",
                  wait, age_limit, READ_SERVICE, backlog)
    assert wait >= age_limit, "the program went ahead of queued reads before it aged"
    assert wait <= age_limit + READ_SERVICE, f"program waited {wait} cycles"
    assert backlog > 0, "the read stream ran dry, so the test proves nothing"

    # The second program has aged in the queue behind the first, so it follows at once
    await bench.wait_for(lambda: len(bench.starts) == 2, 20000, "second program start")
    first_done = bench.job_dones[0][0]
    gap = bench.starts[1][0] - first_done
    dut._log.info("second program started %d cycles after the first finished", gap)
    assert bench.starts[1][1] == 31 and gap <= READ_SERVICE

    # An erase behind the same stream ages the same way
    await bench.wait_for(lambda: len(bench.job_dones) == 2, 20000, "program done")
    bench.erase(die, 11)
    await ClockCycles(dut.clk, 2)
    erase_arrival = bench.cycle
    await bench.wait_for(lambda: bench.commands(die, CH_ERASE), age_limit + 4 * READ_SERVICE, "erase")
    wait = bench.commands(die, CH_ERASE)[0]["cycle"] - erase_arrival
    dut._log.info("erase issued after %d cycles", wait)
    assert age_limit <= wait <= age_limit + READ_SERVICE, f"erase waited {wait} cycles"
    stopped[0] = True


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_parity_placeholder(dut):
    """A parity job that is not ready holds back later jobs of its die until parity_go. Once
    it has failed its program, the job behind it on the same block is started but not
    programmed: its codewords are discarded and it is reported failed."""
    bench = await setup(dut)
    die = 1
    bench.job(10, die, 4, 0, ready=0, kind=1)
    bench.job(11, die, 4, 1, ready=1)
    bench.job(12, 3, 4, 0, ready=1)
    await ClockCycles(dut.clk, 3000)
    started = [job for _, job in bench.starts]
    assert 10 not in started and 11 not in started, f"started {started} before parity_go"
    assert 12 in started, "a job on another die must not be held"
    dut._log.info("jobs 10 and 11 held, job 12 on die 3 ran")
    bench.fail_status.add((die, CH_PROG_CW))
    bench.parity_go(10)
    await bench.wait_for(lambda: len(bench.job_dones) == 3, 30000, "all jobs done")
    order = [job for _, job in bench.starts]
    assert order.index(10) < order.index(11)
    check_program(bench, die, 10, 4, 0)
    programmed = [c for c in bench.commands(die, CH_PROG_CW) if c["ppa"]["page"] // 3 == 1]
    discarded = bench.commands(die, CH_PROG_DROP)
    dut._log.info("job 11: %d codewords programmed, %d discarded", len(programmed), len(discarded))
    assert programmed == [], "job 11 was programmed on the block its die failed"
    assert [c["cw"] for c in discarded] == list(range(96)), "job 11 did not discard its 96 codewords"
    passes = {job: ok for _, job, ok in bench.job_dones}
    assert passes == {10: 0, 11: 0, 12: 1}, f"job results {passes}"
    fails = [e for e in bench.events if e[1] == "prog_fail"]
    assert len(fails) == 1, f"prog_fail pulses {fails}"
    check_ready_dies(bench)
    dut._log.info("start order %s, results %s", order, passes)
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_parity_drop(dut):
    """A parity job released with its drop flag is reported done with pass = 1 and never
    programmed, the job behind it on its die follows, and a later release of the same
    job id without the flag is programmed."""
    bench = await setup(dut)
    die = 1
    bench.job(10, die, 4, 0, ready=0, kind=1)
    bench.job(11, die, 4, 1, ready=1)
    await ClockCycles(dut.clk, 500)
    assert bench.starts == [], f"started {bench.starts} before parity_go"
    bench.parity_go(10, drop=1)
    await bench.wait_for(lambda: len(bench.job_dones) == 2, 30000, "dropped parity job and the next job")
    passes = {job: ok for _, job, ok in bench.job_dones}
    assert passes == {10: 1, 11: 1}, f"job results {passes}"
    assert [job for _, job in bench.starts] == [11], f"starts {bench.starts}"
    assert bench.job_dones[0][1] == 10, "the dropped job must be reported before the job behind it"
    dropped = [c for c in bench.commands(die, CH_PROG_CW) if c["ppa"]["page"] // 3 == 0]
    assert dropped == [], f"{len(dropped)} codewords of the dropped parity job sent"
    assert bench.commands(die, CH_PROG_DROP) == [], "a dropped parity job must not take encoder codewords"
    check_program(bench, die, 11, 4, 1)
    dut._log.info("parity job 10 dropped and reported at cycle %d, job 11 programmed", bench.job_dones[0][0])

    # Reuse the job id for a parity job that is programmed
    bench.job(10, die, 4, 2, ready=0, kind=1)
    await ClockCycles(dut.clk, 200)
    bench.parity_go(10)
    await bench.wait_for(lambda: len(bench.job_dones) == 3, 30000, "second parity job")
    assert bench.job_dones[2][1:] == (10, 1)
    assert bench.starts[-1][1] == 10
    check_program(bench, die, 10, 4, 2)
    check_ready_dies(bench)
    dut._log.info("job id 10 released again without drop and programmed")
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_xor_out_after_fold(dut):
    """An XOR-out job is reported done only after the encoder reports its pass folded into
    the accumulator, a data in of the same channel goes on meanwhile, and the next XOR-out
    job of the channel waits for the report."""
    bench = await setup(dut)
    die = 1
    other = die + CHANNELS
    channel = die % CHANNELS

    # Start the pass, then a program of another die of the channel
    bench.job(20, die, 4, 0, kind=2)
    await bench.wait_for(lambda: any(job == 20 for _, job in bench.starts), 2000, "start of the XOR-out job")
    started = next(cycle for cycle, job in bench.starts if job == 20)
    dut._log.info("XOR-out job 20 started at cycle %d", started)
    bench.job(21, other, 4, 0)
    bench.job(22, die, 4, 1, kind=2)
    await bench.wait_for(lambda: any(job == 21 for _, job in bench.starts), 3000, "data in during the pass")
    await ClockCycles(dut.clk, 400)
    early = [done for done in bench.job_dones if done[1] == 20]
    assert early == [], f"XOR-out job reported {early} before its pass was folded"
    assert not any(job == 22 for _, job in bench.starts), "second XOR-out job started during the pass"

    # Report the fold
    await FallingEdge(dut.clk)
    dut.xor_folded.value = 1 << channel
    folded = bench.cycle
    await FallingEdge(dut.clk)
    dut.xor_folded.value = 0
    await bench.wait_for(lambda: any(done[1] == 20 for done in bench.job_dones), 50, "XOR-out job done")
    done = next(done for done in bench.job_dones if done[1] == 20)
    assert done[2] == 1, "XOR-out job must pass"
    dut._log.info("fold reported at cycle %d, job 20 done at cycle %d", folded, done[0])

    # The next pass of the channel follows
    await bench.wait_for(lambda: any(job == 22 for _, job in bench.starts), 2000, "second XOR-out job")
    await FallingEdge(dut.clk)
    dut.xor_folded.value = 1 << channel
    await FallingEdge(dut.clk)
    dut.xor_folded.value = 0
    await bench.wait_for(lambda: len(bench.job_dones) == 3, 30000, "second pass and the program")
    passes = {job: ok for _, job, ok in bench.job_dones}
    assert passes == {20: 1, 21: 1, 22: 1}, f"job results {passes}"
    check_program(bench, other, 21, 4, 0)
    assert bench.commands(die) == [c for c in bench.commands(die) if c["op"] == CH_RESET], \
        "an XOR-out job sent a command to its die"
    check_ready_dies(bench)
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_read_timeout_marks(dut):
    """Every codeword of a timed-out read gives the allocator its block and die, in step
    with the descriptors to recovery, and a held mark port holds the fail stream
    without losing a codeword."""
    bench = await setup(dut)
    dut.timeout_read.value = 1000
    bench.mark_ready = False
    bench.hang.add((5, CH_READ))
    bench.read(5, 2, 9, 1, 2, owner=77)
    bench.hang.add((2, CH_READ))
    bench.read(2, 6, 3, 0, 0, owner=90, rclass=RC_GC)
    await bench.wait_for(lambda: len([e for e in bench.events if e[1] == "die_timeout"]) == 2, 4000,
                         "read timeouts")
    await ClockCycles(dut.clk, 300)
    held = len(bench.fails)
    dut._log.info("mark port held: %d descriptors passed to recovery", held)
    assert held <= 2, f"{held} descriptors passed while the mark port was held"
    assert bench.marks == []
    bench.mark_ready = True
    await bench.wait_for(lambda: len(bench.fails) == 8 and len(bench.marks) == 8, 500, "descriptors and marks")
    await ClockCycles(dut.clk, 50)
    assert len(bench.fails) == 8 and len(bench.marks) == 8
    expected = sorted((f["ppa"]["block"], f["ppa"]["die"]) for f in bench.fails)
    assert sorted((block, die) for _, block, die in bench.marks) == expected
    assert sorted(set(expected)) == [(2, 5), (6, 2)], expected
    dut._log.info("8 codewords failed, 8 marks %s", sorted(set(expected)))

    # A recovery read that times out marks its die as well
    bench.hang.add((7, CH_READ))
    bench.recov_read(7, 11, 5, 1, 3, 2, owner=3, stg=17)
    await bench.wait_for(lambda: len(bench.marks) == 9, 4000, "mark of the recovery read")
    assert bench.marks[-1][1:] == (11, 7), bench.marks[-1]
    assert bench.fails[-1]["rclass"] == RC_RECOV
    dut._log.info("recovery read on die 7 marked block 11")
    await check_pool_idle(bench)
    check_ready_dies(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_die_timeout(dut):
    """A die busy past its timeout is reset and its operation fails."""
    bench = await setup(dut)
    dut.timeout_erase.value = 3000
    dut.timeout_read.value = 1000
    bench.hang.add((3, CH_ERASE))
    bench.erase(3, 12)
    await bench.wait_for(lambda: bench.erase_dones, 6000, "erase result")
    assert bench.erase_dones[0][1:] == (3, 12, 0)
    erase = bench.commands(3, CH_ERASE)[0]["cycle"]
    resets = [c for c in bench.commands(3, CH_RESET) if c["cycle"] > erase]
    assert len(resets) == 1, "die 3 must be reset after its timeout"
    assert any(e[1] == "die_timeout" for e in bench.events)
    dut._log.info("erase on die 3 timed out, reset at cycle %d", resets[0]["cycle"])

    # A read that times out moves no data, and the die serves the next read
    bench.hang.add((5, CH_READ))
    bench.read(5, 2, 9, 1, 2, owner=77)
    await bench.wait_for(lambda: len([e for e in bench.events if e[1] == "die_timeout"]) == 2, 4000, "read timeout")
    await bench.wait_for(lambda: len([c for c in bench.commands(5, CH_RESET) if c["cycle"] > erase]) == 1, 500,
                         "reset of die 5")
    await bench.wait_for(lambda: len(bench.fails) == 4, 500, "failure descriptors of the host read")
    assert bench.data_outs(5) == [], "a failed read must not move data"
    host_slots = [r[3] for r in bench.stg_requests if r[1] == SC_HOST_READ and r[2] == 77]
    assert len(host_slots) == 1, f"staging requests for the failed host read: {host_slots}"
    fails = [(f["rclass"], f["owner"], f["stg"], f["cw"], f["lpn"]) for f in bench.fails]
    assert fails == [(RC_HOST, 77, host_slots[0], cw, 77) for cw in range(4)], fails
    assert all(f["ppa"] == split_ppa(make_ppa(2, 9, 1, 2, 5)) for f in bench.fails)
    dut._log.info("host read on die 5 failed: 4 codewords to recovery with staging slot %d", host_slots[0])

    bench.read(5, 2, 10, 0, 0, owner=78)
    await bench.wait_for(lambda: bench.data_outs(5), 3000, "next read on die 5")
    assert bench.data_outs(5)[0]["owner"] == 78
    dut._log.info("read timeout on die 5 handled, next read served")

    # GC reads keep the slots they reserved, a recovery read its own slot
    bench.hang.add((1, CH_READ))
    bench.read(1, 3, 4, 0, 0, owner=80, rclass=RC_GC)
    bench.read(1, 3, 4, 0, 1, owner=81, rclass=RC_GC)
    await bench.wait_for(lambda: len(bench.fails) == 12, 4000, "failure descriptors of the GC reads")
    gc_slots = [r[3] for r in bench.stg_requests if r[1] == SC_GC]
    gc_fails = bench.fails[4:]
    assert sorted({f["stg"] for f in gc_fails}) == sorted(gc_slots), "GC codewords must name their reserved slots"
    assert [f["cw"] for f in gc_fails] == [0, 1, 2, 3] * 2 and {f["rclass"] for f in gc_fails} == {RC_GC}
    assert bench.data_outs(1) == []

    bench.hang.add((1, CH_READ))
    stg_before = len(bench.stg_requests)
    bench.recov_read(1, 3, 5, 1, 3, 2, owner=3, stg=17, peer=1)
    await bench.wait_for(lambda: len(bench.fails) == 13, 4000, "failure descriptor of the recovery read")
    last = bench.fails[-1]
    assert (last["rclass"], last["owner"], last["stg"], last["cw"], last["peer"]) == (RC_RECOV, 3, 17, 2, 1), last
    assert len(bench.stg_requests) == stg_before, "a failed recovery read reserved a staging slot"
    dut._log.info("GC and recovery reads that timed out sent %d codewords to recovery", len(bench.fails) - 4)
    await check_pool_idle(bench)
    check_ready_dies(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_program_timeout(dut):
    """A program that times out after a page confirm drops its remaining codewords,
    reports a failure, and the channel's next data in follows."""
    bench = await setup(dut)
    dut.timeout_prog.value = 2000
    die = 2
    other = die + CHANNELS
    bench.hang.add((die, CH_PROG_CW))
    bench.job(30, die, 4, 1)
    await bench.wait_for(lambda: bench.job_dones, 20000, "failed program result")
    assert bench.job_dones[0][1:] == (30, 0), f"job result {bench.job_dones[0]}"
    reset = [c for c in bench.commands(die, CH_RESET) if c["cycle"] > bench.init_cycle]
    assert len(reset) == 1, "the die must be reset after its timeout"
    sent = [c["cw"] for c in bench.commands(die, CH_PROG_CW)]
    drops = [c["cw"] for c in bench.commands(die, CH_PROG_DROP)]
    assert sent == list(range(16)), f"codewords sent {sent}"
    assert drops == list(range(16, 96)), f"codewords dropped {drops[:4]}..{drops[-4:]}"
    assert all(c["cycle"] > reset[0]["cycle"] for c in bench.commands(die, CH_PROG_DROP))
    assert any(e[1] == "die_timeout" for e in bench.events)
    dut._log.info("program on die %d timed out after 16 codewords, %d dropped", die, len(drops))

    bench.job(31, other, 4, 1)
    await bench.wait_for(lambda: len(bench.job_dones) == 2, 20000, "next program on the channel")
    assert bench.job_dones[1][1:] == (31, 1)
    check_program(bench, other, 31, 4, 1)
    await check_pool_idle(bench)
    check_ready_dies(bench)


async def released_reset(bench, die, limit):
    """Wait for a reset of the die that ends after its hang was released."""
    released = bench.cycle
    await bench.wait_for(lambda: [c for c in bench.commands(die, CH_RESET) if (c["finish"] or 0) > released], limit,
                         f"reset of die {die} after release")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reset_timeout(dut):
    """A die whose reset times out is reset again with a timeout event each time, gets
    no other command, and fails the operations queued on it until a reset completes.
    The start-up reset takes the same path."""
    bench = await setup(dut)
    timeout_reset = 1500
    dut.timeout_read.value = 1000
    dut.timeout_reset.value = timeout_reset
    die = 5
    other = 7

    # Let a read time out on a die whose resets hang as well
    bench.hang.add((die, CH_READ))
    bench.hang.add((die, CH_RESET))
    bench.read(die, 2, 9, 1, 2, owner=77)
    await bench.wait_for(lambda: bench.commands(die, CH_READ), 500, "page read")
    read_cycle = bench.commands(die, CH_READ)[0]["cycle"]
    await bench.wait_for(lambda: len(bench.commands(die, CH_RESET, since=read_cycle)) == 3, 3 * timeout_reset + 2000,
                         "third reset of the hung die")
    await ClockCycles(dut.clk, 20)
    resets = [c["cycle"] for c in bench.commands(die, CH_RESET, since=read_cycle)]
    gaps = [later - earlier for earlier, later in zip(resets, resets[1:])]
    dut._log.info("resets of die %d at cycles %s, gaps %s", die, resets, gaps)
    assert all(timeout_reset < gap < timeout_reset + 200 for gap in gaps), gaps
    timeouts = [e[0] for e in bench.events if e[1] == "die_timeout" and e[0] > read_cycle]
    assert len(timeouts) == len(resets), f"{len(timeouts)} timeout events for {len(resets)} resets"
    assert [f["owner"] for f in bench.fails] == [77] * 4, "the timed-out read must go to recovery"

    # Queue one operation of each kind on the hung die, and a read on another die
    fails_before = len(bench.fails)
    queued = bench.cycle
    bench.recov_read(die, 3, 5, 1, 3, 2, owner=3, stg=17)
    bench.read(die, 2, 10, 0, 0, owner=78)
    bench.read(die, 6, 3, 0, 0, owner=80, rclass=RC_GC)
    bench.job(30, die, 4, 1)
    bench.erase(die, 12)
    bench.read(other, 2, 4, 0, 0, owner=85)
    await bench.wait_for(lambda: len(bench.fails) == fails_before + 9 and bench.job_dones and bench.erase_dones,
                         timeout_reset + 3000, "failures of the queued operations")
    failed = bench.fails[fails_before:]
    assert sorted((f["rclass"], f["owner"]) for f in failed) == sorted(
        [(RC_RECOV, 3)] + [(RC_HOST, 78)] * 4 + [(RC_GC, 80)] * 4), failed
    assert bench.job_dones[0][1:] == (30, 0), f"job result {bench.job_dones[0]}"
    assert bench.erase_dones[0][1:] == (die, 12, 0), f"erase result {bench.erase_dones[0]}"
    drops = [c["cw"] for c in bench.commands(die, CH_PROG_DROP)]
    assert drops == list(range(96)), f"codewords dropped {drops[:4]}..{drops[-4:]}"
    stray = [OP_NAMES[c["op"]] for c in bench.commands(die, since=read_cycle + 1) if c["op"] not in (CH_RESET,
                                                                                                      CH_PROG_DROP)]
    assert stray == [], f"commands sent to the hung die: {stray}"
    await bench.wait_for(lambda: bench.data_outs(other), 1000, "read on another die")
    dut._log.info("queued operations failed %d cycles after they were queued, die %d served its read",
                  max(f["cycle"] for f in failed) - queued, other)

    # Let the die go, and it serves reads again after its next reset
    bench.hang.discard((die, CH_RESET))
    await released_reset(bench, die, 2 * timeout_reset)
    await ClockCycles(dut.clk, T_RESET + 50)
    events_before = len(bench.events)
    bench.read(die, 2, 11, 0, 0, owner=79)
    await bench.wait_for(lambda: bench.data_outs(die), 3000, "read after the reset completed")
    assert bench.data_outs(die)[0]["owner"] == 79
    assert len(bench.events) == events_before, "timeout events after the die recovered"
    dut._log.info("die %d recovered and served a read", die)

    # The start-up reset of a die that hangs repeats in the same way
    dead = 6
    bench.hang.add((dead, CH_RESET))
    mark = len(bench.log)
    await bench.reset(3)
    await bench.wait_for(lambda: bench.init_cycle is not None, 2 * timeout_reset, "init_done")
    bench.read(dead, 1, 2, 0, 0, owner=90)
    await bench.wait_for(lambda: [f for f in bench.fails if f["owner"] == 90], 2000, "failure of the read")
    await bench.wait_for(lambda: len([c for c in bench.log[mark:] if c["die"] == dead]) >= 3, 3 * timeout_reset,
                         "repeated start-up resets")
    await ClockCycles(dut.clk, 20)
    after = [c for c in bench.log[mark:] if c["die"] == dead]
    assert {c["op"] for c in after} == {CH_RESET}, [OP_NAMES[c["op"]] for c in after]
    timeouts = [e for e in bench.events if e[1] == "die_timeout" and e[0] > after[0]["cycle"]]
    assert len(timeouts) == len(after) - 1, f"{len(timeouts)} timeout events for {len(after)} start-up resets"
    bench.hang.discard((dead, CH_RESET))
    await released_reset(bench, dead, 2 * timeout_reset)
    await ClockCycles(dut.clk, T_RESET + 50)
    bench.read(dead, 1, 3, 0, 0, owner=91)
    await bench.wait_for(lambda: bench.data_outs(dead), 3000, "read after the start-up reset completed")
    dut._log.info("die %d hung in its start-up reset, failed its read and served reads after release", dead)
    await check_pool_idle(bench)
    check_ready_dies(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_displacement(dut):
    """A recovery read displaces a host page that waits for its staging slot, and the
    host read repeats its page read once the slot is granted."""
    bench = await setup(dut)
    die = 7
    other = 1
    bench.stage_blocked = True
    bench.read(other, 2, 3, 0, 0, owner=300)
    bench.read(die, 2, 6, 0, 0, owner=301)
    bench.read(die, 2, 6, 0, 1, owner=302)
    await bench.wait_for(lambda: len(bench.commands(die, CH_READ)) == 1 and len(bench.commands(other, CH_READ)) == 1,
                         500, "host page reads")
    await ClockCycles(dut.clk, T_READ + 100)
    assert bench.data_outs() == [], "no host data out may start without a staging slot"
    bench.recov_read(die, 2, 9, 1, 0, 2, owner=1, stg=33)
    await bench.wait_for(lambda: bench.data_outs(die), 2000, "recovery data out while staging is held")
    first = bench.data_outs(die)[0]
    assert (first["rclass"], first["owner"], first["stg"], first["desc_cw"]) == (RC_RECOV, 1, 33, 2)
    dut._log.info("recovery data out on die %d at cycle %d with staging held", die, first["cycle"])

    bench.stage_blocked = False
    await bench.wait_for(lambda: len(bench.data_outs()) == 4, 4000, "host data outs")
    await bench.drain()
    page_reads = [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 6]
    assert len(page_reads) == 2, f"the displaced page was read {len(page_reads)} times"
    host = [c for c in bench.data_outs(die) if c["rclass"] == RC_HOST]
    assert sorted(c["owner"] for c in host) == [301, 302]
    assert all(c["cycle"] > page_reads[1]["cycle"] for c in host)
    granted = {owner: slot for _, sclass, owner, slot in bench.stg_requests if sclass == SC_HOST_READ}
    assert all(c["stg"] == granted[c["owner"]] for c in host), "a host data out used another read's slot"
    assert len(bench.stg_requests) == len(bench.grant_log) == 3
    dut._log.info("host page read again at cycle %d, data outs %s", page_reads[1]["cycle"],
                  [(c["owner"], c["stg"]) for c in host])
    check_ready_dies(bench)
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_displacement_chain(dut):
    """A host page that waits for its staging slot in a cache-read chain gives way
    to a recovery read. The chain ends with 3Fh, and both pages are read again."""
    bench = await setup(dut)
    die = 5
    bench.stage_blocked = True
    bench.read(die, 4, 6, 0, 0, owner=401)
    bench.read(die, 4, 7, 0, 0, owner=402)
    await bench.wait_for(lambda: [c for c in bench.commands(die, CH_READ) if c["cache"]], 2000, "cache read of page 7")
    await ClockCycles(dut.clk, T_READ + 100)
    assert bench.data_outs() == [], "no host data out may start without a staging slot"

    # Displace the chain
    bench.recov_read(die, 4, 9, 1, 0, 2, owner=1, stg=33)
    await bench.wait_for(lambda: bench.data_outs(die), 3000, "recovery data out while staging is held")
    first = bench.data_outs(die)[0]
    assert (first["rclass"], first["owner"], first["stg"], first["desc_cw"]) == (RC_RECOV, 1, 33, 2)
    reads = bench.commands(die, CH_READ)
    cache = [c for c in reads if c["cache"]]
    assert [c["cw"] & 1 for c in cache] == [0, 1], f"chain not ended with 3Fh: {cache}"
    recovery = [c for c in reads if c["ppa"]["page"] == 9]
    assert len(recovery) == 1 and recovery[0]["cycle"] > cache[1]["cycle"]
    dut._log.info("chain ended at cycle %d, recovery data out at cycle %d", cache[1]["cycle"], first["cycle"])

    # Read both pages again, page 7 by a plain read or a chain from page 6
    bench.stage_blocked = False
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 3, 4000, "host data outs")
    await bench.drain()
    again = [c for c in bench.commands(die, CH_READ) if c["cycle"] > recovery[0]["cycle"]]
    pages = [(c["ppa"]["page"], c["cache"]) for c in again]
    plain_again = [page for page, cache in pages if not cache]
    assert len(again) >= 2 and pages[0] == (6, 0) and plain_again in ([6], [6, 7]), \
        f"page reads after recovery {pages}"
    host = [c for c in bench.data_outs(die) if c["rclass"] == RC_HOST]
    assert [c["owner"] for c in host] == [401, 402]
    assert host[0]["cycle"] > again[0]["cycle"] and host[1]["cycle"] > again[1]["cycle"]
    dut._log.info("pages read again at cycles %d and %d", again[0]["cycle"], again[1]["cycle"])
    check_ready_dies(bench)
    await check_pool_idle(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rush_data_in(dut):
    """A read waiting on a die in program data in keeps its codewords back to back."""
    bench = await setup(dut)
    die = 1
    others = [3, 5, 7]
    count = [0]

    async def stream(stop):
        while not stop():
            for other in others:
                if count[0] - sum(bench.outs_per_die[o] for o in others) < 6:
                    bench.read(other, 2, count[0] % 2000, 0, count[0] % 4, owner=count[0] % 1000)
                    count[0] += 1
            await FallingEdge(dut.clk)

    stopped = [False]
    cocotb.start_soon(stream(lambda: stopped[0]))
    await ClockCycles(dut.clk, 500)
    bench.job(50, die, 6, 2)
    await bench.wait_for(lambda: len(bench.commands(die, CH_PROG_CW)) >= 24, 20000, "first codewords")
    mark = bench.cycle
    bench.read(die, 9, 1, 0, 0, owner=900)
    await bench.wait_for(lambda: any(c["cw"] == 95 for c in bench.commands(die, CH_PROG_CW)), 20000, "last codeword")
    last = [c for c in bench.commands(die, CH_PROG_CW) if c["cw"] == 95][0]["cycle"]
    stopped[0] = True
    before = [c for c in bench.commands(op=CH_DATA_OUT) if c["ch"] == 1 and c["cycle"] < mark and c["die"] != die]
    between = [c for c in bench.commands(op=CH_DATA_OUT) if c["ch"] == 1 and mark + 10 < c["cycle"] < last]
    first = bench.commands(die, CH_PROG_CW)[0]["cycle"]
    interleaved = [c for c in before if c["cycle"] > first]
    dut._log.info("%d data outs of other dies during data in before the read, %d after", len(interleaved), len(between))
    assert interleaved, "other dies should share the bus while no read waits"
    assert between == [], f"data outs {[(c['die'], c['cycle']) for c in between]} split the rushed data in"
    check_program(bench, die, 50, 6, 2)
    await bench.wait_for(lambda: bench.data_outs(die), 20000, "read on the programming die")
    check_ready_dies(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_suspend_program(dut):
    """A read suspends a program, and a read that arrives during the suspension waits for the window."""
    window = 600
    bench = await setup(dut, suspend=True, resume_window=window, budget=4)
    bench.t_prog = 8000
    die = 0
    bench.job(40, die, 3, 1)
    await bench.wait_for(lambda: any(c["cw"] == 95 for c in bench.commands(die, CH_PROG_CW)), 5000, "data in")
    await ClockCycles(dut.clk, 200)
    bench.read(die, 2, 5, 0, 1, owner=501)
    arrival = bench.cycle
    await bench.wait_for(lambda: bench.commands(die, CH_SUSPEND), 1000, "first suspend")
    bench.read(die, 2, 8, 1, 0, owner=502)
    late = bench.cycle
    await bench.wait_for(lambda: bench.commands(die, CH_RESUME), 3000, "first resume")
    suspend = bench.commands(die, CH_SUSPEND)[0]
    first = [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 5][0]
    resume = bench.commands(die, CH_RESUME)[0]
    assert suspend["suspend_erase"] == 0
    assert suspend["cycle"] < first["cycle"] < resume["cycle"]
    assert not [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 8], "late read served in the suspension"
    wait = first["cycle"] - arrival
    dut._log.info("read wait %d cycles with the window already open", wait)
    assert wait <= T_SUSPEND + window + 60

    # The read that arrived during the suspension gets the next one
    await bench.wait_for(lambda: len(bench.commands(die, CH_RESUME)) == 2, 5000, "second resume")
    second = bench.commands(die, CH_SUSPEND)[1]
    read = [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 8][0]
    assert second["cycle"] - resume["cycle"] >= window, "suspended again inside the resume window"
    wait = read["cycle"] - late
    dut._log.info("late read wait %d cycles (suspend %d + window %d + one read)", wait, T_SUSPEND, window)
    assert wait <= T_SUSPEND + window + READ_SERVICE + 60
    await bench.wait_for(lambda: bench.job_dones, 20000, "program result")
    assert bench.job_dones[0][1:] == (40, 1)
    assert len(bench.data_outs(die)) == 2
    check_ready_dies(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_suspend_window_start(dut):
    """The resume window of a program runs from the cycle the die takes it, so a read that arrives
    while the first codeword waits for the encoder is served within the window of its arrival."""
    window = 6000
    bench = await setup(dut, suspend=True, resume_window=window, budget=4)
    bench.t_prog = 8000
    bench.encoder_wait = 1500
    die = 3
    bench.job(80, die, 7, 1)
    await bench.wait_for(lambda: bench.commands(die, CH_PROG_CW), 500, "first codeword")
    bench.read(die, 2, 6, 1, 2, owner=810)
    arrival = bench.cycle
    dut._log.info("first codeword waits %d cycles for the encoder, read queued at cycle %d", bench.encoder_wait,
                  arrival)
    await bench.wait_for(lambda: bench.commands(die, CH_SUSPEND), 2 * window, "suspend")
    await bench.wait_for(lambda: [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 6], 2000,
                         "page read")
    read = [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 6][0]
    first = bench.commands(die, CH_PROG_CW)[0]["cycle"]
    wait = read["cycle"] - arrival
    dut._log.info("first codeword at cycle %d, page read at %d, read wait %d cycles against %d", first,
                  read["cycle"], wait, window + T_SUSPEND + 60)
    assert wait <= window + T_SUSPEND + 60, f"read waited {wait} cycles"
    await bench.wait_for(lambda: bench.job_dones, 20000, "program result")
    assert bench.job_dones[0][1:] == (80, 1)
    check_program(bench, die, 80, 7, 1)
    check_ready_dies(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_suspend_budget(dut):
    """An erase is suspended once, then finishes with its budget spent while a read waits."""
    window = 400
    bench = await setup(dut, suspend=True, resume_window=window, budget=1)
    bench.t_erase = 6000
    die = 2
    bench.erase(die, 13)
    await bench.wait_for(lambda: bench.commands(die, CH_ERASE), 500, "erase")
    await ClockCycles(dut.clk, 800)
    bench.read(die, 1, 2, 0, 0, owner=601)
    await bench.wait_for(lambda: bench.commands(die, CH_RESUME), 3000, "resume")
    await ClockCycles(dut.clk, window + 100)
    bench.read(die, 1, 4, 0, 0, owner=602)
    arrival = bench.cycle
    await bench.wait_for(lambda: bench.erase_dones, 10000, "erase result")
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 2, 3000, "second read")
    suspends = bench.commands(die, CH_SUSPEND)
    assert len(suspends) == 1 and suspends[0]["suspend_erase"] == 1
    assert bench.commands(die, CH_RESUME)[0]["suspend_erase"] == 1
    assert bench.erase_dones[0][1:] == (die, 13, 1)
    status = [c for c in bench.commands(die, CH_STATUS) if c["cycle"] > arrival][0]
    read = [c for c in bench.commands(die, CH_READ) if c["ppa"]["page"] == 4][0]
    assert read["cycle"] > status["cycle"], "the second read must wait for the erase"
    dut._log.info("one suspend, second read waited %d cycles for the erase", read["cycle"] - arrival)
    check_ready_dies(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_cache_read(dut):
    """Reads walking consecutive pages of one plane use cache reads."""
    bench = await setup(dut)
    die = 4
    bench.read(die, 1, 0, 0, 0, owner=1)
    await bench.wait_for(lambda: bench.commands(die, CH_READ), 200, "first read")
    pages = range(10, 14)
    for page in pages:
        for slot in range(4):
            bench.read(die, 3, page, 0, slot, owner=page * 4 + slot)
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 17, 10000, "sixteen data outs")
    reads = [c for c in bench.commands(die, CH_READ) if c["ppa"]["block"] == 3]
    plain = [c for c in reads if not c["cache"]]
    following = [c for c in reads if c["cache"] and c["cw"] & 1 == 0]
    last = [c for c in reads if c["cache"] and c["cw"] & 1]
    dut._log.info("%d plain reads, %d cache-next, %d cache-last", len(plain), len(following), len(last))
    assert len(plain) == 1 and plain[0]["ppa"]["page"] == 10
    assert len(following) == 3 and len(last) == 1
    outs = [c for c in bench.data_outs(die) if c["ppa"]["block"] == 3]
    assert [c["ppa"]["page"] for c in outs] == sorted(c["ppa"]["page"] for c in outs)
    span = outs[-1]["cycle"] - plain[0]["cycle"]
    serial = len(pages) * (T_READ + 4 * BUS_CYCLES[CH_DATA_OUT])
    dut._log.info("four pages in %d cycles, %d without cache reads", span, serial)
    assert span < serial

    # A sequential stream over both planes chains multi-plane reads
    die = 6
    bench.read(die, 1, 0, 0, 0, owner=2)
    await bench.wait_for(lambda: bench.commands(die, CH_READ), 200, "first read on die 6")
    for page in range(20, 23):
        for plane in range(2):
            for slot in range(4):
                bench.read(die, 5, page, plane, slot, owner=page * 8 + plane * 4 + slot)
    await bench.wait_for(lambda: len(bench.data_outs(die)) == 25, 12000, "24 data outs")
    reads = [c for c in bench.commands(die, CH_READ) if c["ppa"]["block"] == 5]
    plain = [c for c in reads if not c["cache"]]
    assert len(plain) == 1 and plain[0]["multi_plane"] == 1
    assert len([c for c in reads if c["cache"]]) == 3
    dut._log.info("three multi-plane pages with one plain read and three cache reads")
    await check_pool_idle(bench)
    check_ready_dies(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_timeout_while_suspended(dut):
    """A read that times out during a suspension also fails the suspended program."""
    bench = await setup(dut, suspend=True, resume_window=600, budget=4)
    dut.timeout_read.value = 1000
    bench.t_prog = 8000
    die = 6
    bench.job(60, die, 5, 0)
    await bench.wait_for(lambda: any(c["cw"] == 95 for c in bench.commands(die, CH_PROG_CW)), 5000, "data in")
    await ClockCycles(dut.clk, 100)
    bench.hang.add((die, CH_READ))
    bench.read(die, 2, 1, 0, 0, owner=700)
    await bench.wait_for(lambda: bench.job_dones, 5000, "program result")
    assert bench.job_dones[0][1:] == (60, 0), f"job result {bench.job_dones[0]}"
    suspend = bench.commands(die, CH_SUSPEND)[0]["cycle"]
    assert [c for c in bench.commands(die, CH_RESET) if c["cycle"] > suspend], "die must be reset"
    assert bench.commands(die, CH_RESUME) == [], "a reset die is not resumed"
    assert bench.data_outs(die) == []
    assert any(e[1] == "die_timeout" for e in bench.events)
    bench.read(die, 2, 2, 0, 0, owner=701)
    await bench.wait_for(lambda: bench.data_outs(die), 3000, "next read")
    dut._log.info("suspended program failed with the read timeout, die serves reads again")
    await check_pool_idle(bench)
    check_ready_dies(bench)


async def random_traffic(dut, steps):
    """Mixed reads, GC reads, programs and erases on every die all complete, and every op returns."""
    seed = int(os.environ.get("DSCHED_SEED", "7"))
    dut._log.info("random seed %d", seed)
    rng = random.Random(seed)
    bench = await setup(dut, age_limit=3000, suspend=True, resume_window=800, budget=2)
    bench.t_prog = 2000
    reads = {}
    owner = 0
    jobs = {}
    job_id = 0
    erases = []
    wordline = [0] * DIES
    parity_later = []

    for step in range(steps):
        die = rng.randrange(DIES)
        kind = rng.random()
        if kind < 0.75:
            rclass = RC_GC if rng.random() < 0.2 else RC_HOST
            block = rng.randrange(4)
            page = rng.randrange(6)
            plane = rng.randrange(2)
            slot = rng.randrange(4)
            reads[owner] = (die, block, page, plane, slot, rclass)
            bench.read(die, block, page, plane, slot, owner=owner, rclass=rclass)
            owner += 1
        elif kind < 0.85 and job_id < 40:
            parity = rng.random() < 0.3
            bench.job(job_id, die, 9, wordline[die], ready=int(not parity), kind=int(parity))
            jobs[job_id] = (die, wordline[die])
            if parity:
                parity_later.append((bench.cycle + rng.randrange(500, 4000), job_id))
            wordline[die] += 1
            job_id += 1
        elif kind < 0.9:
            block = 10 + rng.randrange(4)
            bench.erase(die, block)
            erases.append((die, block))
        for _ in range(rng.randrange(1, 60)):
            await FallingEdge(dut.clk)
            for entry in [p for p in parity_later if p[0] <= bench.cycle]:
                parity_later.remove(entry)
                bench.parity_go(entry[1])
        if step % 100 == 99:
            dut._log.info("step %d at cycle %d: %d data outs, %d jobs done, %d erases done", step + 1, bench.cycle,
                          len(bench.data_outs()), len(bench.job_dones), len(bench.erase_dones))

    while parity_later:
        await FallingEdge(dut.clk)
        for entry in [p for p in parity_later if p[0] <= bench.cycle]:
            parity_later.remove(entry)
            bench.parity_go(entry[1])

    def finished():
        return (len(bench.data_outs()) == len(reads) and len(bench.job_dones) == len(jobs)
                and len(bench.erase_dones) == len(erases))

    try:
        await bench.wait_for(finished, 150000, "all operations")
    except AssertionError:
        missing_reads = sorted(set(reads) - {c["owner"] for c in bench.data_outs()})
        missing_jobs = sorted(set(jobs) - {job for _, job, _ in bench.job_dones})
        dut._log.error("reads not served %s", [(o, reads[o]) for o in missing_reads[:8]])
        dut._log.error("jobs not done %s, parity pending %s", [(j, jobs[j]) for j in missing_jobs], parity_later)
        for ch in range(CHANNELS):
            for ce in range(CES):
                die = dut.u_dut.g_chan[ch].u_chan.g_die[ce].u_die
                dut._log.error("die %d state %d queue %s", ce * CHANNELS + ch, int(die.state.value),
                               die.queue.value)
        raise
    await bench.drain()
    await ClockCycles(dut.clk, 50)
    dut._log.info("%d reads, %d jobs, %d erases done at cycle %d", len(reads), len(jobs), len(erases), bench.cycle)

    outs = bench.data_outs()
    assert sorted(c["owner"] for c in outs) == sorted(reads), "every read moves its slot exactly once"
    for c in outs:
        die, block, page, plane, slot, rclass = reads[c["owner"]]
        assert (c["die"], c["ppa"]["block"], c["ppa"]["page"], c["ppa"]["plane"], c["ppa"]["slot"]) == (
            die, block, page, plane, slot)
        assert c["rclass"] == rclass
    assert sorted(job for _, job, ok in bench.job_dones) == sorted(jobs)
    assert all(ok for _, _, ok in bench.job_dones)
    for job, (die, line) in jobs.items():
        check_program(bench, die, job, 9, line)
    assert sorted((d, b) for _, d, b, ok in bench.erase_dones) == sorted(erases)
    assert len({c["desc_op"] for c in outs}) <= 256
    await check_pool_idle(bench)
    reads_per_page = len(outs) / max(1, len(bench.commands(op=CH_READ)))
    dut._log.info("%.2f slots moved per array read, %d suspends", reads_per_page, len(bench.commands(op=CH_SUSPEND)))
    check_ready_dies(bench)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_random_traffic(dut):
    """The random mix over 200 steps."""
    await random_traffic(dut, 200)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_random_traffic_long(dut):
    """The random mix over 400 steps."""
    await random_traffic(dut, 400)
