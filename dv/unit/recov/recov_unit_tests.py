"""anf_recov with anf_ms against the Python encoder, randomizer and min-sum model."""

import os
import sys
import zlib

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", "models")))

import channel  # noqa: E402
import crc  # noqa: E402
import ldpc_enc  # noqa: E402
import ldpc_ms  # noqa: E402
import randomizer  # noqa: E402

# Simulated-time watchdog per test
WATCHDOG_US = 2000

DEC_OK, DEC_FAIL, DEC_CRC, DEC_TAG = 0, 1, 2, 3
STATUS_NAMES = ("OK", "FAIL", "CRC", "TAG")
RC_HOST, RC_GC, RC_RECOV = 0, 1, 2
TBL_LLR = 7
CW_BITS = 9216
INFO_BITS = 8320
RAW_ROWS = 9
ROW_BITS = 1024
STG_ROWS = 8

# Packed layouts, most significant field first
DESC = [("rclass", 2), ("owner", 10), ("op", 10), ("stg_slot", 6), ("cw_index", 2), ("lpn", 32),
        ("ppa", 32), ("parity", 1), ("raw_only", 1), ("peer", 1)]
FAIL = [("desc", DESC), ("status", 2), ("errors", 14), ("iterations", 5)]
ROW = [("data", ROW_BITS), ("last", 1)]
READ = [("desc", DESC), ("offset_valid", 1), ("offset", 4)]
STG_WR = [("stg_slot", 6), ("cw_index", 2), ("row", 3), ("data", ROW_BITS)]
RESULT = [("desc", DESC), ("status", 2), ("errors", 14), ("iterations", 5), ("tag", 128)]
TBL_WR = [("table_id", 4), ("index", 16), ("data", 64)]
TBL_RD = [("table_id", 4), ("index", 16)]

# Hard LLR table entries 8 and 9, and the default offset and limit
HARD_LLR = (8, -8)
LLR_RESET_SIGMA = 0.444
OFFSET = 1
MAX_ITER = 20
# Cycles between two decodes on one decoder: the raw rows in and the result out
DECODE_GAP = 400

# Recovery steps and the testbench read levels: step k is the signed offset k - 8
STEP_LEVEL2, STEP_SWEEP, STEP_SOFT, STEP_REBUILD = 1, 2, 4, 8
OFFSET_STEPS = 16
DEFAULT_VALUE = 0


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


def make_ppa(block, page, plane, slot, die):
    return (block << 20) | (page << 9) | (plane << 8) | (slot << 6) | die


def seed_of(ppa, cw_index):
    return randomizer.seed(ppa & 0x3F, (ppa >> 20) & 0xFFF, (ppa >> 9) & 0x7FF, (ppa >> 8) & 1,
                           ((ppa >> 6) & 3) * 4 + cw_index)


def llr_table(sigma=None):
    """Hard entries for the bit-flip channel, the quantized voltage-channel table with sigma."""
    if sigma is not None:
        return channel.quantize(channel.tv_table(sigma))
    table = [0] * 10
    table[8], table[9] = HARD_LLR
    return table


def sweep_reads(setting):
    return OFFSET_STEPS if setting == 0 or setting > OFFSET_STEPS else setting


class Codeword:
    """One failed codeword, its raw bits and the outcome the models expect."""

    def __init__(self, rng, ident, errors, kind="data", rclass=RC_HOST, parity_columns=False, sigma=None,
                 shift=0):
        self.ident = ident
        self.kind = kind
        ppa = make_ppa(int(rng.integers(0, 4096)), int(rng.integers(0, 1536)), int(rng.integers(0, 2)),
                       int(rng.integers(0, 4)), int(rng.integers(0, 64)))
        cw_index = ident & 3
        lpn = int(rng.integers(0, 1 << 32))
        self.user = rng.integers(0, 256, 1024, dtype=np.uint8).tobytes()
        tag = ldpc_enc.make_tag(self.user, lpn, cw_index, int(rng.integers(0, 1 << 40)))
        if kind == "crc":
            tag = tag[:12] + bytes([tag[12] ^ 0x21]) + tag[13:]
        plain = ldpc_enc.info_bits(self.user, tag)
        self.seed = seed_of(ppa, cw_index)
        self.word = ldpc_enc.encode(randomizer.apply(plain, self.seed))
        self.raw = self.word.copy()
        self.voltages = None
        self.shift = shift
        if sigma is not None:
            self.voltages = channel.cell_voltages(self.word, sigma, rng)
            self.raw = self.read_bits(0, 0)
        elif parity_columns:
            flips = INFO_BITS + rng.choice(CW_BITS - INFO_BITS, size=errors, replace=False)
        else:
            flips = rng.choice(CW_BITS, size=errors, replace=False)
        if sigma is None:
            self.raw[flips] ^= 1
        self.desc = {"rclass": rclass, "owner": int(rng.integers(0, 1024)), "op": int(rng.integers(0, 1024)),
                     "stg_slot": (ident >> 2) & 0x3F, "cw_index": cw_index,
                     "lpn": lpn ^ (0x100 if kind == "tag" else 0), "ppa": ppa, "parity": int(kind == "parity"),
                     "raw_only": 0, "peer": 0}
        self.key = (self.desc["stg_slot"], cw_index)

    def read_bits(self, offset_valid, offset):
        """Raw bits of a read: the stored error pattern, or a voltage-channel read at the step's level."""
        if self.voltages is None:
            return self.raw
        value = offset - 8 if offset_valid else DEFAULT_VALUE
        return channel.compare(self.voltages, channel.STROBE_STEP * (value - self.shift))

    def rows(self, bits=None):
        bits = self.raw if bits is None else bits
        return [crc.bits_to_int(bits[r * ROW_BITS:(r + 1) * ROW_BITS]) for r in range(RAW_ROWS)]

    def header(self, desc=None):
        return pack(FAIL, {"desc": desc or self.desc, "status": DEC_FAIL, "errors": 0, "iterations": 16})

    def expect(self, decoded, level2=True, peer=False):
        """Status, rows, errors, iterations and tag from the min-sum model's decision."""
        if not level2:
            return {"status": DEC_FAIL, "rows": None, "errors": 0, "iterations": 0, "tag": 0}
        bits, converged, iterations, errors = decoded
        plain = randomizer.apply(bits[:INFO_BITS], self.seed)
        data = crc.bits_to_bytes(plain)
        user, tag = data[:1024], data[1024:]
        lpn, index, _, tag_crc = ldpc_enc.parse_tag(tag)
        # A data codeword at its iteration limit is delivered when CRC and tag pass
        if self.desc["parity"]:
            status = DEC_OK if converged else DEC_FAIL
        elif zlib.crc32(user + tag[:12]) != tag_crc:
            status = DEC_CRC if converged else DEC_FAIL
        elif not peer and (lpn != self.desc["lpn"] or index != self.desc["cw_index"]):
            status = DEC_TAG if converged else DEC_FAIL
        else:
            status = DEC_OK
        rows = None
        if status == DEC_OK:
            rows = [int.from_bytes(user[r * 128:(r + 1) * 128], "little") for r in range(STG_ROWS)]
        return {"status": status, "rows": rows, "errors": errors, "iterations": iterations,
                "tag": int.from_bytes(tag, "little")}


def model_decode(codewords, max_iter=MAX_ITER):
    hard = np.array([c.raw for c in codewords], dtype=np.uint8)
    out = ldpc_ms.decode(hard, None, None, False, llr_table(), OFFSET, max_iter)
    bits, converged, iterations, errors = out.bits, out.converged, out.iterations, out.errors
    return [(bits[i], bool(converged[i]), int(iterations[i]), int(errors[i])) for i in range(len(codewords))]


def ladder(codeword, steps, sweep_setting=16, table=None, faults=(), fresh=False):
    """Reads, final outcome and step counts that the recovery ladder gives for one codeword,
    from the channel and min-sum models. faults are the indexes of reads that time out."""
    table = llr_table() if table is None else table
    reads = []
    counts = {"sweep": 0, "soft": 0}
    outcome = {"reads": reads, "counts": counts, "kind": None}

    def issue(offset_valid, offset):
        reads.append((offset_valid, offset))
        if len(reads) - 1 in faults:
            return None
        return codeword.read_bits(offset_valid, offset)

    def decode(hard, low=None, high=None, level3=False):
        result = ldpc_ms.decode(hard[None, :], None if low is None else low[None, :],
                                None if high is None else high[None, :], level3, table, OFFSET, MAX_ITER)
        return codeword.expect((result.bits[0], bool(result.converged[0]), int(result.iterations[0]),
                                int(result.errors[0])))

    def finish(result, kind=None):
        outcome["expect"] = result
        outcome["kind"] = kind
        return outcome

    hard = codeword.raw
    if fresh:
        hard = issue(0, 0)
    last = None
    if steps & STEP_LEVEL2:
        last = None if hard is None else decode(hard)
        if last is not None and last["status"] == DEC_OK:
            return finish(last, "level2")
    calibrated = 0
    calibrated_read = None
    if steps & STEP_SWEEP:
        # Every offset read of the sweep is queued at once, so a timeout stops none of them
        counts["sweep"] += 1
        sweep = [issue(1, step) for step in range(sweep_reads(sweep_setting))]
        last = None
        if all(bits is not None for bits in sweep):
            calibrated = channel.sweep_calibrated_step(sweep)
            calibrated_read = issue(1, calibrated)
            if calibrated_read is not None:
                last = decode(calibrated_read)
                if last["status"] == DEC_OK:
                    return finish(last, "sweep")
        outcome["calibrated"] = calibrated
    if steps & STEP_SOFT:
        counts["soft"] += 1
        last = None
        hard = calibrated_read if calibrated_read is not None else issue(1, calibrated)
        if hard is not None:
            low = issue(1, max(calibrated - 1, 0))
            high = issue(1, min(calibrated + 1, OFFSET_STEPS - 1)) if low is not None else None
            if high is not None:
                last = decode(hard, low, high, True)
                if last["status"] == DEC_OK:
                    return finish(last, "soft")
    return finish(last if last is not None else codeword.expect(None, level2=False))


class Bench:
    def __init__(self, dut, rng, ready_rate=1.0, read_ready_rate=1.0):
        self.dut = dut
        self.rng = rng
        self.ready_rate = ready_rate
        self.read_ready_rate = read_ready_rate
        self.contexts = int(dut.contexts.value)
        self.decoders = int(dut.decoders.value)
        self.cycle = 0
        self.packets = []
        self.head_offered = None
        self.row_offered = None
        self.row_index = 0
        self.headers_taken = 0
        self.rows_taken = 0
        self.pending_reads = []
        self.last_due = {}
        self.in_flight = {}
        self.most_in_flight = {}
        self.most_codewords_reading = 0
        self.reads = []
        self.by_key = {}
        self.rows = {}
        self.results = []
        self.attempts = 0
        self.attempt_cycles = []
        self.successes = 0
        self.refresh = []
        self.read_delay = (20, 200)
        self.running = True
        self.errors = []
        self.read_faults = {}
        self.read_log = {}
        self.timeouts = []
        self.timeout_offered = None
        self.rebuilds = []
        self.rebuild_ends = []
        self.peer_fails = []
        self.peer_fail_timeouts = []
        self.peer_fail_rate = 1.0
        self.counts = {name: 0 for name in ("sweep_attempt", "sweep_success", "soft_attempt", "soft_success")}

    async def reset(self, cycles=4):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("tbl_wr_valid", "tbl_wr", "tbl_rd_valid", "tbl_rd", "fail_valid", "fail",
                     "fail_row_valid", "fail_row", "read_ready", "stg_wr_ready", "result_ready", "read_fail_valid",
                     "read_fail", "rebuild_ready", "rebuild_end_valid", "rebuild_end_context", "peer_fail_ready"):
            getattr(dut, name).value = 0
        dut.ms_offset.value = OFFSET
        dut.ms_hard_max_iter.value = MAX_ITER
        dut.ms_soft_max_iter.value = MAX_ITER
        dut.step_enable.value = STEP_LEVEL2
        dut.sweep_offsets.value = 16
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in ("fail_ready", "fail_row_ready", "read_valid", "stg_wr_valid", "result_valid",
                         "read_fail_ready", "rebuild_valid", "peer_fail_valid"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def write_table(self, table):
        dut = self.dut
        for index, value in enumerate(table):
            dut.tbl_wr_valid.value = 1
            dut.tbl_wr.value = pack(TBL_WR, {"table_id": TBL_LLR, "index": index, "data": value & 0x3F})
            await RisingEdge(dut.clk)
        dut.tbl_wr_valid.value = 0
        await RisingEdge(dut.clk)

    async def read_table(self, index):
        dut = self.dut
        dut.tbl_rd_valid.value = 1
        dut.tbl_rd.value = pack(TBL_RD, {"table_id": TBL_LLR, "index": index})
        await RisingEdge(dut.clk)
        dut.tbl_rd_valid.value = 0
        await ReadOnly()
        assert int(dut.tbl_rsp_valid.value) == 1, f"no answer to a read of LLR entry {index}"
        value = int(dut.tbl_rsp_data.value)
        await RisingEdge(dut.clk)
        return value

    def send(self, codeword, desc=None, gap=0, bits=None):
        self.by_key[codeword.key] = codeword
        self.packets.append((codeword.header(desc), codeword.rows(bits), gap))

    def time_out(self, codeword, desc=None):
        """A read of this codeword that failed by a die timeout."""
        self.by_key[codeword.key] = codeword
        self.timeouts.append(pack(DESC, desc or codeword.desc))

    def drive(self):
        dut = self.dut
        # Offer the next header and its rows together, after the packet's gap
        if self.head_offered is None and self.row_offered is None and self.packets:
            header, rows, gap = self.packets[0]
            if gap > 0:
                self.packets[0] = (header, rows, gap - 1)
            else:
                self.packets.pop(0)
                self.head_offered = header
                self.row_offered = rows
                self.row_index = 0
        dut.fail_valid.value = int(self.head_offered is not None)
        dut.fail.value = self.head_offered or 0
        if self.row_offered is not None:
            dut.fail_row_valid.value = 1
            dut.fail_row.value = pack(ROW, {"data": self.row_offered[self.row_index],
                                            "last": int(self.row_index == RAW_ROWS - 1)})
        else:
            dut.fail_row_valid.value = 0
        dut.stg_wr_ready.value = int(self.rng.random() < self.ready_rate)
        dut.result_ready.value = int(self.rng.random() < self.ready_rate)
        dut.read_ready.value = int(self.rng.random() < self.read_ready_rate)
        dut.rebuild_ready.value = int(self.rng.random() < self.read_ready_rate)
        dut.peer_fail_ready.value = int(self.rng.random() < self.peer_fail_rate)
        if self.timeout_offered is None and self.timeouts:
            self.timeout_offered = self.timeouts.pop(0)
        dut.read_fail_valid.value = int(self.timeout_offered is not None)
        dut.read_fail.value = self.timeout_offered or 0
        dut.rebuild_end_valid.value = int(bool(self.rebuild_ends))
        dut.rebuild_end_context.value = self.rebuild_ends[0] if self.rebuild_ends else 0

        # Answer recovery reads after their delay, or fail them as a die timeout would
        due = [entry for entry in self.pending_reads if entry[0] <= self.cycle]
        for entry in due:
            self.pending_reads.remove(entry)
            _, codeword, desc, read, index = entry
            self.in_flight[codeword.key] -= 1
            if not self.in_flight[codeword.key]:
                del self.in_flight[codeword.key]
            if index in self.read_faults.get(codeword.key, ()):
                self.timeouts.append(pack(DESC, desc))
            else:
                bits = codeword.read_bits(read["offset_valid"], read["offset"])
                self.packets.append((codeword.header(desc), codeword.rows(bits), 0))

    def sample(self):
        dut = self.dut
        if int(dut.fail_valid.value) and int(dut.fail_ready.value):
            self.head_offered = None
            self.headers_taken += 1
        if int(dut.fail_row_valid.value) and int(dut.fail_row_ready.value):
            assert self.head_offered is None, "row taken before its header"
            self.rows_taken += 1
            self.row_index += 1
            if self.row_index == RAW_ROWS:
                self.row_offered = None
        if int(dut.read_valid.value) and int(dut.read_ready.value):
            read = unpack(READ, int(dut.read.value))
            self.reads.append(read)
            desc = read["desc"]
            key = (desc["stg_slot"], desc["cw_index"])
            codeword = self.by_key.get(key)
            if codeword is None:
                self.errors.append(f"recovery read of unknown codeword {key}")
            else:
                log = self.read_log.setdefault(key, [])
                log.append((read["offset_valid"], read["offset"]))
                # A die serves the reads of one codeword in the order they were queued
                due = max(self.cycle + int(self.rng.integers(*self.read_delay)), self.last_due.get(key, 0) + 1)
                self.last_due[key] = due
                self.in_flight[key] = self.in_flight.get(key, 0) + 1
                self.most_in_flight[key] = max(self.most_in_flight.get(key, 0), self.in_flight[key])
                self.most_codewords_reading = max(self.most_codewords_reading, len(self.in_flight))
                self.pending_reads.append((due, codeword, desc, read, len(log) - 1))
        if int(dut.read_fail_valid.value) and int(dut.read_fail_ready.value):
            self.timeout_offered = None
        if int(dut.rebuild_valid.value) and int(dut.rebuild_ready.value):
            self.rebuilds.append((int(dut.rebuild_context.value), unpack(DESC, int(dut.rebuild_desc.value))))
        if int(dut.rebuild_end_valid.value):
            assert int(dut.rebuild_end_ready.value), "rebuild end not taken"
            self.rebuild_ends.pop(0)
        if int(dut.peer_fail_valid.value) and int(dut.peer_fail_ready.value):
            self.peer_fails.append(unpack(DESC, int(dut.peer_fail.value)))
            self.peer_fail_timeouts.append(int(dut.peer_fail_timeout.value))
        for name in self.counts:
            self.counts[name] += int(getattr(dut, name).value)
        if int(dut.stg_wr_valid.value) and int(dut.stg_wr_ready.value):
            row = unpack(STG_WR, int(dut.stg_wr.value))
            self.rows.setdefault((row["stg_slot"], row["cw_index"]), []).append((row["row"], row["data"]))
        if int(dut.result_valid.value) and int(dut.result_ready.value):
            self.results.append((self.cycle, unpack(RESULT, int(dut.result.value))))
        if int(dut.level2_attempt.value):
            self.attempts += 1
            self.attempt_cycles.append(self.cycle)
        self.successes += int(dut.level2_success.value)
        if int(dut.refresh_flag_valid.value):
            self.refresh.append(int(dut.refresh_flag.value))

    async def run(self):
        while self.running:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    async def wait_results(self, count, limit):
        start = self.cycle
        while len(self.results) < count:
            assert self.cycle - start < limit, f"{len(self.results)} of {count} results after {limit} cycles"
            await RisingEdge(self.dut.clk)
        for _ in range(4):
            await RisingEdge(self.dut.clk)

    def check(self, codewords, expected, kinds=None):
        """Compare every result and its rows with the expectation of its codeword. kinds names the
        step that delivers each codeword, level 2 by default."""
        assert not self.errors, self.errors
        by_key = {c.key: (c, e) for c, e in zip(codewords, expected)}
        assert len(self.results) == len(codewords), f"{len(self.results)} results for {len(codewords)}"
        seen = set()
        for _, result in self.results:
            desc = result["desc"]
            key = (desc["stg_slot"], desc["cw_index"])
            assert key in by_key and key not in seen, f"unexpected result for {key}"
            seen.add(key)
            codeword, want = by_key[key]
            assert desc == {**codeword.desc, "raw_only": 0}, f"{key}: result descriptor {desc}"
            assert result["status"] == want["status"], \
                f"{key}: status {STATUS_NAMES[result['status']]}, expected {STATUS_NAMES[want['status']]}"
            assert result["errors"] == want["errors"], f"{key}: errors {result['errors']}, model {want['errors']}"
            assert result["iterations"] == want["iterations"], \
                f"{key}: iterations {result['iterations']}, model {want['iterations']}"
            if want["status"] != DEC_FAIL:
                assert result["tag"] == want["tag"], f"{key}: tag differs"
            rows = self.rows.get(key, [])
            if want["rows"] is None:
                assert not rows, f"{key}: {len(rows)} rows written for a failure"
            else:
                assert [r for r, _ in rows] == list(range(STG_ROWS)), f"{key}: rows {[r for r, _ in rows]}"
                for index, (_, data) in enumerate(rows):
                    assert data == want["rows"][index], f"{key}: row {index} differs"
        kinds = kinds or ["level2" if e["status"] == DEC_OK else None for e in expected]
        delivered = kinds.count("level2")
        assert self.successes == delivered, f"{self.successes} level-2 success pulses for {delivered} deliveries"
        for kind in ("sweep", "soft"):
            assert self.counts[f"{kind}_success"] == kinds.count(kind), \
                f"{self.counts[f'{kind}_success']} {kind} success pulses, expected {kinds.count(kind)}"
        blocks = sorted((c.desc["ppa"] >> 20) & 0xFFF for c in codewords)
        assert sorted(self.refresh) == blocks, "refresh flags differ from the recovered codewords' blocks"


async def start(dut, seed, table=None, **kwargs):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(seed)
    bench = Bench(dut, rng, **kwargs)
    await bench.reset()
    await bench.write_table(table or llr_table())
    cocotb.start_soon(bench.run())
    return bench


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_llr_table(dut):
    """The table reads its reset values, entries written through the window read back,
    and higher indexes read zero."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(1)
    bench = Bench(dut, rng)
    await bench.reset()
    reset = [await bench.read_table(index) for index in range(10)]
    want = [value & 0x3F for value in channel.quantize(channel.tv_table(LLR_RESET_SIGMA))]
    assert reset == want, f"LLR table at reset {reset}, expected {want}"
    dut._log.info("LLR table at reset is the sigma %.3f table %s", LLR_RESET_SIGMA,
                  channel.quantize(channel.tv_table(LLR_RESET_SIGMA)))
    values = [int(v) for v in rng.integers(-32, 32, 10)]
    await bench.write_table(values)
    for index, value in enumerate(values):
        got = await bench.read_table(index)
        assert got == value & 0x3F, f"LLR entry {index} reads {got:#x}, written {value & 0x3F:#x}"
    for index in (10, 15, 0xFFFF):
        got = await bench.read_table(index)
        assert got == 0, f"LLR index {index} reads {got:#x}"
    dut._log.info("10 LLR entries read back, indexes 10, 15 and 65535 read zero")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_level2_outcomes(dut):
    """Corrections, decoder failures, CRC and tag mismatches and a parity codeword, with backpressure."""
    bench = await start(dut, 2, ready_rate=0.6)
    rng = bench.rng
    codewords = []
    for ident, errors in enumerate([0, 20, 45, 60, 75, 90]):
        codewords.append(Codeword(rng, ident, errors))
    codewords.append(Codeword(rng, 8, 30, kind="crc"))
    codewords.append(Codeword(rng, 9, 30, kind="tag"))
    codewords.append(Codeword(rng, 10, 30, kind="parity"))
    codewords.append(Codeword(rng, 11, 600))
    codewords.append(Codeword(rng, 12, 25, rclass=RC_GC))
    expected = [c.expect(d) for c, d in zip(codewords, model_decode(codewords))]
    dut._log.info("model outcomes: %s", [STATUS_NAMES[e["status"]] for e in expected])
    for codeword in codewords:
        bench.send(codeword, gap=int(rng.integers(0, 3000)))
    await bench.wait_results(len(codewords), 200_000)
    bench.check(codewords, expected)
    assert bench.attempts == len(codewords), f"{bench.attempts} attempts for {len(codewords)} codewords"
    # Time each decode from its start or from the previous result, whichever is later
    spans = []
    previous = 0
    for (done, _), begun in zip(bench.results, bench.attempt_cycles):
        spans.append(done - max(begun, previous))
        previous = done
    iterations = [result["iterations"] for _, result in bench.results]
    dut._log.info("%d results match the model, %d delivered, %d fresh reads", len(codewords), bench.successes,
                  len(bench.reads))
    dut._log.info("decode and delivery: %d to %d cycles (iterations %d to %d)", min(spans), max(spans),
                  min(iterations), max(iterations))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_level2_limit(dut):
    """Decodes that stop at the limit with the information right: data delivered, parity failed."""
    bench = await start(dut, 4, ready_rate=0.7)
    rng = bench.rng

    # Search parity-column error patterns for both cases at the limit, and one wrong decode
    wanted = {"data": 2, "parity": 1, "wrong": 1}
    found = {"data": 0, "parity": 0, "wrong": 0}
    codewords = []
    expected = []
    ident = 0
    while found != wanted and ident < 256:
        batch = [Codeword(rng, ident + i, 60, kind=("data", "parity")[i % 2], parity_columns=True)
                 for i in range(32)]
        ident += 32
        for codeword, decoded in zip(batch, model_decode(batch)):
            bits, converged, _, _ = decoded
            if converged:
                continue
            right = bool((bits[:INFO_BITS] == codeword.word[:INFO_BITS]).all())
            case = codeword.kind if right else "wrong"
            if found[case] < wanted[case]:
                found[case] += 1
                codewords.append(codeword)
                expected.append(codeword.expect(decoded))
    assert found == wanted, f"pattern search found {found} of {wanted}"
    dut._log.info("model outcomes at the limit: %s", [STATUS_NAMES[e["status"]] for e in expected])
    for codeword in codewords:
        bench.send(codeword, gap=int(rng.integers(0, 2000)))
    await bench.wait_results(len(codewords), 100_000)
    bench.check(codewords, expected)
    dut._log.info("%d results match the model, %d delivered at the limit", len(codewords), bench.successes)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_contexts_busy(dut):
    """More failures than contexts: the rest are queued and read again in arrival order."""
    bench = await start(dut, 3, ready_rate=0.8, read_ready_rate=0.5)
    rng = bench.rng
    count = 3 * bench.contexts + 2
    codewords = [Codeword(rng, ident, int(rng.integers(0, 50))) for ident in range(count)]
    expected = [c.expect(d) for c, d in zip(codewords, model_decode(codewords))]
    for codeword in codewords:
        bench.send(codeword, gap=int(rng.integers(0, 4)))
    await bench.wait_results(count, 400_000)
    bench.check(codewords, expected)

    # Fresh reads: the waiting requests in arrival order, each on its own context
    queued = codewords[bench.contexts:]
    assert len(bench.reads) == len(queued), f"{len(bench.reads)} fresh reads for {len(queued)} queued"
    for read, codeword in zip(bench.reads, queued):
        desc = read["desc"]
        want = {**codeword.desc, "rclass": RC_RECOV, "owner": desc["owner"], "raw_only": 1}
        assert desc == want, f"fresh read {desc} for {codeword.desc}"
        assert desc["owner"] < bench.contexts, f"fresh read names context {desc['owner']}"
        assert read["offset_valid"] == 0
    assert bench.attempts == count
    dut._log.info("%d codewords on %d contexts, %d fresh reads in arrival order", count, bench.contexts,
                  len(bench.reads))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_decoder_load(dut):
    """A burst of level-1 failures that fills every context, each decoded to the
    iteration limit: each decoder takes the next codeword as it comes free. The log gives
    each codeword's wait for a decoder, and the last result must come within one read's
    level-2 bound."""
    bench = await start(dut, 6)
    rng = bench.rng
    count = bench.contexts
    codewords = [Codeword(rng, ident, 600) for ident in range(count)]
    expected = [c.expect(d) for c, d in zip(codewords, model_decode(codewords))]
    started = bench.cycle
    for codeword in codewords:
        bench.send(codeword)
    await bench.wait_results(count, 400_000)
    bench.check(codewords, expected)
    decode = MAX_ITER * ldpc_ms.cycles_per_iteration()
    done = sorted(cycle - started for cycle, _ in bench.results)
    begun = sorted(cycle - started for cycle in bench.attempt_cycles)
    read_bound = 4 * decode
    rounds = -(-count // bench.decoders)
    dut._log.info("%d contexts, %d decoders, %d failures in one burst, each decoded for %d iterations (%d cycles)",
                  count, bench.decoders, count, MAX_ITER, decode)
    dut._log.info("decode starts after the burst: %s", begun)
    dut._log.info("results after the burst: %s", done)
    dut._log.info("last result %d cycles after the burst, %d decodes on each decoder at most; the level-2 bound of "
                  "one read (4 codewords) is %d cycles", done[-1], rounds, read_bound)
    assert done[-1] <= rounds * (decode + DECODE_GAP), \
        f"last result after {done[-1]} cycles, a decoder idled between decodes"
    assert done[-1] <= read_bound, f"last result after {done[-1]} cycles, over the level-2 bound {read_bound}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_level2_disabled(dut):
    """With every step disabled each failure gets DEC_FAIL without a decode or a read."""
    bench = await start(dut, 4)
    dut.step_enable.value = 0
    rng = bench.rng
    codewords = [Codeword(rng, ident, 10) for ident in range(bench.contexts + 3)]
    expected = [c.expect(None, level2=False) for c in codewords]
    for codeword in codewords:
        bench.send(codeword)
    await bench.wait_results(len(codewords), 20_000)
    bench.check(codewords, expected)
    assert bench.attempts == 0, f"{bench.attempts} decodes started with level 2 disabled"
    assert not bench.reads, f"{len(bench.reads)} reads with every step disabled"
    dut._log.info("%d failures returned DEC_FAIL without a decode", len(codewords))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_reset_mid_decode(dut):
    """A reset during a decode discards it, and the next failure decodes cleanly."""
    bench = await start(dut, 5)
    rng = bench.rng
    first = [Codeword(rng, ident, 70) for ident in range(bench.contexts + 2)]
    for codeword in first:
        bench.send(codeword)
    while bench.attempts == 0:
        await RisingEdge(dut.clk)
    for _ in range(300):
        await RisingEdge(dut.clk)
    bench.running = False
    await RisingEdge(dut.clk)
    dut._log.info("reset at cycle %d with %d results out", bench.cycle, len(bench.results))
    assert not bench.results, "a result left before the reset"
    await bench.reset(cycles=6)

    bench = Bench(dut, rng)
    await bench.write_table(llr_table())
    cocotb.start_soon(bench.run())
    second = [Codeword(rng, 100, 15)]
    expected = [c.expect(d) for c, d in zip(second, model_decode(second))]
    bench.send(second[0])
    await bench.wait_results(1, 20_000)
    for _ in range(2000):
        await RisingEdge(dut.clk)
    bench.check(second, expected)
    assert not bench.reads, "a fresh read left after the reset"
    dut._log.info("clean decode after reset: %s", STATUS_NAMES[bench.results[0][1]["status"]])


# Voltage-channel noise of the sweep and soft tests: 0.1% and 0.6% hard bit error rate at the
# cells' level. Level 2 on this code corrects little more than 0.1%.
SWEEP_SIGMA = 0.32
SOFT_SIGMA = 0.40

# The testbench offset step is 0.3 of the 1.0 level, so a window of 16 steps reaches past both cell
# distributions and its empty edge bins would be the valley. These windows stay between them.
SOFT_WINDOW = 7


def check_reads(bench, codewords, outcomes):
    """Every recovery read names its context and carries the steps the ladder model issues."""
    for read in bench.reads:
        desc = read["desc"]
        assert desc["rclass"] == RC_RECOV and desc["raw_only"] == 1 and desc["peer"] == 0, f"read {desc}"
        assert desc["owner"] < bench.contexts, f"read names context {desc['owner']}"
    for codeword, outcome in zip(codewords, outcomes):
        seen = bench.read_log.get(codeword.key, [])
        assert seen == outcome["reads"], f"{codeword.key}: reads {seen}, model {outcome['reads']}"


async def run_ladder(bench, codewords, limit):
    for codeword in codewords:
        bench.send(codeword, gap=int(bench.rng.integers(0, 200)))
    await bench.wait_results(len(bench.results) + len(codewords), limit)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sweep_valley(dut):
    """Level 2 fails on a read far from the cells' level, the sweep finds the valley and delivers."""
    table = llr_table(SWEEP_SIGMA)
    bench = await start(dut, 6, table=table, ready_rate=0.8, read_ready_rate=0.7)
    dut.step_enable.value = STEP_LEVEL2 | STEP_SWEEP
    rng = bench.rng
    codewords, outcomes = [], []

    # Run 7, 9 and 1 offset steps, each setting on its own batch
    for setting, shifts in ((7, (-5, -5, -4)), (9, (-4,)), (1, (-8,))):
        dut.sweep_offsets.value = setting
        batch = [Codeword(rng, 16 * len(codewords) + index, 0, sigma=SWEEP_SIGMA, shift=shift)
                 for index, shift in enumerate(shifts)]
        expected = [ladder(c, STEP_LEVEL2 | STEP_SWEEP, setting, table) for c in batch]
        dut._log.info("%d steps: shifts %s, model steps %s, outcomes %s", setting, list(shifts),
                      [o.get("calibrated", o["reads"][-1][1]) for o in expected],
                      [(o["kind"], STATUS_NAMES[o["expect"]["status"]]) for o in expected])
        await run_ladder(bench, batch, 400_000)
        codewords += batch
        outcomes += expected

    bench.check(codewords, [o["expect"] for o in outcomes], [o["kind"] for o in outcomes])
    check_reads(bench, codewords, outcomes)
    assert bench.counts["sweep_attempt"] == len(codewords)
    assert bench.counts["soft_attempt"] == 0

    # The offset reads of a sweep are queued together
    deepest = [bench.most_in_flight.get(c.key, 0) for c in codewords]
    dut._log.info("most reads in flight per codeword %s", deepest)
    assert max(deepest) >= 7, f"at most {max(deepest)} sweep reads of a codeword in flight"
    assert sum(o["kind"] == "sweep" for o in outcomes) >= 2, "the sweep should deliver most shifted codewords"
    dut._log.info("%d sweeps, %d reads, %d delivered by the sweep", len(codewords), len(bench.reads),
                  bench.counts["sweep_success"])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_sweep_overlap(dut):
    """With level 2 passed over, a burst that fills every context sweeps at once: each context
    queues all its offset reads, and the reads of different contexts wait at the same time."""
    table = llr_table(SWEEP_SIGMA)
    bench = await start(dut, 10, table=table, ready_rate=0.8, read_ready_rate=0.7)
    dut.step_enable.value = STEP_SWEEP
    setting = 7
    dut.sweep_offsets.value = setting
    rng = bench.rng
    codewords = [Codeword(rng, 4 * index, 0, sigma=SWEEP_SIGMA, shift=-5 + index % 2)
                 for index in range(bench.contexts)]
    outcomes = [ladder(c, STEP_SWEEP, setting, table) for c in codewords]
    for codeword in codewords:
        bench.send(codeword)
    await bench.wait_results(len(codewords), 400_000)
    bench.check(codewords, [o["expect"] for o in outcomes], [o["kind"] for o in outcomes])
    check_reads(bench, codewords, outcomes)
    deepest = [bench.most_in_flight.get(c.key, 0) for c in codewords]
    dut._log.info("most reads in flight per codeword %s, most codewords reading at once %d, outcomes %s",
                  deepest, bench.most_codewords_reading,
                  [(o["kind"], STATUS_NAMES[o["expect"]["status"]]) for o in outcomes])
    assert min(deepest) >= setting, f"a sweep had only {min(deepest)} of its {setting} reads in flight at once"
    assert bench.most_codewords_reading == bench.contexts, \
        f"at most {bench.most_codewords_reading} of {bench.contexts} contexts had reads in flight at once"


def find_soft_cases(rng, table, wanted, steps, shift, start_ident):
    """Voltage-channel codewords that the ladder model delivers by the soft re-read."""
    found = []
    ident = start_ident
    while len(found) < wanted and ident < start_ident + 40:
        codeword = Codeword(rng, ident, 0, sigma=SOFT_SIGMA, shift=shift)
        ident += 1
        outcome = ladder(codeword, steps, SOFT_WINDOW, table)
        if outcome["kind"] == "soft":
            found.append((codeword, outcome))
    assert len(found) == wanted, f"{len(found)} of {wanted} soft cases in {ident - start_ident} codewords"
    return found


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_soft_reread(dut):
    """Level 3 on the calibrated read and its two strobes, bit-exact against the min-sum model."""
    table = llr_table(SOFT_SIGMA)
    bench = await start(dut, 7, table=table, ready_rate=0.8)
    all_steps = STEP_LEVEL2 | STEP_SWEEP | STEP_SOFT
    dut.step_enable.value = all_steps
    dut.sweep_offsets.value = SOFT_WINDOW
    rng = bench.rng

    # After a sweep the soft step reuses its read at the calibrated step
    cases = find_soft_cases(rng, table, 2, all_steps, -5, 0)

    # Without the sweep the calibrated step is 0, so a shift of -8 puts it at the right level
    plain = find_soft_cases(rng, table, 1, STEP_LEVEL2 | STEP_SOFT, -8, 100)
    codewords = [c for c, _ in cases]
    outcomes = [o for _, o in cases]
    dut._log.info("model reads after the sweep: %s", [o["reads"][SOFT_WINDOW:] for o in outcomes])
    await run_ladder(bench, codewords, 600_000)
    dut.step_enable.value = STEP_LEVEL2 | STEP_SOFT
    await run_ladder(bench, [plain[0][0]], 200_000)
    codewords.append(plain[0][0])
    outcomes.append(plain[0][1])
    assert outcomes[-1]["reads"] == [(1, 0), (1, 0), (1, 1)], outcomes[-1]["reads"]

    bench.check(codewords, [o["expect"] for o in outcomes], [o["kind"] for o in outcomes])
    check_reads(bench, codewords, outcomes)
    assert bench.counts["soft_attempt"] == len(codewords)
    assert bench.counts["sweep_attempt"] == 2
    dut._log.info("%d soft re-reads delivered, iterations %s", bench.counts["soft_success"],
                  [r["iterations"] for _, r in bench.results])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_read_timeouts(dut):
    """A timed-out recovery read ends its step, a timed-out host read starts the ladder with a fresh read."""
    table = llr_table(SWEEP_SIGMA)
    bench = await start(dut, 8, table=table, read_ready_rate=0.6)
    all_steps = STEP_LEVEL2 | STEP_SWEEP | STEP_SOFT
    dut.step_enable.value = all_steps
    dut.sweep_offsets.value = 6
    rng = bench.rng

    # A sweep read, the valley re-read and a strobe read time out
    sweep_fault = Codeword(rng, 0, 0, sigma=SWEEP_SIGMA, shift=3)
    valley_fault = Codeword(rng, 4, 0, sigma=SWEEP_SIGMA, shift=-3)
    strobe_fault = Codeword(rng, 8, 0, sigma=SWEEP_SIGMA, shift=3)
    faults = {sweep_fault.key: {3}, valley_fault.key: {6}, strobe_fault.key: {8}}
    failing = [sweep_fault, valley_fault, strobe_fault]
    bench.read_faults.update(faults)
    outcomes = [ladder(c, all_steps, 6, table, faults=faults[c.key]) for c in failing]

    # A host read and a GC read that time out before level 1
    host = Codeword(rng, 12, 20)
    gc = Codeword(rng, 16, 30, rclass=RC_GC)
    fresh = [ladder(c, all_steps, 6, table, fresh=True) for c in (host, gc)]

    # Let the level-1 failures take their contexts before the queue fills
    for codeword in failing:
        bench.send(codeword)
    while bench.headers_taken < len(failing):
        await RisingEdge(dut.clk)
    bench.time_out(host)
    bench.time_out(gc)
    await bench.wait_results(5, 600_000)
    codewords = failing + [host, gc]
    outcomes += fresh
    dut._log.info("outcomes: %s", [(o["kind"], STATUS_NAMES[o["expect"]["status"]]) for o in outcomes])
    bench.check(codewords, [o["expect"] for o in outcomes], [o["kind"] for o in outcomes])
    check_reads(bench, codewords, outcomes)
    assert bench.counts["sweep_attempt"] == sum(o["counts"]["sweep"] for o in outcomes)
    assert bench.counts["soft_attempt"] == sum(o["counts"]["soft"] for o in outcomes)
    assert bench.attempts == 5, f"{bench.attempts} level-2 decodes"
    dut._log.info("%d reads, %d timed out, fresh reads of the host and GC codewords %s", len(bench.reads),
                  sum(len(f) for f in faults.values()), [bench.read_log[c.key][0] for c in (host, gc)])


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_rebuild_hooks(dut):
    """Hand-over to the rebuild, peer level-2 decodes, peer failures and the end of a rebuild."""
    bench = await start(dut, 9, ready_rate=0.8, read_ready_rate=0.5)
    dut.step_enable.value = STEP_LEVEL2 | STEP_REBUILD
    rng = bench.rng
    failed = Codeword(rng, 0, 600)
    bench.send(failed)
    while not bench.rebuilds:
        await RisingEdge(dut.clk)
    context, desc = bench.rebuilds[0]
    assert desc == failed.desc, f"rebuild request {desc}"
    assert context < bench.contexts
    dut._log.info("level 2 failed, rebuild offered context %d", context)

    # Peer raw reads decode at level 2 one at a time, without a tag check
    peers = [Codeword(rng, 4, 25), Codeword(rng, 8, 600), Codeword(rng, 12, 25, kind="tag"),
             Codeword(rng, 16, 20, kind="parity")]
    expected = []
    for peer in peers:
        peer.desc.update(rclass=RC_RECOV, owner=context, raw_only=1, peer=1)
        decoded = model_decode([peer])[0]
        expected.append(peer.expect(decoded, peer=True))
        bench.send(peer)
        await bench.wait_results(len(expected), 50_000)
    for peer, want, (_, result) in zip(peers, expected, bench.results):
        assert result["desc"] == peer.desc, f"peer result descriptor {result['desc']}"
        assert result["status"] == want["status"], \
            f"peer {peer.key}: {STATUS_NAMES[result['status']]}, model {STATUS_NAMES[want['status']]}"
        assert result["iterations"] == want["iterations"] and result["errors"] == want["errors"]
        rows = bench.rows.get(peer.key, [])
        if want["rows"] is None:
            assert not rows
        else:
            assert [data for _, data in rows] == want["rows"], f"peer {peer.key}: rows differ"
    assert [STATUS_NAMES[e["status"]] for e in expected] == ["OK", "FAIL", "OK", "OK"], expected

    # A peer that failed level 1 and a peer read that timed out go back to the rebuild
    peer_failed = Codeword(rng, 20, 300)
    peer_failed.desc.update(rclass=RC_RECOV, owner=context, peer=1)
    bench.send(peer_failed)
    peer_timeout = Codeword(rng, 24, 0)
    peer_timeout.desc.update(rclass=RC_RECOV, owner=context, peer=1)
    bench.time_out(peer_timeout)
    for _ in range(200):
        await RisingEdge(dut.clk)
    assert bench.peer_fails == [peer_failed.desc, peer_timeout.desc], bench.peer_fails
    assert bench.peer_fail_timeouts == [0, 1], "only the timed-out peer read is marked as a timeout"
    assert bench.rows_taken == 9 * (2 + len(peers)), f"{bench.rows_taken} rows taken"
    assert bench.attempts == 1 and bench.successes == 0
    assert bench.refresh == [(failed.desc["ppa"] >> 20) & 0xFFF], "the hand-over flags the superblock once"

    # The end of the rebuild frees the context: every context serves a new failure without a fresh read
    bench.rebuild_ends.append(context)
    for _ in range(10):
        await RisingEdge(dut.clk)
    dut.step_enable.value = STEP_LEVEL2
    later = [Codeword(rng, 32 + 4 * index, 20) for index in range(bench.contexts)]
    later_expected = [c.expect(d) for c, d in zip(later, model_decode(later))]
    for codeword in later:
        bench.send(codeword)
    await bench.wait_results(len(peers) + len(later), 200_000)
    assert not bench.reads, f"{len(bench.reads)} reads"
    assert [r["status"] for _, r in bench.results[len(peers):]] == [e["status"] for e in later_expected]
    assert len(bench.rebuilds) == 1
    dut._log.info("4 peer decodes (%s), 2 peer failures passed on, context %d freed and reused",
                  [STATUS_NAMES[e["status"]] for e in expected], context)
