"""anf_recov_rebuild against stripes built with the Python tag and CRC model."""

import os
import sys

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", "models")))

import ldpc_enc  # noqa: E402

WATCHDOG_US = 4000

DEC_OK, DEC_FAIL, DEC_CRC, DEC_TAG = 0, 1, 2, 3
STATUS_NAMES = ("OK", "FAIL", "CRC", "TAG")
RC_HOST, RC_GC, RC_RECOV = 0, 1, 2
ROW_BITS = 1024
ROWS = 8
ROW_BYTES = ROW_BITS // 8

# Packed layouts, most significant field first
DESC = [("rclass", 2), ("owner", 10), ("op", 10), ("stg_slot", 6), ("cw_index", 2), ("lpn", 32),
        ("ppa", 32), ("parity", 1), ("raw_only", 1), ("peer", 1)]
PPA = [("block", 12), ("page", 11), ("plane", 1), ("slot", 2), ("die", 6)]
READ = [("desc", DESC), ("offset_valid", 1), ("offset", 4)]
STG_WR = [("stg_slot", 6), ("cw_index", 2), ("row", 3), ("data", ROW_BITS)]
RESULT = [("desc", DESC), ("status", 2), ("errors", 14), ("iterations", 5), ("tag", 128)]
QUERY = [("block", 12), ("wordline", 10)]
INFO = [("members", 64), ("xored_out", 64), ("parity_die", 6), ("open", 1), ("written", 1),
        ("no_parity", 1), ("programmed", 64), ("stream", 1), ("acc", 1)]
ACC_RD = [("stream", 1), ("acc", 1), ("position", 7), ("data", 1)]
ACC_RSP = [("valid", 1), ("block", 12), ("page", 11), ("members", 64), ("tag", 128)]
BEAT_BITS = 256
BEATS = 32

# Peer behaviour in the model: a timed-out read is never retried, and a
# level-2 re-read may time out after level 1 failed
PEER_OK, PEER_LEVEL2, PEER_LOST = "ok", "level2", "lost"
PEER_TIMEOUT, PEER_RETRY_TIMEOUT = "timeout", "retry timeout"


def width(layout):
    return sum(field if isinstance(field, int) else width(field) for _, field in layout)


def pack(layout, values):
    result = 0
    for name, field in layout:
        size = field if isinstance(field, int) else width(field)
        value = values.get(name, 0)
        if not isinstance(field, int):
            value = pack(field, value)
        result = (result << size) | (value & ((1 << size) - 1))
    return result


def unpack(layout, value):
    result = {}
    shift = width(layout)
    for name, field in layout:
        size = field if isinstance(field, int) else width(field)
        shift -= size
        part = (value >> shift) & ((1 << size) - 1)
        result[name] = part if isinstance(field, int) else unpack(field, part)
    return result


def codeword_info(rng, lpn, index):
    """Plain information of one data codeword: 8 rows and the tag as integers."""
    user = rng.integers(0, 256, ldpc_enc.USER_BYTES, dtype=np.uint8).tobytes()
    tag = ldpc_enc.make_tag(user, lpn, index, int(rng.integers(0, 1 << 40)))
    rows = [int.from_bytes(user[ROW_BYTES * r:ROW_BYTES * (r + 1)], "little") for r in range(ROWS)]
    return rows, int.from_bytes(tag, "little")


class Stripe:
    """One stripe at one codeword position: members, parity die, XORed-out members
    and the plain information each member holds."""

    def __init__(self, rng, dies, block, page, plane, slot, cw_index, failed_lpn, lost=(),
                 xored=0, open_=False, no_parity=False, member_count=None):
        self.block, self.page, self.plane, self.slot = block, page, plane, slot
        self.cw_index = cw_index
        self.wordline = page // 3
        count = member_count or int(rng.integers(3, dies + 1))
        self.members = sorted(int(d) for d in rng.choice(dies, count, replace=False))
        self.parity_die = self.members[self.wordline % count]
        data = [d for d in self.members if d != self.parity_die]
        self.failed = int(rng.choice(data))
        others = [d for d in data if d != self.failed]
        self.xored = set(int(d) for d in rng.choice(others, min(xored, len(others) - 1), replace=False)) \
            if xored and len(others) > 1 else set()
        self.open, self.no_parity = open_, no_parity
        self.info = {}
        for die in data:
            lpn = failed_lpn if die == self.failed else int(rng.integers(0, 1 << 20))
            self.info[die] = codeword_info(rng, lpn, cw_index)
        # Parity holds the XOR of the members still in the stripe
        rows, tag = [0] * ROWS, 0
        for die in data:
            if die in self.xored:
                continue
            rows = [a ^ b for a, b in zip(rows, self.info[die][0])]
            tag ^= self.info[die][1]
        self.info[self.parity_die] = (rows, tag)
        self.behaviour = {die: PEER_OK for die in self.members}
        for die in lost:
            self.behaviour[die] = lost[die]
        # Open stripe: the stream accumulator holds the dies encoded so far at
        # this position, and each of them is programmed from a given cycle on
        self.stream, self.acc = int(rng.integers(0, 2)), int(rng.integers(0, 2))
        self.encoded = [d for d in data if d not in self.xored]
        self.programmed_at = {d: 0 for d in self.members}
        self.reused = False
        self.queries = 0

    def open_data(self, encoded):
        """Keep the data dies of an open stripe that were encoded so far."""
        self.encoded = sorted(encoded)
        assert self.failed in self.encoded

    def peers(self):
        if self.open:
            return [d for d in self.encoded if d != self.failed]
        return [d for d in self.members if d != self.failed and d not in self.xored]

    def programmed(self, cycle):
        return [d for d in self.members if self.programmed_at[d] <= cycle]

    def query_answer(self, cycle=0):
        # A reused accumulator means that the stripe closed after the first query
        if self.reused and self.queries:
            self.open = False
        self.queries += 1
        mask = sum(1 << d for d in self.members)
        return pack(INFO, {"members": mask, "xored_out": sum(1 << d for d in self.xored),
                           "parity_die": self.parity_die, "open": int(self.open), "written": 1,
                           "no_parity": int(self.no_parity),
                           "programmed": sum(1 << d for d in self.programmed(cycle)),
                           "stream": self.stream, "acc": self.acc})

    def position(self):
        return ((self.page % 3) << 5) | (self.plane << 4) | (self.slot << 2) | self.cw_index

    def accumulator(self):
        """Record, 32 beats and tag sum of the accumulator entry, as the encoder keeps them."""
        rows, tag = [0] * ROWS, 0
        for die in self.encoded:
            rows = [a ^ b for a, b in zip(rows, self.info[die][0])]
            tag ^= self.info[die][1]
        beats = [(rows[b // 4] >> (BEAT_BITS * (b % 4))) & ((1 << BEAT_BITS) - 1) for b in range(BEATS)]
        block = self.block ^ 1 if self.reused else self.block
        record = {"valid": 1, "block": block, "page": self.wordline * 3,
                  "members": sum(1 << d for d in self.encoded)}
        return record, beats, tag

    def ppa(self, die):
        return pack(PPA, {"block": self.block, "page": self.page, "plane": self.plane,
                          "slot": self.slot, "die": die})


class Bench:
    def __init__(self, dut, rng, backpressure=True):
        self.dut = dut
        self.rng = rng
        self.backpressure = backpressure
        self.contexts = int(dut.contexts.value)
        self.dies = int(dut.dies.value)
        self.stripes = {}
        self.requests = {}
        self.reads = []
        self.other_sent = []
        self.other_seen = []
        self.packets = []
        self.fails = []
        self.rows = {}
        self.results = {}
        self.ends = []
        self.attempts = 0
        self.successes = 0
        self.retry_open = {}
        self.cycle = 0
        self.started_at = {}
        self.ended_at = {}
        self.acc_reads = []
        self.wait_limit = (1 << 24) - 1
        self.hold_missing = []

    async def reset(self):
        dut = self.dut
        for name in ("rebuild_valid", "rebuild_end_ready", "peer_fail_valid", "stripe_query_ready",
                     "stripe_info_valid", "other_read_valid", "read_ready", "peer_wr_valid",
                     "peer_result_valid", "stg_wr_ready", "result_ready", "peer_fail_timeout",
                     "acc_rd_ready", "acc_beat_valid", "acc_rsp_valid", "acc_hold_wait"):
            getattr(dut, name).value = 0
        dut.wait_limit.value = self.wait_limit
        dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def chance(self, probability):
        return not self.backpressure or self.rng.random() < probability

    async def run(self, starts, other_reads=0, peer_latency=(20, 200), limit=60_000):
        """Drive the rebuilds in starts (context, stripe, desc) and every model port
        until each has ended."""
        dut = self.dut
        pending_starts = list(starts)
        query_queue = []
        awaiting_query = []
        packet_due = []
        fail_due = []
        current_packet = None
        current_fail = None
        other_queue = [pack(READ, {"desc": {"rclass": RC_RECOV, "owner": n % self.contexts,
                                            "ppa": 0x100 + n, "raw_only": 1}})
                       for n in range(other_reads)]
        other_offer = None
        start_offer = None
        queried = None
        acc_due = []
        target = len(self.ends) + len(starts)
        while len(self.ends) < target:
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < limit, f"{len(self.ends)} of {target} rebuilds ended after {self.cycle} cycles"

            # Rebuild requests
            if start_offer is None and pending_starts:
                start_offer = pending_starts.pop(0)
            dut.rebuild_valid.value = int(start_offer is not None)
            if start_offer is not None:
                context, stripe, desc = start_offer
                dut.rebuild_context.value = context
                dut.rebuild_desc.value = pack(DESC, desc)

            # Stripe record, answered a few cycles later
            dut.stripe_query_ready.value = int(self.chance(0.6))
            dut.stripe_info_valid.value = 0
            if query_queue and query_queue[0][0] <= self.cycle:
                dut.stripe_info_valid.value = 1
                dut.stripe_info.value = query_queue.pop(0)[1]

            # Reads of anf_recov
            if other_offer is None and other_queue and self.chance(0.3):
                other_offer = other_queue.pop(0)
            dut.other_read_valid.value = int(other_offer is not None)
            if other_offer is not None:
                dut.other_read.value = other_offer
            dut.read_ready.value = int(self.chance(0.7))

            # Decoded peers, one packet at a time as anf_dec_arb passes them
            if current_packet is None and packet_due and packet_due[0][0] <= self.cycle:
                current_packet = packet_due.pop(0)[1]
            dut.peer_wr_valid.value = 0
            dut.peer_result_valid.value = 0
            if current_packet is not None and self.chance(0.8):
                context, rows, result, _ = current_packet
                if rows:
                    row, data, key = rows[0]
                    dut.peer_wr_valid.value = 1
                    dut.peer_wr.value = pack(STG_WR, {"stg_slot": key[0], "cw_index": key[1],
                                                      "row": row, "data": data})
                    dut.peer_wr_context.value = context
                else:
                    dut.peer_result_valid.value = 1
                    dut.peer_result.value = result
            if current_fail is None and fail_due and fail_due[0][0] <= self.cycle:
                current_fail = fail_due.pop(0)[1]
            dut.peer_fail_valid.value = int(current_fail is not None)
            if current_fail is not None:
                dut.peer_fail.value = current_fail[0]
                dut.peer_fail_timeout.value = current_fail[1]

            # Accumulator port: beats on consecutive cycles, then the record
            dut.acc_rd_ready.value = int(self.chance(0.5))
            dut.acc_beat_valid.value = 0
            dut.acc_rsp_valid.value = 0
            if acc_due and acc_due[0][0] <= self.cycle:
                kind, value = acc_due.pop(0)[1]
                if kind == "beat":
                    dut.acc_beat_valid.value = 1
                    dut.acc_beat_index.value = value[0]
                    dut.acc_beat_data.value = value[1]
                else:
                    dut.acc_rsp_valid.value = 1
                    dut.acc_rsp.value = value

            dut.stg_wr_ready.value = int(self.chance(0.7))
            dut.result_ready.value = int(self.chance(0.7))
            dut.rebuild_end_ready.value = int(self.chance(0.7))

            await ReadOnly()

            if start_offer is not None and int(dut.rebuild_ready.value):
                context, stripe, desc = start_offer
                self.requests[context] = (stripe, desc)
                self.stripes[context] = stripe
                self.started_at[context] = self.cycle
                self.retry_open[context] = False
                awaiting_query.append(context)
                start_offer = None
            if int(dut.stripe_query_valid.value) and int(dut.stripe_query_ready.value):
                query = unpack(QUERY, int(dut.stripe_query.value))
                if awaiting_query:
                    stripe = self.stripes[awaiting_query.pop(0)]
                else:
                    # A parked rebuild of an open stripe asks again
                    waiting = [s for c, (s, _) in self.requests.items()
                               if (s.open or s.reused) and (s.block, s.wordline) == (query["block"], query["wordline"])]
                    assert waiting, f"stripe query {query} without a rebuild"
                    stripe = waiting[0]
                assert (query["block"], query["wordline"]) == (stripe.block, stripe.wordline), \
                    f"query {query}, expected block {stripe.block} wordline {stripe.wordline}"
                query_queue.append((self.cycle + 6, stripe.query_answer(self.cycle + 6)))
                queried = stripe
            if int(dut.acc_rd_valid.value) and int(dut.acc_rd_ready.value):
                request = unpack(ACC_RD, int(dut.acc_rd.value))
                stripe = queried
                assert stripe is not None and stripe.open, "accumulator read for a closed stripe"
                assert (request["stream"], request["acc"], request["position"]) == \
                    (stripe.stream, stripe.acc, stripe.position()), f"accumulator read {request}"
                record, beats, tag = stripe.accumulator()
                due = self.cycle + 2
                if request["data"]:
                    context = [c for c, (s, _) in self.requests.items() if s is stripe][0]
                    if not int(dut.acc_hold_valid.value) >> context & 1:
                        self.hold_missing.append(context)
                    due += int(self.rng.integers(0, 40))
                    for index, beat in enumerate(beats):
                        acc_due.append((due + index, ("beat", (index, beat))))
                    due += len(beats)
                    self.acc_reads.append((stripe, self.cycle))
                acc_due.append((due, ("rsp", pack(ACC_RSP, dict(record, tag=tag if request["data"] else 0)))))
            if other_offer is not None and int(dut.other_read_ready.value):
                self.other_sent.append(other_offer)
                other_offer = None
            if int(dut.read_valid.value) and int(dut.read_ready.value):
                value = int(dut.read.value)
                read = unpack(READ, value)
                if read["desc"]["peer"]:
                    self.take_peer_read(read, packet_due, fail_due, peer_latency)
                else:
                    self.other_seen.append(value)
            if current_packet is not None:
                context, rows, result, level2 = current_packet
                if rows and int(dut.peer_wr_valid.value):
                    if int(dut.peer_wr_ready.value):
                        rows.pop(0)
                    else:
                        # Rows wait only for the cycle in which an accumulator row is stored
                        assert int(dut.acc_beat_valid.value) and int(dut.acc_beat_index.value) % 4 == 3, \
                            "peer row refused"
                elif not rows and int(dut.peer_result_valid.value):
                    assert int(dut.peer_result_ready.value), "peer result refused"
                    if level2:
                        self.retry_open[context] = False
                    current_packet = None
            if current_fail is not None and int(dut.peer_fail_ready.value):
                current_fail = None
            if int(dut.stg_wr_valid.value) and int(dut.stg_wr_ready.value):
                row = unpack(STG_WR, int(dut.stg_wr.value))
                self.rows.setdefault((row["stg_slot"], row["cw_index"]), []).append((row["row"], row["data"]))
            if int(dut.result_valid.value) and int(dut.result_ready.value):
                assert not int(dut.stg_wr_valid.value), "result beside a row"
                result = unpack(RESULT, int(dut.result.value))
                key = (result["desc"]["stg_slot"], result["desc"]["cw_index"])
                assert key not in self.results, f"second result for {key}"
                self.results[key] = result
            if int(dut.rebuild_end_valid.value) and int(dut.rebuild_end_ready.value):
                context = int(dut.rebuild_end_context.value)
                stripe, desc = self.requests[context]
                assert (desc["stg_slot"], desc["cw_index"]) in self.results, f"context {context} ended before its result"
                self.ends.append(context)
                self.ended_at[context] = self.cycle
                del self.requests[context]
                self.dut._log.info("context %d ended at cycle %d, %d cycles after its start",
                                   context, self.cycle, self.cycle - self.started_at[context])
            self.attempts += int(dut.rebuild_attempt.value)
            self.successes += int(dut.rebuild_success.value)
        for _ in range(4):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            self.successes += int(dut.rebuild_success.value)
            self.attempts += int(dut.rebuild_attempt.value)

    def take_peer_read(self, read, packet_due, fail_due, peer_latency):
        desc = read["desc"]
        context = desc["owner"]
        assert context in self.requests, f"peer read for idle context {context}"
        stripe, original = self.requests[context]
        ppa = unpack(PPA, desc["ppa"])
        die = ppa["die"]
        self.reads.append((context, die, desc["raw_only"]))
        assert desc["rclass"] == RC_RECOV and desc["peer"] == 1, "peer read class"
        assert die in stripe.peers(), f"context {context} read die {die}, peers {stripe.peers()}"
        assert desc["parity"] == int(die == stripe.parity_die), f"die {die} parity flag"
        if stripe.open:
            assert die in stripe.programmed(self.cycle), f"die {die} read before its program passed"
        assert (ppa["block"], ppa["page"], ppa["plane"], ppa["slot"]) == \
            (stripe.block, stripe.page, stripe.plane, stripe.slot), "peer address"
        assert (desc["stg_slot"], desc["cw_index"]) == (original["stg_slot"], original["cw_index"])
        if desc["raw_only"]:
            assert not self.retry_open[context], f"context {context}: two level-2 re-reads at once"
            self.retry_open[context] = True
        delay = int(self.rng.integers(*peer_latency)) if peer_latency[1] > peer_latency[0] else peer_latency[0]
        due = self.cycle + delay
        behaviour = stripe.behaviour[die]
        level2 = desc["raw_only"] == 1
        key = (original["stg_slot"], original["cw_index"])
        if behaviour == PEER_OK or (behaviour == PEER_LEVEL2 and level2):
            rows, tag = stripe.info[die]
            result = pack(RESULT, {"desc": desc, "status": DEC_OK, "tag": tag})
            packet = (context, [(r, rows[r], key) for r in range(ROWS)], result, level2)
            packet_due.append((due, packet))
        elif behaviour == PEER_TIMEOUT or (behaviour == PEER_RETRY_TIMEOUT and level2):
            fail_due.append((due, (pack(DESC, desc), 1)))
        elif level2:
            packet_due.append((due, (context, [], pack(RESULT, {"desc": desc, "status": DEC_FAIL}), True)))
        else:
            fail_due.append((due, (pack(DESC, desc), 0)))
        packet_due.sort(key=lambda item: item[0])
        fail_due.sort(key=lambda item: item[0])


def request_for(stripe, context, slot, index, lpn):
    return {"rclass": RC_HOST, "owner": context, "op": 5, "stg_slot": slot, "cw_index": index,
            "lpn": lpn, "ppa": stripe.ppa(stripe.failed), "parity": 0, "raw_only": 0, "peer": 0}


def check_outcome(bench, stripe, desc, expect):
    key = (desc["stg_slot"], desc["cw_index"])
    result = bench.results[key]
    assert result["desc"] == desc, f"{key}: result descriptor {result['desc']} != {desc}"
    assert result["status"] == expect, \
        f"{key}: status {STATUS_NAMES[result['status']]}, expected {STATUS_NAMES[expect]}"
    if expect == DEC_OK:
        rows, tag = stripe.info[stripe.failed]
        got = bench.rows.get(key, [])
        assert [r for r, _ in got] == list(range(ROWS)), f"{key}: rows {[r for r, _ in got]}"
        for row, data in got:
            assert data == rows[row], f"{key}: row {row} differs from the failed member"
        assert result["tag"] == tag, f"{key}: tag differs from the failed member"
    else:
        assert key not in bench.rows, f"{key}: rows written for a failed rebuild"


def check_reads(bench, context, stripe, expect_all=True):
    level1 = [die for c, die, raw in bench.reads if c == context and not raw]
    if expect_all:
        assert level1 == stripe.peers(), f"context {context}: level-1 reads {level1}, peers {stripe.peers()}"
    else:
        assert level1 == sorted(level1), f"context {context}: level-1 reads out of order {level1}"
    retries = [die for c, die, raw in bench.reads if c == context and raw]
    return level1, retries


async def start(dut, seed, backpressure=True):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(seed)
    bench = Bench(dut, rng, backpressure)
    await bench.reset()
    dut._log.info("%d contexts, %d dies", bench.contexts, bench.dies)
    return bench, rng


def random_stripe(rng, bench, **options):
    return Stripe(rng, bench.dies, block=int(rng.integers(0, 16)), page=int(rng.integers(0, 24)),
                  plane=int(rng.integers(0, 2)), slot=int(rng.integers(0, 4)),
                  cw_index=options.pop("cw_index", 0), failed_lpn=options.pop("failed_lpn"), **options)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def closed_stripes(dut):
    """Every peer passes level 1: the rebuilt rows and tag equal the failed member's."""
    bench, rng = await start(dut, 11)
    rounds = 0
    for round_index in range(6):
        starts = []
        for context in range(bench.contexts):
            slot, index = (8 * round_index + context) & 0x3F, context & 3
            lpn = int(rng.integers(0, 1 << 20))
            stripe = random_stripe(rng, bench, cw_index=index, failed_lpn=lpn, xored=round_index % 3)
            starts.append((context, stripe, request_for(stripe, context, slot, index, lpn)))
        await bench.run(starts, other_reads=5)
        for context, stripe, desc in starts:
            check_outcome(bench, stripe, desc, DEC_OK)
            check_reads(bench, context, stripe)
        bench.reads.clear()
        rounds += len(starts)
        dut._log.info("round %d: %d rebuilds delivered", round_index, len(starts))
    assert bench.other_seen == bench.other_sent, "reads of anf_recov lost or reordered in the merge"
    assert bench.attempts == rounds and bench.successes == rounds, \
        f"counters: {bench.attempts} attempts, {bench.successes} successes, expected {rounds}"
    dut._log.info("%d rebuilds, %d reads of anf_recov passed through", rounds, len(bench.other_seen))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def level2_peers(dut):
    """Peers that fail level 1 are read again raw, one at a time per context."""
    bench, rng = await start(dut, 23)
    starts = []
    for context in range(bench.contexts):
        lpn = int(rng.integers(0, 1 << 20))
        stripe = random_stripe(rng, bench, cw_index=1, failed_lpn=lpn, member_count=bench.dies)
        peers = stripe.peers()
        for die in rng.choice(peers, min(3, len(peers)), replace=False):
            stripe.behaviour[int(die)] = PEER_LEVEL2
        starts.append((context, stripe, request_for(stripe, context, 40 + context, 1, lpn)))
    await bench.run(starts)
    for context, stripe, desc in starts:
        check_outcome(bench, stripe, desc, DEC_OK)
        _, retries = check_reads(bench, context, stripe)
        expected = sorted(d for d in stripe.peers() if stripe.behaviour[d] == PEER_LEVEL2)
        assert sorted(retries) == expected, f"context {context}: re-reads {retries}, expected {expected}"
        dut._log.info("context %d: %d peers, re-read %s", context, len(stripe.peers()), retries)
    assert bench.successes == len(starts)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def failures(dut):
    """A lost peer, timed-out peer reads, a stripe without parity, a CRC and a tag mismatch,
    and an open stripe whose accumulator was reused, which is asked again and rebuilt as
    the closed stripe it has become."""
    bench, rng = await start(dut, 37)
    cases = []
    lpn = 0x1234
    lost = random_stripe(rng, bench, failed_lpn=lpn, member_count=bench.dies)
    victim = lost.peers()[len(lost.peers()) // 2]
    lost.behaviour[victim] = PEER_LOST
    cases.append(("lost peer", lost, lpn, DEC_FAIL))
    timeout = random_stripe(rng, bench, failed_lpn=lpn, member_count=bench.dies)
    timeout.behaviour[timeout.peers()[1]] = PEER_TIMEOUT
    cases.append(("timed-out peer", timeout, lpn, DEC_FAIL))
    retry_timeout = random_stripe(rng, bench, failed_lpn=lpn, member_count=bench.dies)
    retry_timeout.behaviour[retry_timeout.peers()[0]] = PEER_RETRY_TIMEOUT
    cases.append(("timed-out re-read", retry_timeout, lpn, DEC_FAIL))
    reused = random_stripe(rng, bench, failed_lpn=lpn, open_=True, cw_index=2)
    reused.reused = True
    cases.append(("open stripe, accumulator reused", reused, lpn, DEC_OK))
    cases.append(("no parity", random_stripe(rng, bench, failed_lpn=lpn, no_parity=True), lpn, DEC_FAIL))
    corrupt = random_stripe(rng, bench, failed_lpn=lpn)
    die = corrupt.peers()[0]
    rows, tag = corrupt.info[die]
    corrupt.info[die] = ([rows[0] ^ (1 << 77)] + rows[1:], tag)
    cases.append(("corrupt peer", corrupt, lpn, DEC_CRC))
    cases.append(("other LPN", random_stripe(rng, bench, failed_lpn=lpn + 1), lpn, DEC_TAG))
    attempts = 0
    for number, (name, stripe, request_lpn, expect) in enumerate(cases):
        context = number % bench.contexts
        desc = request_for(stripe, context, 50 + number, 2, request_lpn)
        desc["cw_index"] = 2
        await bench.run([(context, stripe, desc)])
        check_outcome(bench, stripe, desc, expect)
        level1 = [d for c, d, raw in bench.reads if c == context and not raw]
        retries = [d for c, d, raw in bench.reads if c == context and raw]
        if name == "no parity":
            assert not level1, f"{name}: {len(level1)} peer reads"
        elif name in ("lost peer", "timed-out peer", "timed-out re-read"):
            assert level1 == sorted(level1) and set(level1) <= set(stripe.peers())
            lost = [d for d in stripe.peers() if stripe.behaviour[d] != PEER_OK]
            expected = lost if name != "timed-out peer" else []
            assert retries == expected, f"{name}: level-2 re-reads {retries}, expected {expected}"
        else:
            assert level1 == stripe.peers()
        bench.reads.clear()
        attempts += 1
        dut._log.info("%s: %s as expected", name, STATUS_NAMES[expect])
    assert bench.attempts == attempts and bench.successes == 1, \
        f"counters: {bench.attempts} attempts, {bench.successes} successes"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def rebuild_time(dut):
    """Cycles for one rebuild of a full stripe with peers that answer at once."""
    bench, rng = await start(dut, 41, backpressure=False)
    lpn = 77
    stripe = random_stripe(rng, bench, failed_lpn=lpn, member_count=bench.dies)
    desc = request_for(stripe, 0, 3, 0, lpn)
    await bench.run([(0, stripe, desc)], peer_latency=(0, 0))
    check_outcome(bench, stripe, desc, DEC_OK)
    cycles = bench.ended_at[0] - bench.started_at[0]
    dut._log.info("stripe of %d members: %d cycles from the request to its end, without read time",
                  len(stripe.members), cycles)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def open_stripes(dut):
    """Open stripes: the accumulator term XORed with the peers encoded so far, each read
    only once its program has passed."""
    bench, rng = await start(dut, 53)
    rounds = 0
    waited = 0
    for round_index in range(4):
        starts = []
        for context in range(bench.contexts):
            slot, index = (8 * round_index + context + 16) & 0x3F, (context + round_index) & 3
            lpn = int(rng.integers(0, 1 << 20))
            stripe = random_stripe(rng, bench, cw_index=index, failed_lpn=lpn, open_=True,
                                   member_count=int(rng.integers(3, bench.dies + 1)))
            data = [d for d in stripe.members if d != stripe.parity_die and d != stripe.failed]
            # Only some members are encoded yet, the first round with none but the failed die
            count = 0 if round_index == 0 and context == 0 else int(rng.integers(0, len(data) + 1))
            stripe.open_data([stripe.failed] + [int(d) for d in rng.choice(data, count, replace=False)])
            for die in stripe.peers():
                if rng.random() < 0.4:
                    stripe.programmed_at[die] = bench.cycle + int(rng.integers(200, 2500))
                    waited += 1
            starts.append((context, stripe, request_for(stripe, context, slot, index, lpn)))
        await bench.run(starts, other_reads=3, limit=bench.cycle + 60_000)
        for context, stripe, desc in starts:
            check_outcome(bench, stripe, desc, DEC_OK)
            check_reads(bench, context, stripe)
            assert stripe.parity_die not in [d for c, d, _ in bench.reads if c == context], \
                f"context {context}: the parity die of an open stripe was read"
        assert all(any(s is stripe for s, _ in bench.acc_reads) for _, stripe, _ in starts), \
            "a rebuild without an accumulator read"
        assert not bench.hold_missing, f"contexts {bench.hold_missing} copied an entry they did not hold"
        assert int(dut.acc_hold_valid.value) == 0, "an entry is still held after every rebuild ended"
        bench.reads.clear()
        rounds += len(starts)
        dut._log.info("round %d: %d open-stripe rebuilds delivered", round_index, len(starts))
    assert bench.attempts == rounds and bench.successes == rounds, \
        f"counters: {bench.attempts} attempts, {bench.successes} successes, expected {rounds}"
    dut._log.info("%d open-stripe rebuilds, %d peers waited for their program, %d accumulator reads",
                  rounds, waited, len(bench.acc_reads))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def wait_limit(dut):
    """An open-stripe rebuild whose peer program never passes fails once it has waited the
    limit, without reading a peer, and frees its entry and context. A rebuild beside it
    whose peer passes in time is delivered."""
    bench, rng = await start(dut, 79)
    limit = 3000
    bench.wait_limit = limit
    dut.wait_limit.value = limit
    starts = []
    for context, late in ((0, 1 << 30), (1, 1500)):
        lpn = int(rng.integers(0, 1 << 20))
        stripe = random_stripe(rng, bench, cw_index=context, failed_lpn=lpn, open_=True, member_count=bench.dies)
        data = [d for d in stripe.members if d != stripe.parity_die and d != stripe.failed]
        stripe.open_data([stripe.failed] + data)
        stripe.programmed_at[data[0]] = bench.cycle + late
        starts.append((context, stripe, request_for(stripe, context, 60 + context, context, lpn)))
    await bench.run(starts, limit=bench.cycle + 20_000)
    stuck, timely = starts
    check_outcome(bench, stuck[1], stuck[2], DEC_FAIL)
    check_outcome(bench, timely[1], timely[2], DEC_OK)
    waited = bench.ended_at[0] - bench.started_at[0]
    dut._log.info("rebuild waiting for a program that never passes ended after %d cycles, limit %d", waited, limit)
    assert limit <= waited <= limit + 1024 + 200, f"the wait ended after {waited} cycles, limit {limit}"
    assert not [d for c, d, _ in bench.reads if c == 0], "the rebuild that gave up read a peer"
    assert int(dut.acc_hold_valid.value) == 0, "an entry is still held"

    # The context serves the next rebuild
    lpn = int(rng.integers(0, 1 << 20))
    stripe = random_stripe(rng, bench, cw_index=0, failed_lpn=lpn)
    desc = request_for(stripe, 0, 62, 0, lpn)
    await bench.run([(0, stripe, desc)])
    check_outcome(bench, stripe, desc, DEC_OK)
    assert bench.attempts == 3 and bench.successes == 2, \
        f"counters: {bench.attempts} attempts, {bench.successes} successes"
