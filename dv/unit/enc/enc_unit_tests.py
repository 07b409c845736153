"""anf_enc against the Python encoder, randomizer and zlib."""

import os
import sys
import zlib

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", "models")))

import crc  # noqa: E402
import ldpc_enc  # noqa: E402
import randomizer  # noqa: E402

# Simulated-time watchdog, about two and a half times the longest passing test
WATCHDOG_US = 500

OWN_HOST, OWN_GC, OWN_PAD, OWN_PARITY = 0, 1, 2, 3
TBL_SEQ = 2
SLOT_W = 100
CW_BEAT_W = 33
BEATS = 288
INFO_BITS = 8320
LPN_PAD = 0xFFFFFFFF
SEQ_PER_JOB = 24

# Encoder rate: 8,320 information bits at 256 bits per cycle
RATE_LIMIT = 33
RATE_SLOTS = 4
STG_LATENCY = 8


# Accumulator read and answer: {stream, acc, position, data} and
# {valid, block, page, members, tag}
ACC_BEATS = 32
ACC_BEAT_W = 256
MEMBERS_W = 64
TAG_W = 128


def make_ppa(block, page, plane, slot, die):
    return (block << 20) | (page << 9) | (plane << 8) | (slot << 6) | die


def seed_of(ppa, cw):
    return randomizer.seed(ppa & 0x3F, (ppa >> 20) & 0xFFF, (ppa >> 9) & 0x7FF, (ppa >> 8) & 1,
                           ((ppa >> 6) & 3) * 4 + cw)


class Slot:
    def __init__(self, job, index, owner, lpn, ppa, stream, acc, acc_first, xor_out, stg_slot,
                 fetch_error=False):
        self.job = job
        self.index = index
        self.owner = owner
        self.lpn = lpn
        self.ppa = ppa
        self.stream = stream
        self.acc = acc
        self.acc_first = acc_first
        self.xor_out = xor_out
        self.stg_slot = stg_slot
        self.fetch_error = fetch_error

    def pack(self):
        fetch = int(self.xor_out) | (int(self.acc_first) << 1) | (self.acc << 2) | (self.stream << 3)
        fetch |= (self.ppa << 4) | (self.lpn << 36) | ((self.job & 0x3FF) << 68) | (self.owner << 78)
        fetch |= (self.index << 80) | (self.job << 85)
        return int(self.fetch_error) | (self.stg_slot << 1) | (fetch << 7)

    @property
    def staged(self):
        return self.owner in (OWN_HOST, OWN_GC) and not self.fetch_error


class Bench:
    def __init__(self, dut, rng, channels, cw_ready=1.0, stg_ready=1.0, stg_valid=1.0, stg_latency=4,
                 stg_requests=2):
        self.dut = dut
        self.rng = rng
        self.channels = channels
        self.cw_ready = cw_ready
        self.stg_ready = stg_ready
        self.stg_valid = stg_valid
        self.stg_latency = stg_latency
        self.stg_requests = stg_requests
        self.staging = {}
        self.slot_queue = [[] for _ in range(channels)]
        self.out_beats = [[] for _ in range(channels)]
        self.codewords = [[] for _ in range(channels)]
        self.pending = []
        self.intake = []
        self.cycle = 0
        self.busy_cycles = 0

    async def reset(self, settle=1):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("tbl_wr_valid", "tbl_wr", "tbl_rd_valid", "tbl_rd", "slot_valid", "slot",
                     "stg_rd_ready", "stg_data_valid", "stg_data", "cw_ready", "acc_rd_valid", "acc_rd",
                     "acc_hold_valid", "acc_hold_key"):
            getattr(dut, name).value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(settle):
            await RisingEdge(dut.clk)

    async def write_seq(self, value):
        dut = self.dut
        dut.tbl_wr_valid.value = 1
        dut.tbl_wr.value = (TBL_SEQ << 80) | value
        await RisingEdge(dut.clk)
        dut.tbl_wr_valid.value = 0
        dut.tbl_rd_valid.value = 1
        dut.tbl_rd.value = TBL_SEQ << 16
        await RisingEdge(dut.clk)
        dut.tbl_rd_valid.value = 0
        await ReadOnly()
        assert int(dut.tbl_rsp_valid.value) == 1, "no table response"
        got = int(dut.tbl_rsp_data.value)
        await RisingEdge(dut.clk)
        return got

    def stage(self, stg_slot, rng):
        self.staging[stg_slot] = [rng.integers(0, 256, 1024, dtype=np.uint8).tobytes() for _ in range(4)]

    def add(self, channel, slot):
        self.slot_queue[channel].append(slot)

    async def run_until_idle(self, expected_codewords, limit, stop_cycle=None):
        dut = self.dut
        full = (1 << self.channels) - 1
        while sum(len(c) for c in self.codewords) < expected_codewords or any(self.slot_queue):
            if stop_cycle is not None and self.cycle >= stop_cycle:
                break
            # Drive slots
            valid = 0
            value = 0
            for c in range(self.channels):
                if self.slot_queue[c]:
                    valid |= 1 << c
                    value |= self.slot_queue[c][0].pack() << (c * SLOT_W)
            dut.slot_valid.value = valid
            dut.slot.value = value

            # Staging model: requests in order, 32 beats each after a fixed latency
            accept = len(self.pending) < self.stg_requests and self.rng.random() < self.stg_ready
            dut.stg_rd_ready.value = int(accept)
            if self.pending and self.cycle >= self.pending[0][0] and self.rng.random() < self.stg_valid:
                dut.stg_data_valid.value = 1
                data, last = self.pending[0][1][0]
                dut.stg_data.value = (data << 1) | last
            else:
                dut.stg_data_valid.value = 0
            ready = 0
            for c in range(self.channels):
                ready |= int(self.rng.random() < self.cw_ready) << c
            dut.cw_ready.value = ready

            await ReadOnly()
            taken = valid & int(dut.slot_ready.value) & full
            if int(dut.stg_data_valid.value) and int(dut.stg_data_ready.value):
                beats = self.pending[0][1]
                beats.pop(0)
                if not beats:
                    self.pending.pop(0)
                    self.intake.append(self.cycle)
            if int(dut.stg_rd_valid.value) and int(dut.stg_rd_ready.value):
                req = int(dut.stg_rd.value)
                stg_slot, cw = (req >> 3) & 0x3F, (req >> 1) & 3
                user = self.staging[stg_slot][cw]
                beats = [(int.from_bytes(user[32 * b:32 * (b + 1)], "little"), int(b == 31)) for b in range(32)]
                self.pending.append((self.cycle + self.stg_latency, beats))
            cw_valid = int(dut.cw_valid.value)
            self.busy_cycles += bin(cw_valid & ready).count("1")
            beats = int(dut.cw.value)
            for c in range(self.channels):
                if (cw_valid >> c & 1) and (ready >> c & 1):
                    beat = (beats >> (c * CW_BEAT_W)) & ((1 << CW_BEAT_W) - 1)
                    self.out_beats[c].append(beat >> 1)
                    last = beat & 1
                    assert last == int(len(self.out_beats[c]) == BEATS), "last flag misplaced"
                    if last:
                        bits = np.concatenate([crc.int_to_bits(w, 32) for w in self.out_beats[c]])
                        self.codewords[c].append((self.cycle, bits))
                        self.out_beats[c] = []
            for c in range(self.channels):
                if taken >> c & 1:
                    self.slot_queue[c].pop(0)
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < limit, "time-out"
        dut.slot_valid.value = 0


def plain_of(bench, slot, cw, seq):
    """Plain information bits the encoder should have built for one codeword."""
    if slot.staged:
        user = bench.staging[slot.stg_slot][cw]
        lpn = slot.lpn
    else:
        user = bytes(1024)
        lpn = LPN_PAD
    tag = ldpc_enc.make_tag(user, lpn, cw, seq)
    return ldpc_enc.info_bits(user, tag)


def check_data(dut, bench, slot, cw, bits, bases):
    """Check one data codeword and return its plain information."""
    seed = seed_of(slot.ppa, cw)
    plain_out = randomizer.apply(bits[:INFO_BITS], seed)
    data = crc.bits_to_bytes(plain_out)
    lpn, index, seq, tag_crc = ldpc_enc.parse_tag(data[1024:1040])
    base = seq - slot.index
    known = bases.setdefault(slot.job, base)
    assert known == base, f"job {slot.job}: sequence base {base} after {known}"
    expect = plain_of(bench, slot, cw, seq)
    word = ldpc_enc.encode(randomizer.apply(expect, seed))
    assert zlib.crc32(data[:1036]) == tag_crc, "CRC in the tag is wrong"
    assert index == cw
    if not (word == bits).all():
        wrong = np.nonzero(word != bits)[0]
        raise AssertionError(f"job {slot.job} slot {slot.index} cw {cw}: {wrong.size} bits differ,"
                             f" first {wrong[:8]}")
    return expect


def expected_order(slots):
    out = []
    for s in slots:
        if not s.xor_out:
            out.extend((s, cw) for cw in range(4))
    return out


async def send_members(dut, bench, rng, channels, stream, acc, block):
    """Send the three member jobs of one stripe and return (slots per channel, bases, plain sums)."""
    die = [2, 3, 6]
    members = [
        (1, 0, die[0], [(OWN_HOST, False), (OWN_GC, False)]),
        (2, 1, die[1], [(OWN_HOST, False), (OWN_PAD, False)]),
        (3, 0, die[2], [(OWN_HOST, True), (OWN_HOST, False)]),
    ]
    sent = {c: [] for c in range(channels)}
    for c in range(channels):
        bench.codewords[c] = []
    stg = 0
    for job, ch, d, kinds in members:
        for index, (owner, error) in enumerate(kinds):
            ppa = make_ppa(block, 30 + index, index & 1, index, d)
            slot = Slot(job, index, owner, int(rng.integers(0, 1 << 31)), ppa, stream, acc, job == 1, False, stg,
                        error)
            stg = (stg + 1) % 8
            sent[ch % channels].append(slot)
            bench.add(ch % channels, slot)
    count = sum(4 * len(v) for v in sent.values())
    await bench.run_until_idle(count, 40000)
    bases = {}
    sums = {}
    for c in range(channels):
        order = expected_order(sent[c])
        assert len(order) == len(bench.codewords[c])
        for (slot, cw), (_, bits) in zip(order, bench.codewords[c]):
            plain = check_data(dut, bench, slot, cw, bits, bases)
            key = slot.index * 4 + cw
            sums.setdefault(key, {})[slot.job] = plain
    dut._log.info(f"stripe on stream {stream} accumulator {acc}: {count} member codewords match the model")
    return sent, bases, sums


async def send_parity(dut, bench, channel, stream, acc, block):
    for c in range(len(bench.codewords)):
        bench.codewords[c] = []
    slots = []
    for index in range(2):
        slot = Slot(4, index, OWN_PARITY, 0, make_ppa(block, 30 + index, index & 1, index, 9), stream, acc,
                    False, False, 0)
        slots.append(slot)
        bench.add(channel, slot)
    await bench.run_until_idle(8, 40000)
    return list(zip(expected_order(slots), bench.codewords[channel]))


def stripe_sum(sums, key, jobs):
    total = np.zeros(INFO_BITS, dtype=np.uint8)
    for job in jobs:
        total ^= sums[key][job]
    return total


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stripe_parity_and_xor_out(dut):
    """Data members, padding, a fetch error, parity codewords and an XOR-out pass."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(3)
    channels = len(dut.slot_valid)
    bench = Bench(dut, rng, channels, cw_ready=0.8, stg_ready=0.7, stg_valid=0.8)
    await bench.reset()

    # Restore and read back the sequence number
    start = (1 << 61) + 12345
    got = await bench.write_seq(start)
    assert got == start, f"sequence read back {got:#x}"
    dut._log.info(f"sequence number restored to {start:#x}")
    for s in range(8):
        bench.stage(s, rng)

    # Stripe on the host stream: members, then parity
    sent, bases, sums = await send_members(dut, bench, rng, channels, 0, 0, 7)
    values = sorted(bases.values())
    assert values[0] == start and all(b - a == SEQ_PER_JOB for a, b in zip(values, values[1:])), \
        f"sequence bases {values}"
    dut._log.info(f"sequence bases {[hex(v) for v in values]}")
    for (slot, cw), (_, bits) in await send_parity(dut, bench, 1 % channels, 0, 0, 7):
        info = stripe_sum(sums, slot.index * 4 + cw, (1, 2, 3))
        word = ldpc_enc.encode(randomizer.apply(info, seed_of(slot.ppa, cw)))
        assert (word == bits).all(), f"parity slot {slot.index} cw {cw} differs"
    dut._log.info("parity codewords match the XOR of the members")

    # Stripe on the GC stream: members, XOR-out of job 2, then parity
    sent, bases, sums = await send_members(dut, bench, rng, channels, 1, 1, 8)
    for c in range(channels):
        bench.codewords[c] = []
    for slot in [s for s in sent[1 % channels] if s.job == 2]:
        again = Slot(slot.job, slot.index, slot.owner, slot.lpn, slot.ppa, 1, 1, False, True, slot.stg_slot,
                     slot.fetch_error)
        bench.add(1 % channels, again)
    await bench.run_until_idle(0, 40000)
    for _ in range(200):
        await RisingEdge(dut.clk)
    assert not any(bench.codewords), "XOR-out sent a codeword to a channel"
    for (slot, cw), (_, bits) in await send_parity(dut, bench, 0, 1, 1, 8):
        info = stripe_sum(sums, slot.index * 4 + cw, (1, 3))
        word = ldpc_enc.encode(randomizer.apply(info, seed_of(slot.ppa, cw)))
        assert (word == bits).all(), f"parity after XOR-out, slot {slot.index} cw {cw} differs"
    dut._log.info("parity after the XOR-out pass matches the remaining members")


def wordline_ppa(block, wordline, index, die):
    return make_ppa(block, 3 * wordline + index // 8, (index >> 2) & 1, index & 3, die)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def xor_out_pass_report(dut):
    """A whole XOR-out pass is reported once, on its own channel, after its last slot has been
    taken, and parity slots offered at the report already leave the member out."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(83)
    channels = len(dut.slot_valid)
    assert channels >= 2, "needs two channels"
    bench = Bench(dut, rng, channels, stg_latency=STG_LATENCY)
    await bench.reset()
    for s in range(8):
        bench.stage(s, rng)
    block, wordline, stream, acc = 12, 10, 0, 1

    # Two slots of a kept member on channel 0, a whole die-wordline of the failed member on channel 1
    kept = [Slot(30, index, OWN_HOST, 200 + index, wordline_ppa(block, wordline, index, 2), stream, acc, index == 0,
                 False, index) for index in range(2)]
    owners = [OWN_HOST, OWN_GC] + [OWN_PAD] * 22
    failed = [Slot(31, index, owner, 300 + index, wordline_ppa(block, wordline, index, 3), stream, acc, False, False,
                   2 + index % 6) for index, owner in enumerate(owners)]
    for slot in kept:
        bench.add(0, slot)
    for slot in failed:
        bench.add(1, slot)
    await bench.run_until_idle(8 + 96, 40000)
    bases = {}
    sums = {}
    for c, slots in ((0, kept), (1, failed)):
        order = expected_order(slots)
        assert len(order) == len(bench.codewords[c]), f"channel {c}: {len(bench.codewords[c])} codewords"
        for (slot, cw), (_, bits) in zip(order, bench.codewords[c]):
            sums.setdefault(slot.index * 4 + cw, {})[slot.job] = check_data(dut, bench, slot, cw, bits, bases)
    dut._log.info(f"members in after {bench.cycle} cycles, no pass reported yet")

    # XOR the failed member out, and offer parity slots on channel 0 at the report
    for c in range(channels):
        bench.codewords[c] = []
    for slot in failed:
        bench.add(1, Slot(slot.job, slot.index, slot.owner, slot.lpn, slot.ppa, stream, acc, False, True,
                          slot.stg_slot))
    parity = [Slot(32, index, OWN_PARITY, 0, wordline_ppa(block, wordline, index, 4), stream, acc, False, False, 0)
              for index in range(2)]
    reports = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            value = int(dut.xor_folded.value)
            if value:
                reports.append((bench.cycle, value, len(bench.slot_queue[1])))
                if len(reports) == 1:
                    for slot in parity:
                        bench.add(0, slot)

    watcher = cocotb.start_soon(watch())
    await bench.run_until_idle(8, 60000)
    for _ in range(200):
        await RisingEdge(dut.clk)
    watcher.cancel()
    assert len(reports) == 1, f"pass reports {reports}"
    cycle, value, left = reports[0]
    assert value == 1 << 1, f"pass reported on channels {value:#x}"
    assert left == 0, f"pass reported with {left} of its slots not yet taken"
    assert not bench.codewords[1], "XOR-out sent a codeword to a channel"
    assert len(bench.codewords[0]) == 8, f"{len(bench.codewords[0])} parity codewords"
    for (slot, cw), (_, bits) in zip(expected_order(parity), bench.codewords[0]):
        info = stripe_sum(sums, slot.index * 4 + cw, (30,))
        word = ldpc_enc.encode(randomizer.apply(info, seed_of(slot.ppa, cw)))
        assert (word == bits).all(), f"parity slot {slot.index} cw {cw} still holds the XORed-out member"
    dut._log.info(f"pass reported at cycle {cycle}, parity offered then matches the kept member alone")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def parity_behind_member(dut):
    """Each parity codeword right behind its only member, at full rate."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(7)
    channels = len(dut.slot_valid)
    assert channels >= 2, "needs two channels"
    bench = Bench(dut, rng, channels, stg_latency=STG_LATENCY)
    await bench.reset()
    for s in range(8):
        bench.stage(s, rng)

    # Members on channel 1 and parity on channel 0 alternate codeword by
    # codeword, the member first because the round robin starts at channel 1
    members = []
    parity = []
    for index in range(2):
        owner = OWN_PAD if index == 1 else OWN_HOST
        member = Slot(5, index, owner, 100 + index, make_ppa(9, 60 + index, index & 1, index, 2), 1, 0,
                      index == 0, False, index)
        members.append(member)
        bench.add(1, member)
        slot = Slot(6, index, OWN_PARITY, 0, make_ppa(9, 60 + index, index & 1, index, 11), 1, 0, False,
                    False, 0)
        parity.append(slot)
        bench.add(0, slot)
    await bench.run_until_idle(16, 20000)
    bases = {}
    plain = {}
    for (slot, cw), (_, bits) in zip(expected_order(members), bench.codewords[1]):
        plain[slot.index * 4 + cw] = check_data(dut, bench, slot, cw, bits, bases)
    assert len(bench.codewords[0]) == 8, f"{len(bench.codewords[0])} parity codewords"
    for (slot, cw), (_, bits) in zip(expected_order(parity), bench.codewords[0]):
        word = ldpc_enc.encode(randomizer.apply(plain[slot.index * 4 + cw], seed_of(slot.ppa, cw)))
        assert (word == bits).all(), f"parity slot {slot.index} cw {cw} differs"
    span = bench.cycle
    dut._log.info(f"8 member and 8 parity codewords alternate and match the model in {span} cycles")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_stream(dut):
    """Random slots on every channel with backpressure, every codeword checked."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(17)
    channels = len(dut.slot_valid)
    bench = Bench(dut, rng, channels, cw_ready=0.9, stg_ready=0.9, stg_valid=0.95)
    await bench.reset()
    for s in range(64):
        bench.stage(s, rng)
    slots = {c: [] for c in range(channels)}
    jobs = int(os.environ.get("ENC_JOBS", "4"))
    per_job = 3
    for j in range(jobs):
        ch = j % channels
        for index in range(per_job):
            owner = int(rng.choice([OWN_HOST, OWN_GC, OWN_PAD]))
            ppa = make_ppa(int(rng.integers(0, 4096)), int(rng.integers(0, 1536)), index & 1, index & 3,
                           int(rng.integers(0, 64)))
            slot = Slot(16 + j, index, owner, int(rng.integers(0, 1 << 32)), ppa, j & 1, (j >> 1) & 1,
                        index == 0, False, int(rng.integers(0, 64)), bool(rng.random() < 0.1))
            slots[ch].append(slot)
            bench.add(ch, slot)
    count = sum(4 * len(v) for v in slots.values())
    await bench.run_until_idle(count, 200000)
    bases = {}
    for c in range(channels):
        for (slot, cw), (_, bits) in zip(expected_order(slots[c]), bench.codewords[c]):
            check_data(dut, bench, slot, cw, bits, bases)
    dut._log.info(f"{count} codewords on {channels} channels match the model in {bench.cycle} cycles, "
                  f"{bench.cycle / count:.1f} cycles per codeword")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def full_rate(dut):
    """Back-to-back codewords with free channels and staging: sustained cycles per codeword."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(29)
    channels = len(dut.slot_valid)
    bench = Bench(dut, rng, channels, stg_latency=STG_LATENCY)
    await bench.reset()
    for s in range(64):
        bench.stage(s, rng)
    slots = {c: [] for c in range(channels)}
    for c in range(channels):
        for index in range(RATE_SLOTS):
            owner = OWN_GC if index == 1 else OWN_HOST
            slot = Slot(40 + c, index, owner, index, make_ppa(1, index, 0, index, c), 0, 0, index == 0,
                        False, (RATE_SLOTS * c + index) % 64)
            slots[c].append(slot)
            bench.add(c, slot)
    count = 4 * RATE_SLOTS * channels
    await bench.run_until_idle(count, 100000)
    finish = [t for c in range(channels) for t, _ in bench.codewords[c]]
    bases = {}
    for c in range(channels):
        for (slot, cw), (_, bits) in zip(expected_order(slots[c]), bench.codewords[c]):
            check_data(dut, bench, slot, cw, bits, bases)
    busy = bench.busy_cycles / (max(finish) * channels)
    dut._log.info(f"{count} codewords match the model, last out at cycle {max(finish)}, "
                  f"channel busy {100 * busy:.0f}%")

    # A channel drains a codeword in 288 cycles and has two buffers. Eight
    # channels absorb the first 64 codewords at the limit, two channels only
    # their first four.
    assert len(bench.intake) == count, f"{len(bench.intake)} staging reads completed"
    window = count // 2 if channels >= 8 else 2 * channels
    span = bench.intake[window - 1] - bench.intake[0]
    rate = span / (window - 1)
    dut._log.info(f"sustained intake over {window} codewords: {rate:.2f} cycles per codeword "
                  f"(limit {RATE_LIMIT})")
    assert rate <= RATE_LIMIT, f"{rate:.2f} cycles per codeword, limit {RATE_LIMIT}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset while codewords are encoded and sent, then new slots from the first cycle."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(43)
    channels = len(dut.slot_valid)
    bench = Bench(dut, rng, channels, cw_ready=0.7)
    await bench.reset()
    for s in range(16):
        bench.stage(s, rng)
    for c in range(channels):
        for index in range(2):
            bench.add(c, Slot(60 + c, index, OWN_HOST, 7, make_ppa(2, index, 0, index, c), 0, 0, index == 0, False,
                              (2 * c + index) % 16))
    await bench.run_until_idle(8 * channels, 20000, stop_cycle=300)
    dut._log.info(f"reset at cycle {bench.cycle} with {sum(len(c) for c in bench.codewords)} codewords out")

    # Start again: only the new slots may come out
    staging = bench.staging
    bench = Bench(dut, rng, channels, cw_ready=0.9)
    bench.staging = staging
    await bench.reset(settle=0)
    slots = {c: [] for c in range(channels)}
    for c in range(channels):
        for index in range(2):
            slot = Slot(70 + c, index, int(rng.choice([OWN_HOST, OWN_PAD])), 9, make_ppa(3, index, 1, index, c), 1, 1,
                        index == 0, False, (2 * c + index + 5) % 16)
            slots[c].append(slot)
            bench.add(c, slot)
    await bench.run_until_idle(8 * channels, 40000)
    for _ in range(400):
        await RisingEdge(dut.clk)
    bases = {}
    for c in range(channels):
        order = expected_order(slots[c])
        assert len(order) == len(bench.codewords[c]), f"channel {c}: {len(bench.codewords[c])} codewords"
        for (slot, cw), (_, bits) in zip(order, bench.codewords[c]):
            check_data(dut, bench, slot, cw, bits, bases)
    assert min(bases.values()) == 0, "sequence number not reset"
    dut._log.info(f"after reset: {8 * channels} codewords match the model")


async def acc_read(dut, stream, acc, position, data):
    """One read of the accumulator port: the beats by index and the answer's fields."""
    dut.acc_rd_valid.value = 1
    dut.acc_rd.value = (stream << 9) | (acc << 8) | (position << 1) | int(data)
    while True:
        await ReadOnly()
        if int(dut.acc_rd_ready.value):
            break
        await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.acc_rd_valid.value = 0
    beats = {}
    while True:
        await ReadOnly()
        if int(dut.acc_beat_valid.value):
            index = int(dut.acc_beat_index.value)
            assert index not in beats, f"beat {index} twice"
            beats[index] = int(dut.acc_beat_data.value)
        if int(dut.acc_rsp_valid.value):
            value = int(dut.acc_rsp.value)
            break
        await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    answer = {"tag": value & ((1 << TAG_W) - 1),
              "members": (value >> TAG_W) & ((1 << MEMBERS_W) - 1),
              "page": (value >> (TAG_W + MEMBERS_W)) & 0x7FF,
              "block": (value >> (TAG_W + MEMBERS_W + 11)) & 0xFFF,
              "valid": value >> (TAG_W + MEMBERS_W + 23)}
    return beats, answer


def info_beats(info):
    """Split plain information bits into the 32 body beats and the tag, bit 0 first."""
    value = int.from_bytes(np.packbits(info, bitorder="little").tobytes(), "little")
    beats = [(value >> (ACC_BEAT_W * b)) & ((1 << ACC_BEAT_W) - 1) for b in range(ACC_BEATS)]
    return beats, value >> (ACC_BEAT_W * ACC_BEATS)


def check_entry(beats, answer, expect_members, expect_info, block, page, where):
    assert answer["valid"] == 1, f"{where}: entry not valid"
    assert (answer["block"], answer["page"]) == (block, page), \
        f"{where}: entry of block {answer['block']} page {answer['page']}"
    assert answer["members"] == expect_members, f"{where}: members {answer['members']:#x}, expected {expect_members:#x}"
    want_beats, want_tag = info_beats(expect_info)
    assert sorted(beats) == list(range(ACC_BEATS)), f"{where}: beats {sorted(beats)}"
    for index in range(ACC_BEATS):
        assert beats[index] == want_beats[index], f"{where}: beat {index} differs"
    assert answer["tag"] == want_tag, f"{where}: tag sum differs"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def accumulator_reads(dut):
    """The read port returns the plain sum and the members of one position, also while
    members are encoded, and a record read returns the record alone."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(61)
    channels = len(dut.slot_valid)
    bench = Bench(dut, rng, channels, cw_ready=0.8, stg_ready=0.7, stg_valid=0.8)
    await bench.reset()
    for s in range(8):
        bench.stage(s, rng)
    dies = {1: 2, 2: 3, 3: 6}

    # Nothing encoded yet
    beats, answer = await acc_read(dut, 0, 1, 5, True)
    assert answer["valid"] == 0, "entry valid after reset"
    dut._log.info("empty entry reads as not valid")

    # A stripe of three members, then every position read back
    block, page = 7, 30
    sent, bases, sums = await send_members(dut, bench, rng, channels, 0, 1, block)
    mask = sum(1 << d for d in dies.values())
    for key in sorted(sums):
        beats, answer = await acc_read(dut, 0, 1, key, True)
        check_entry(beats, answer, mask, stripe_sum(sums, key, (1, 2, 3)), block, page, f"position {key}")
        beats, record = await acc_read(dut, 0, 1, key, False)
        assert not beats and record["tag"] == 0, "a record read returned data"
        assert (record["valid"], record["members"]) == (1, mask), f"record {record}"
    dut._log.info(f"{len(sums)} positions hold the XOR of dies {sorted(dies.values())}")

    # The XOR-out pass of die 3 takes it out of the sum and the members
    for c in range(channels):
        bench.codewords[c] = []
    for slot in [s for s in sent[1 % channels] if s.job == 2]:
        again = Slot(slot.job, slot.index, slot.owner, slot.lpn, slot.ppa, 0, 1, False, True, slot.stg_slot,
                     slot.fetch_error)
        bench.add(1 % channels, again)
    await bench.run_until_idle(0, 40000)
    for _ in range(100):
        await RisingEdge(dut.clk)
    for key in sorted(sums):
        beats, answer = await acc_read(dut, 0, 1, key, True)
        check_entry(beats, answer, (1 << 2) | (1 << 6), stripe_sum(sums, key, (1, 3)), block, page,
                    f"position {key} after XOR-out")
    dut._log.info("after the XOR-out pass every position holds dies 2 and 6")

    # Reads while a new stripe on the same accumulator is encoded: every
    # answer is one snapshot, its sum that of exactly its members
    answers = []

    async def reader():
        for number in range(40):
            position = int(rng.integers(0, 8))
            beats, answer = await acc_read(dut, 0, 1, position, True)
            answers.append((position, beats, answer))
            for _ in range(int(rng.integers(0, 30))):
                await RisingEdge(dut.clk)

    task = cocotb.start_soon(reader())
    sent, bases, sums = await send_members(dut, bench, rng, channels, 0, 1, block + 1)
    await task
    by_die = {dies[job]: job for job in dies}
    checked = 0
    for position, beats, answer in answers:
        if not answer["valid"] or answer["block"] != block + 1:
            continue
        jobs = [by_die[d] for d in range(MEMBERS_W) if answer["members"] >> d & 1]
        assert jobs, f"position {position}: entry of the new stripe without members"
        check_entry(beats, answer, answer["members"], stripe_sum(sums, position, jobs), block + 1, page,
                    f"position {position} during traffic")
        checked += 1
    assert checked > 0, "no read saw the new stripe"
    dut._log.info(f"{len(answers)} reads during traffic, {checked} of them on the new stripe, each one snapshot; "
                  f"the members' codewords still match the model")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def held_entry(dut):
    """A held entry keeps its stripe: the first codeword of the next stripe on the same
    accumulator waits at that position until the hold is released, then replaces it."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(71)
    channels = len(dut.slot_valid)
    bench = Bench(dut, rng, channels, cw_ready=0.8, stg_ready=0.7, stg_valid=0.8)
    await bench.reset()
    for s in range(8):
        bench.stage(s, rng)
    block, page, position = 9, 30, 5
    _, _, sums = await send_members(dut, bench, rng, channels, 1, 0, block)
    mask = (1 << 2) | (1 << 3) | (1 << 6)

    # Hold one position of the stripe, then start the next stripe on its accumulator
    dut.acc_hold_key.value = (1 << 8) | (0 << 7) | position
    dut.acc_hold_valid.value = 1
    task = cocotb.start_soon(send_members(dut, bench, rng, channels, 1, 0, block + 1))
    waited = 0
    for _ in range(3000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        waited += int(dut.acc_hold_wait.value)
    still = int(dut.acc_hold_wait.value)
    await RisingEdge(dut.clk)
    dut._log.info("encoder waited %d of 3,000 cycles on the held entry", waited)
    assert waited > 1000 and still, "the new stripe did not wait for the held entry"
    beats, answer = await acc_read(dut, 1, 0, position, True)
    check_entry(beats, answer, mask, stripe_sum(sums, position, (1, 2, 3)), block, page, "held position")

    # Release it: the new stripe completes and replaces the entry
    dut.acc_hold_valid.value = 0
    _, _, new_sums = await task
    beats, answer = await acc_read(dut, 1, 0, position, True)
    check_entry(beats, answer, mask, stripe_sum(new_sums, position, (1, 2, 3)), block + 1, page,
                "position after the release")
    dut._log.info("held position kept block %d until the release, then held block %d", block, block + 1)
