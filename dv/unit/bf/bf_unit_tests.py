"""anf_bf against the bit-exact model: pool, two decoders, output checks."""

import os
import zlib

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import bf_common as bc

# Simulated-time watchdog, about two and a half times the longest passing test
WATCHDOG_US = 1200

DEC_OK, DEC_FAIL, DEC_CRC, DEC_TAG = 0, 1, 2, 3
STATUS_NAMES = ("OK", "FAIL", "CRC", "TAG")
DESC_W = 97
RAW_W = 33
BEATS = 288
INFO_BITS = 8320


def pack_desc(d):
    value = d.get("peer", 0) & 1
    value |= (d.get("raw_only", 0) & 1) << 1
    value |= (d["parity"] & 1) << 2
    value |= (d["ppa"] & 0xFFFFFFFF) << 3
    value |= (d["lpn"] & 0xFFFFFFFF) << 35
    value |= (d["cw_index"] & 3) << 67
    value |= (d["stg_slot"] & 0x3F) << 69
    value |= (d.get("op", 0) & 0x3FF) << 75
    value |= (d["owner"] & 0x3FF) << 85
    value |= (d.get("rclass", 0) & 3) << 95
    return value


def unpack_result(v):
    return {
        "tag": v & ((1 << 128) - 1),
        "iterations": (v >> 128) & 0x1F,
        "errors": (v >> 133) & 0x3FFF,
        "status": (v >> 147) & 3,
        "owner": (v >> 149 + 85) & 0x3FF,
        "stg_slot": (v >> 149 + 69) & 0x3F,
        "cw_index": (v >> 149 + 67) & 3,
    }


def unpack_fail(v):
    return {
        "iterations": v & 0x1F,
        "errors": (v >> 5) & 0x3FFF,
        "status": (v >> 19) & 3,
        "owner": (v >> 21 + 85) & 0x3FF,
    }


def unpack_stg(v):
    return {"data": v & ((1 << 1024) - 1), "row": (v >> 1024) & 7, "cw_index": (v >> 1027) & 3,
            "stg_slot": (v >> 1029) & 0x3F}


class Codeword:
    """One codeword with its descriptor and the outcome the model expects."""

    def __init__(self, rng, ident, rate, kind="data", max_iter=16):
        self.ident = ident
        ppa = bc.make_ppa(int(rng.integers(0, 4096)), int(rng.integers(0, 1536)), int(rng.integers(0, 2)),
                          int(rng.integers(0, 4)), int(rng.integers(0, 64)))
        cw_index = int(rng.integers(0, 4))
        lpn = int(rng.integers(0, 1 << 32))
        seed = bc.codeword_seed(ppa, cw_index)
        user = rng.integers(0, 256, 1024, dtype=np.uint8).tobytes()
        tag = bc.ldpc_enc.make_tag(user, lpn, cw_index, ident)
        if kind == "crc":
            tag = tag[:12] + bytes([tag[12] ^ 0x5A]) + tag[13:]
        if kind == "parity":
            tag = rng.integers(0, 256, 16, dtype=np.uint8).tobytes()
        plain = bc.ldpc_enc.info_bits(user, tag)
        self.word = bc.ldpc_enc.encode(bc.randomizer.apply(plain, seed))
        self.raw = bc.add_errors(rng, self.word, rate)
        self.desc = {"ppa": ppa, "lpn": lpn ^ (1 if kind == "tag" else 0), "cw_index": cw_index,
                     "stg_slot": ident & 0x3F, "owner": ident & 0x3FF,
                     "parity": int(kind in ("parity", "parity_tag")),
                     "raw_only": int(kind == "raw_only")}
        self.kind = kind
        self.rate = rate
        self.beats = bc.beats_of(self.raw)
        self.model = bc.ldpc_bf.decode(self.raw, max_iter)
        self.plain = None
        self.status = DEC_FAIL
        if kind != "raw_only":
            self.plain = bc.randomizer.apply(self.model.word[:INFO_BITS], seed)
            data = bc.crc.bits_to_bytes(self.plain)
            t_lpn, t_index, _, t_crc = bc.ldpc_enc.parse_tag(data[1024:1040])
            self.status = bc.ldpc_bf.verdict(self.model.converged, bool(self.desc["parity"]),
                                             zlib.crc32(data[:1036]) == t_crc,
                                             t_lpn == self.desc["lpn"] and t_index == cw_index)
        self.last_beat_cycle = None
        self.result_cycle = None
        self.first_stg_cycle = None
        self.stg = {}
        self.fail = None
        self.fail_rows = []

    def expected(self):
        """Iterations and error count the decoder must report."""
        if self.kind == "raw_only":
            return 0, 0
        return self.model.iterations, self.model.errors


class Bench:
    def __init__(self, dut, channels, rng, gap=0.0, stg_ready=1.0, result_ready=1.0, phase=0):
        self.dut = dut
        self.channels = channels
        self.rng = rng
        self.gap = gap
        self.stg_ready = stg_ready
        self.result_ready = result_ready
        self.queues = [[] for _ in range(channels)]
        self.current = [None] * channels
        self.beat = [0] * channels
        self.by_owner = {}
        self.done = []
        self.cycle = 0
        self.errors = 0
        self.preemptions = 0
        self.phase = phase
        self.fail_ready = 1.0
        self.fail_current = None
        self.busy_cycles = 0
        self.failures = 0

    async def reset(self, max_iter=16, settle=40):
        dut = self.dut
        dut.rst_n.value = 0
        dut.bf_max_iter.value = max_iter
        dut.raw_desc_valid.value = 0
        dut.raw_desc.value = 0
        dut.raw_valid.value = 0
        dut.raw.value = 0
        dut.stg_wr_ready.value = 0
        dut.result_ready.value = 0
        dut.fail_ready.value = 0
        dut.fail_row_ready.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(settle):
            await RisingEdge(dut.clk)

    def add(self, channel, cw):
        assert cw.ident & 0x3FF not in self.by_owner, "owner numbers wrap after 1,024 codewords"
        self.queues[channel].append(cw)
        self.by_owner[cw.ident & 0x3FF] = cw

    def check(self, cw, got):
        problems = []
        if got["status"] != cw.status:
            problems.append(f"status {STATUS_NAMES[got['status']]} expected {STATUS_NAMES[cw.status]}")
        expect_iterations, expect_errors = cw.expected()
        if got["iterations"] != expect_iterations:
            problems.append(f"iterations {got['iterations']} expected {expect_iterations}")
        if got["errors"] != expect_errors:
            problems.append(f"errors {got['errors']} expected {expect_errors}")
        if cw.status != DEC_OK:
            problems.append("result for a level-1 failure")
        else:
            tag = bc.crc.bits_to_int(cw.plain[8192:INFO_BITS])
            if got["tag"] != tag:
                problems.append("tag differs")
            if sorted(cw.stg) != list(range(8)):
                problems.append(f"{len(cw.stg)} staging rows")
            else:
                for b in range(8):
                    if cw.stg[b] != bc.crc.bits_to_int(cw.plain[1024 * b:1024 * (b + 1)]):
                        problems.append(f"staging row {b} differs")
                        break
        if problems:
            self.errors += 1
            self.dut._log.error(f"codeword {cw.ident} ({cw.kind}, rate {cw.rate}): " + "; ".join(problems))

    async def run(self, expected, limit, stop_after=None):
        dut = self.dut
        full = (1 << self.channels) - 1
        while len(self.done) < expected:
            if stop_after is not None and len(self.done) >= stop_after:
                return
            # Drive channel inputs
            desc_valid = 0
            desc_value = 0
            raw_valid = 0
            raw_value = 0
            for c in range(self.channels):
                if self.current[c] is None and self.queues[c] and self.cycle >= c * self.phase:
                    self.current[c] = self.queues[c].pop(0)
                    self.beat[c] = -1
                cw = self.current[c]
                if cw is None:
                    continue
                if self.beat[c] < 0:
                    desc_valid |= 1 << c
                    desc_value |= pack_desc(cw.desc) << (c * DESC_W)
                elif self.rng.random() >= self.gap:
                    b = self.beat[c]
                    raw_valid |= 1 << c
                    raw_value |= ((cw.beats[b] << 1) | int(b == BEATS - 1)) << (c * RAW_W)
            dut.raw_desc_valid.value = desc_valid
            dut.raw_desc.value = desc_value
            dut.raw_valid.value = raw_valid
            dut.raw.value = raw_value
            dut.stg_wr_ready.value = int(self.rng.random() < self.stg_ready)
            dut.result_ready.value = int(self.rng.random() < self.result_ready)
            dut.fail_ready.value = int(self.rng.random() < self.fail_ready)
            dut.fail_row_ready.value = int(self.rng.random() < self.fail_ready)

            # Sample handshakes of this cycle
            await ReadOnly()
            desc_take = desc_valid & int(dut.raw_desc_ready.value) & full
            raw_take = raw_valid & int(dut.raw_ready.value) & full
            if int(dut.stg_wr_valid.value) and int(dut.stg_wr_ready.value):
                beat = unpack_stg(int(dut.stg_wr.value))
                owner_cw = self._find(beat["stg_slot"], beat["cw_index"])
                if owner_cw is not None:
                    owner_cw.stg[beat["row"]] = beat["data"]
                    if owner_cw.first_stg_cycle is None:
                        owner_cw.first_stg_cycle = self.cycle
            if int(dut.result_valid.value) and int(dut.result_ready.value):
                got = unpack_result(int(dut.result.value))
                cw = self.by_owner.get(got["owner"])
                if cw is None:
                    self.errors += 1
                    dut._log.error(f"result for unknown owner {got['owner']}")
                else:
                    cw.result_cycle = self.cycle
                    self.check(cw, got)
                    self.done.append(cw)
                    del self.by_owner[got["owner"]]
            if int(dut.fail_valid.value) and int(dut.fail_ready.value):
                self._fail_header(unpack_fail(int(dut.fail.value)))
            if int(dut.fail_row_valid.value) and int(dut.fail_row_ready.value):
                value = int(dut.fail_row.value)
                self._fail_row(value >> 1, value & 1)
            self.preemptions += int(dut.dut.pool.do_preempt.value)
            self.busy_cycles += int(dut.dut.g_decoder[0].decoder.decoding.value)
            self.busy_cycles += int(dut.dut.g_decoder[1].decoder.decoding.value)

            # Advance channel state
            for c in range(self.channels):
                cw = self.current[c]
                if desc_take >> c & 1:
                    self.beat[c] = 0
                elif raw_take >> c & 1:
                    self.beat[c] += 1
                    if self.beat[c] == BEATS:
                        cw.last_beat_cycle = self.cycle
                        self.current[c] = None
            await RisingEdge(dut.clk)
            self.cycle += 1
            assert self.cycle < limit, f"time-out with {len(self.done)} of {expected} results"

    def _fail_header(self, got):
        cw = self.by_owner.get(got["owner"])
        if cw is None or self.fail_current is not None:
            self.errors += 1
            self.dut._log.error(f"failure header for owner {got['owner']} unexpected")
            return
        cw.fail = got
        self.fail_current = cw

    def _fail_row(self, data, last):
        cw = self.fail_current
        if cw is None:
            self.errors += 1
            self.dut._log.error("failure row without a header")
            return
        cw.fail_rows.append(data)
        if not last:
            return
        self.fail_current = None
        self.failures += 1
        problems = []
        got = cw.fail
        if cw.status == DEC_OK:
            problems.append("failure for a codeword the model decodes")
        elif got["status"] != cw.status:
            problems.append(f"status {STATUS_NAMES[got['status']]} expected {STATUS_NAMES[cw.status]}")
        expect_iterations, expect_errors = cw.expected()
        if got["iterations"] != expect_iterations:
            problems.append(f"iterations {got['iterations']} expected {expect_iterations}")
        if got["errors"] != expect_errors:
            problems.append(f"errors {got['errors']} expected {expect_errors}")
        if cw.fail_rows != bc.groups_of(cw.raw):
            problems.append(f"{len(cw.fail_rows)} raw rows, not the read bits")
        if cw.stg:
            problems.append("staging rows for a failure")
        if problems:
            self.errors += 1
            self.dut._log.error(f"codeword {cw.ident} ({cw.kind}, rate {cw.rate}): " + "; ".join(problems))
        cw.result_cycle = self.cycle
        self.done.append(cw)
        del self.by_owner[cw.ident & 0x3FF]

    def _find(self, stg_slot, cw_index):
        for cw in self.by_owner.values():
            if cw.desc["stg_slot"] == stg_slot and cw.desc["cw_index"] == cw_index and cw.last_beat_cycle is not None:
                return cw
        return None


def summary(dut, bench, codewords, title):
    """Log the decoder figures of a run and return the decoder load."""
    latency = [cw.result_cycle - cw.last_beat_cycle for cw in codewords if cw.status == DEC_OK]
    by_rate = {}
    for cw in codewords:
        by_rate.setdefault(cw.rate, []).append(cw)
    for rate, group in sorted(by_rate.items()):
        conv = [cw for cw in group if cw.model.converged]
        limit = [cw for cw in group if not cw.model.converged and cw.status == DEC_OK]
        failed = [cw for cw in group if cw.status != DEC_OK]
        its = np.mean([cw.model.iterations for cw in group])
        dut._log.info(f"{title}: rate {rate}: {len(group)} codewords, {len(conv)} converged, "
                      f"{len(limit)} delivered at the limit on CRC and tag, "
                      f"level-1 failures {len(failed)} ({100 * len(failed) / len(group):.2f}%), "
                      f"average iterations {its:.2f}")
    if latency:
        dut._log.info(f"{title}: last beat to result, decoded codewords: mean {np.mean(latency):.1f}, "
                      f"max {max(latency)}, within 200 cycles {sum(x <= 200 for x in latency)}/{len(latency)}")
    staged = [cw.first_stg_cycle - cw.last_beat_cycle for cw in codewords
              if cw.status == DEC_OK and cw.model.iterations <= 8 and cw.first_stg_cycle is not None]
    if staged:
        dut._log.info(f"{title}: last beat to first staging write, within 8 iterations: "
                      f"mean {np.mean(staged):.1f}, max {max(staged)} over {len(staged)} codewords")
    load = bench.busy_cycles / (2 * max(bench.cycle, 1))
    dut._log.info(f"{title}: decoder load {100 * load:.1f}% over {bench.cycle} cycles, "
                  f"{bench.preemptions} preemptions, {bench.failures} failures handed off, "
                  f"{bench.errors} mismatches")
    return load


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def bit_exact_with_backpressure(dut):
    """Codewords at several error rates, with gaps and backpressure (300 unless BF_UNIT_CODEWORDS is set)."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    channels = len(dut.raw_valid)
    rng = np.random.default_rng(23)
    bench = Bench(dut, channels, rng, gap=0.1, stg_ready=0.7, result_ready=0.8)
    await bench.reset()
    count = int(os.environ.get("BF_UNIT_CODEWORDS", "300"))
    rates = (0.0, 0.001, 0.002, 0.003, 0.004)
    kinds = {7: "parity", 13: "tag", 17: "raw_only", 19: "crc"}
    codewords = []
    for n in range(count):
        kind = kinds.get(n % 23, "data")
        cw = Codeword(rng, n, rates[n % len(rates)] if kind == "data" else 0.001, kind)
        codewords.append(cw)
        bench.add(n % channels, cw)
    dut._log.info(f"{count} codewords prepared on {channels} channels")
    await bench.run(count, 400 * count + 10000)
    summary(dut, bench, codewords, "backpressure")
    assert bench.errors == 0, f"{bench.errors} codewords differ from the model"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def idle_latency(dut):
    """One codeword at a time at 0.3%: last beat to result on an idle unit."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    channels = len(dut.raw_valid)
    rng = np.random.default_rng(5)
    bench = Bench(dut, channels, rng)
    await bench.reset()
    rows = []
    for n in range(20):
        cw = Codeword(rng, 500 + n, 0.003)
        bench.add(n % channels, cw)
        await bench.run(n + 1, bench.cycle + 2000)
        if cw.model.converged:
            rows.append((cw.model.iterations, cw.result_cycle - cw.last_beat_cycle))
    for iterations, latency in sorted(set(rows)):
        dut._log.info(f"idle: {iterations} iterations, last beat to result {latency} cycles,"
                      f" {latency - 9 * iterations} outside the iterations")
    assert bench.errors == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def streaming(dut):
    """Every channel streaming at 0.3%, with preemption of long decodes."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    channels = len(dut.raw_valid)
    rng = np.random.default_rng(31)
    # Each channel starts at its own phase of the 288-cycle frame
    bench = Bench(dut, channels, rng, phase=288 // channels)
    await bench.reset()
    count = int(os.environ.get("BF_STREAM_CODEWORDS", "64"))
    codewords = []
    for n in range(count):
        cw = Codeword(rng, 1000 + n, 0.003)
        codewords.append(cw)
        bench.add(n % channels, cw)
    await bench.run(count, 600 * count + 10000)
    load = summary(dut, bench, codewords, f"streaming on {channels} channels")
    assert bench.errors == 0
    if channels == 8:
        assert load <= 0.85, f"decoder load {100 * load:.1f}% above 85% with eight channels"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def failure_handoff(dut):
    """Failures leave with their raw read bits, under backpressure on every port."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    channels = len(dut.raw_valid)
    rng = np.random.default_rng(47)
    bench = Bench(dut, channels, rng, gap=0.05, stg_ready=0.6, result_ready=0.7)
    bench.fail_ready = 0.5
    await bench.reset(max_iter=int(os.environ.get("BF_HANDOFF_MAX_ITER", "4")))
    kinds = ("raw_only", "crc", "tag", "data", "data", "parity", "raw_only", "data")
    codewords = []
    for n in range(int(os.environ.get("BF_HANDOFF_CODEWORDS", "40"))):
        kind = kinds[n % len(kinds)]
        cw = Codeword(rng, 4000 + n, 0.004 if kind == "data" else 0.001, kind, max_iter=4)
        codewords.append(cw)
        bench.add(n % channels, cw)
    await bench.run(len(codewords), 2000 * len(codewords))
    summary(dut, bench, codewords, "handoff")
    expected = sum(cw.status != DEC_OK for cw in codewords)
    dut._log.info(f"handoff: {bench.failures} failures with raw rows, {expected} expected")
    assert bench.failures == expected
    assert bench.errors == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def limit_delivery(dut):
    """At a 3-iteration budget, data codewords whose CRC and tag pass are delivered, parity ones are not."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    channels = len(dut.raw_valid)
    rng = np.random.default_rng(53)
    bench = Bench(dut, channels, rng, gap=0.05, stg_ready=0.7, result_ready=0.8)
    bench.fail_ready = 0.6
    await bench.reset(max_iter=3)

    # Pick codewords until both cases at the limit are present, with some others
    wanted = {"data": 6, "parity_tag": 3}
    found = {"data": 0, "parity_tag": 0}
    codewords = []
    n = 0
    while found != wanted and n < 2000:
        kind = ("data", "parity_tag")[n % 2]
        cw = Codeword(rng, 5000 + len(codewords), 0.0025, kind, max_iter=3)
        n += 1
        right = bool((cw.model.word[:INFO_BITS] == cw.word[:INFO_BITS]).all())
        at_limit = not cw.model.converged and right
        if at_limit and found[kind] < wanted[kind]:
            found[kind] += 1
        elif at_limit or len(codewords) >= 40:
            continue
        codewords.append(cw)
    assert found == wanted, f"stimulus search found {found} of {wanted}"
    for i, cw in enumerate(codewords):
        bench.add(i % channels, cw)
    limit_data = sum(cw.kind == "data" and not cw.model.converged and cw.status == DEC_OK for cw in codewords)
    limit_parity = sum(cw.kind == "parity_tag" and not cw.model.converged for cw in codewords)
    dut._log.info(f"{len(codewords)} codewords, {limit_data} data codewords to deliver at the limit, "
                  f"{limit_parity} parity codewords at the limit to hand over")
    await bench.run(len(codewords), 2000 * len(codewords))
    summary(dut, bench, codewords, "limit")
    expected = sum(cw.status != DEC_OK for cw in codewords)
    dut._log.info(f"limit: {bench.failures} failures with raw rows, {expected} expected")
    assert bench.failures == expected
    assert bench.errors == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_in_traffic(dut):
    """Reset with codewords in the pool and decoders, then new traffic from the first cycle."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    channels = len(dut.raw_valid)
    rng = np.random.default_rng(41)
    bench = Bench(dut, channels, rng, stg_ready=0.5, result_ready=0.5)
    await bench.reset()
    for n in range(4 * channels):
        bench.add(n % channels, Codeword(rng, 2000 + n, 0.003))
    await bench.run(4 * channels, 20000, stop_after=channels)
    dut._log.info(f"reset after {len(bench.done)} of {4 * channels} results, at cycle {bench.cycle}")

    # Start again with nothing of the old batch expected
    bench = Bench(dut, channels, rng, stg_ready=0.8, result_ready=0.8)
    await bench.reset(settle=0)
    codewords = []
    for n in range(3 * channels):
        cw = Codeword(rng, 3000 + n, 0.002)
        codewords.append(cw)
        bench.add(n % channels, cw)
    await bench.run(len(codewords), 20000)
    dut._log.info(f"after reset: {len(bench.done)} results, {bench.errors} mismatches")
    assert bench.errors == 0
