"""Min-sum decoder against the bit-exact model."""

import math
import os
import sys

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

sys.path.insert(0, os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", "models")))

import ldpc_enc  # noqa: E402
import ldpc_ms  # noqa: E402

CODEWORDS = int(os.environ.get("MS_CODEWORDS", "300"))
BEAT = 256
IN_BEATS = 36
OUT_BEATS = 33
INFO_BITS = 8320
LLR_W = 6

# Read channel of the tests: cells at +1 (bit 0) and -1 (bit 1) with Gaussian
# noise, hard read at 0, strobes 0.3 below and above. The table is that
# channel's at a 1.2% raw bit error rate, four units per natural-log LLR.
STROBE = 0.3
SOFT_TABLE = [25, 6, 0, 0, 0, -6, 0, -25]
HARD_TABLE = [18, -18]
TABLE = SOFT_TABLE + HARD_TABLE


def pack_table(table):
    word = 0
    for k, value in enumerate(table):
        word |= (value & ((1 << LLR_W) - 1)) << (LLR_W * k)
    return word


def bits_to_int(bits):
    return int.from_bytes(np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes(), "little")


def int_to_bits(value, width):
    data = value.to_bytes((width + 7) // 8, "little")
    return np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little")[:width]


def sigma_for(crossover):
    """Noise that gives a hard-read bit error rate of crossover."""
    low, high = 1e-3, 10.0
    for _ in range(80):
        middle = 0.5 * (low + high)
        if 0.5 * math.erfc(1.0 / middle / math.sqrt(2.0)) < crossover:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


def make_codeword(rng):
    return ldpc_enc.encode(rng.integers(0, 2, INFO_BITS, dtype=np.uint8))


def soft_read(rng, word, crossover):
    voltage = 1.0 - 2.0 * word + sigma_for(crossover) * rng.standard_normal(word.size)
    return ((voltage < 0).astype(np.uint8), (voltage < -STROBE).astype(np.uint8),
            (voltage < STROBE).astype(np.uint8))


def hard_read(rng, word, crossover):
    return word ^ (rng.random(word.size) < crossover).astype(np.uint8), None, None


class Case:
    def __init__(self, hard, low, high, level3, offset, max_iter):
        self.hard = hard
        self.low = low if low is not None else np.zeros_like(hard)
        self.high = high if high is not None else np.zeros_like(hard)
        self.level3 = level3
        self.offset = offset
        self.max_iter = max_iter
        self.expect = None

    def predict(self):
        r = ldpc_ms.decode(self.hard[None], self.low[None], self.high[None], self.level3, TABLE,
                           self.offset, self.max_iter)
        self.expect = (r.bits[0], bool(r.converged[0]), int(r.iterations[0]), int(r.errors[0]))
        return self.expect


def predict_all(cases):
    """Run the model once per setting over the whole batch."""
    groups = {}
    for case in cases:
        groups.setdefault((case.offset, case.max_iter), []).append(case)
    for (offset, max_iter), group in groups.items():
        r = ldpc_ms.decode(np.stack([c.hard for c in group]), np.stack([c.low for c in group]),
                           np.stack([c.high for c in group]), np.array([c.level3 for c in group]), TABLE,
                           offset, max_iter)
        for k, case in enumerate(group):
            case.expect = (r.bits[k], bool(r.converged[k]), int(r.iterations[k]), int(r.errors[k]))


def make_cases(rng, count):
    cases = []
    for n in range(count):
        word = make_codeword(rng)
        level3 = n % 2 == 1
        if level3:
            crossover = float(rng.choice([0.006, 0.010, 0.012, 0.013, 0.016]))
            hard, low, high = soft_read(rng, word, crossover)
        else:
            crossover = float(rng.choice([0.0, 0.002, 0.004, 0.005, 0.006, 0.009]))
            hard, low, high = hard_read(rng, word, crossover)
        offset = int(rng.choice([0, 1, 2, 2, 3]))
        max_iter = int(rng.choice([20, 20, 20, 8, 3, 0]))
        cases.append(Case(hard, low, high, level3, offset, max_iter))
    return cases


def in_word(case, beat):
    span = slice(beat * BEAT, (beat + 1) * BEAT)
    word = int(case.level3) << (3 * BEAT + 1)
    word |= bits_to_int(case.hard[span]) << (2 * BEAT + 1)
    word |= bits_to_int(case.low[span]) << (BEAT + 1)
    word |= bits_to_int(case.high[span]) << 1
    word |= int(beat == IN_BEATS - 1)
    return word


def split_out(value):
    return {
        "errors": value & 0x3FFF,
        "iterations": (value >> 14) & 0x1F,
        "converged": (value >> 19) & 1,
        "last": (value >> 20) & 1,
        "data": value >> 21,
    }


class Bench:
    def __init__(self, dut, gap=0.0, stall=0.0, seed=1):
        self.dut = dut
        self.gap = gap
        self.stall = stall
        self.rng = np.random.default_rng(seed)

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        dut.in_valid.value = 0
        dut.in_data.value = 0
        dut.out_ready.value = 0
        dut.llr_table.value = pack_table(TABLE)
        dut.offset.value = 1
        dut.max_iter.value = 20
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def send(self, case):
        dut = self.dut
        dut.offset.value = case.offset
        dut.max_iter.value = case.max_iter
        for beat in range(IN_BEATS):
            while self.gap and self.rng.random() < self.gap:
                dut.in_valid.value = 0
                await RisingEdge(dut.clk)
            dut.in_valid.value = 1
            dut.in_data.value = in_word(case, beat)
            while True:
                await RisingEdge(dut.clk)
                if int(dut.in_ready.value):
                    break
        dut.in_valid.value = 0

    async def receive(self):
        """Collect one decision block. Returns (info bits, summary of the last beat, cycles)."""
        dut = self.dut
        beats = []
        cycles = 0
        dut.out_ready.value = 0
        await ReadOnly()
        if not int(dut.out_valid.value):
            await RisingEdge(dut.out_valid)
        await RisingEdge(dut.clk)
        while True:
            ready = not (self.stall and self.rng.random() < self.stall)
            dut.out_ready.value = int(ready)
            await ReadOnly()
            if ready and int(dut.out_valid.value):
                beats.append(split_out(int(dut.out_data.value)))
            await RisingEdge(dut.clk)
            cycles += 1
            assert cycles < 40000, "no decision block"
            if beats and beats[-1]["last"]:
                break
        dut.out_ready.value = 0
        assert len(beats) == OUT_BEATS, f"{len(beats)} output beats"
        assert all(not b["last"] for b in beats[:-1]), "last flag on an early beat"
        assert beats[-1]["data"] >> 128 == 0, "upper half of the last beat not zero"
        bits = np.concatenate([int_to_bits(b["data"], BEAT) for b in beats])[:INFO_BITS]
        return bits, beats[-1], cycles

    async def decode(self, case):
        sender = cocotb.start_soon(self.send(case))
        bits, summary, cycles = await self.receive()
        await sender
        return bits, summary, cycles


def compare(case, bits, summary):
    expect_bits, converged, iterations, errors = case.expect
    problems = []
    if summary["converged"] != int(converged):
        problems.append(f"converged {summary['converged']} model {int(converged)}")
    if summary["iterations"] != iterations:
        problems.append(f"iterations {summary['iterations']} model {iterations}")
    if summary["errors"] != errors:
        problems.append(f"errors {summary['errors']} model {errors}")
    wrong = int((bits != expect_bits[:INFO_BITS]).sum())
    if wrong:
        problems.append(f"{wrong} output bits differ")
    return problems


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def bit_exact(dut):
    """Codewords at levels 2 and 3 with random input gaps and output backpressure."""
    bench = Bench(dut, gap=0.2, stall=0.3, seed=7)
    await bench.start()
    rng = np.random.default_rng(2024)
    cases = make_cases(rng, CODEWORDS)
    dut._log.info(f"{len(cases)} codewords made, running the model")
    predict_all(cases)
    mismatches = 0
    stats = {}
    for n, case in enumerate(cases):
        bits, summary, _ = await bench.decode(case)
        problems = compare(case, bits, summary)
        if problems:
            mismatches += 1
            dut._log.error(f"codeword {n} level {3 if case.level3 else 2}: " + ", ".join(problems))
        key = (3 if case.level3 else 2, bool(case.expect[1]))
        stats[key] = stats.get(key, 0) + 1
        if n % 25 == 24:
            dut._log.info(f"{n + 1} codewords, {mismatches} mismatches")
    for (level, converged), count in sorted(stats.items()):
        dut._log.info(f"level {level}, {'converged' if converged else 'failed'}: {count} codewords")
    assert stats.get((2, False), 0) + stats.get((3, False), 0) > 0, "no failing codeword in the set"
    assert mismatches == 0, f"{mismatches} of {len(cases)} codewords differ from the model"


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def reset_mid_decode(dut):
    """Reset during load, decode and unload, each followed by a clean decode."""
    bench = Bench(dut, seed=3)
    await bench.start()
    rng = np.random.default_rng(99)
    word = make_codeword(rng)
    noisy = Case(*soft_read(rng, word, 0.016), True, 2, 20)
    clean = Case(*hard_read(rng, word, 0.004), False, 2, 20)
    clean.predict()
    for wait in (10, 400, 5000, 5500):
        sender = cocotb.start_soon(bench.send(noisy))
        dut.out_ready.value = 0
        for _ in range(wait):
            await RisingEdge(dut.clk)
        sender.cancel()
        dut._log.info(f"reset {wait} cycles after the first beat")
        await bench.reset(cycles=2)
        await ReadOnly()
        assert not int(dut.out_valid.value), "output valid after reset"
        assert int(dut.in_ready.value), "not ready for input after reset"
        await RisingEdge(dut.clk)
        bits, summary, _ = await bench.decode(clean)
        problems = compare(clean, bits, summary)
        assert not problems, ", ".join(problems)
        dut._log.info("clean decode after the reset matches the model")


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def heavy_backpressure(dut):
    """Output ready low nine cycles in ten, payload held."""
    bench = Bench(dut, gap=0.5, stall=0.9, seed=5)
    await bench.start()
    rng = np.random.default_rng(5)
    for n in range(6):
        word = make_codeword(rng)
        case = Case(*hard_read(rng, word, 0.006), False, 2, 20) if n % 2 == 0 else \
            Case(*soft_read(rng, word, 0.012), True, 2, 20)
        case.predict()
        bits, summary, _ = await bench.decode(case)
        problems = compare(case, bits, summary)
        assert not problems, f"codeword {n}: " + ", ".join(problems)
        dut._log.info(f"codeword {n} matches under backpressure")


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def schedule_and_worst_case(dut):
    """Cycles per iteration and the longest decode, load and unload included."""
    bench = Bench(dut, seed=1)
    await bench.start()
    rng = np.random.default_rng(1)
    word = make_codeword(rng)
    results = {}
    for limit in (1, 2, 20):
        case = Case(*hard_read(rng, word, 0.03), False, 2, limit)
        case.predict()
        assert not case.expect[1], "the worst-case codeword converged"
        start = get_sim_time("ns")
        bits, summary, _ = await bench.decode(case)
        cycles = int((get_sim_time("ns") - start) // 10)
        problems = compare(case, bits, summary)
        assert not problems, ", ".join(problems)
        results[limit] = cycles
        dut._log.info(f"limit {limit}: {cycles} cycles from the first input beat to the last output beat")
    per_iteration = results[2] - results[1]
    dut._log.info(f"cycles per iteration {per_iteration}, model schedule {ldpc_ms.cycles_per_iteration()}")
    dut._log.info(f"worst decode at 20 iterations: {results[20]} cycles, {results[20] / 600.0:.2f} us at 600 MHz")
    assert per_iteration == ldpc_ms.cycles_per_iteration()
