"""Decoder core against the bit-exact model."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import bf_common as bc

# Simulated-time watchdog, about two and a half times the longest passing test
WATCHDOG_US = 300

CODEWORDS = int(os.environ.get("BF_DEC_CODEWORDS", "100"))
RATES = (0.0, 0.001, 0.002, 0.003, 0.004, 0.006)


async def reset(dut):
    dut.rst_n.value = 0
    dut.iteration_limit.value = 16
    dut.load_valid.value = 0
    dut.load_group.value = 0
    dut.load_data.value = 0
    dut.load_tag.value = 0
    dut.syndrome_valid.value = 0
    dut.load_syndrome.value = 0
    dut.preempt.value = 0
    dut.unload_start.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


def packed_syndrome(raw):
    """Syndrome of the raw bits, row r in bits 128 * r and up."""
    syndrome = np.zeros((bc.ldpc_bf.lm.ROWS, bc.ldpc_bf.Z), dtype=np.uint8)
    groups = np.asarray(raw, dtype=np.uint8).reshape(bc.ldpc_bf.lm.COLUMNS, bc.ldpc_bf.Z)
    for g in range(bc.GROUPS):
        bc.ldpc_bf._update(syndrome, groups[g * 8:(g + 1) * 8], g)
    return sum(bc.crc.bits_to_int(syndrome[r]) << (128 * r) for r in range(syndrome.shape[0]))


async def decode_one(dut, raw, tag=0):
    """Load, wait, unload. Return (converged, iterations, errors, word, decode cycles)."""
    while True:
        await ReadOnly()
        if int(dut.load_ready.value):
            break
        await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    for g, value in enumerate(bc.groups_of(raw)):
        dut.load_valid.value = 1
        dut.load_group.value = g
        dut.load_data.value = value
        dut.load_tag.value = tag
        await RisingEdge(dut.clk)
    dut.load_valid.value = 0
    dut.syndrome_valid.value = 1
    dut.load_syndrome.value = packed_syndrome(raw)
    await RisingEdge(dut.clk)
    dut.syndrome_valid.value = 0
    cycles = 0
    while True:
        await ReadOnly()
        if int(dut.finished.value):
            break
        await RisingEdge(dut.clk)
        cycles += 1
        assert cycles < 400, "decoder never finished"
    converged = int(dut.converged.value)
    iterations = int(dut.iterations.value)
    assert int(dut.finished_tag.value) == tag, "finished codeword carries another tag"
    await RisingEdge(dut.clk)
    dut.unload_start.value = 1
    await RisingEdge(dut.clk)
    dut.unload_start.value = 0
    groups = {}
    errors = None
    while errors is None:
        await ReadOnly()
        if int(dut.unload_valid.value):
            groups[int(dut.unload_group.value)] = int(dut.unload_data.value)
        if int(dut.unload_done.value):
            errors = int(dut.errors.value)
        await RisingEdge(dut.clk)
    word = np.concatenate([bc.crc.int_to_bits(groups[g], bc.GROUP_BITS) for g in range(bc.GROUPS)])
    return converged, iterations, errors, word, cycles


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def bit_exact(dut):
    """Match iterations, error count and output bits of the model."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await reset(dut)
    rng = np.random.default_rng(11)
    mismatches = 0
    stats = {}
    for n in range(CODEWORDS):
        rate = RATES[n % len(RATES)]
        ppa = bc.make_ppa(int(rng.integers(0, 4096)), int(rng.integers(0, 1536)), n & 1, (n >> 1) & 3, n & 63)
        word, _ = bc.make_codeword(rng, ppa, n & 3, int(rng.integers(0, 1 << 32)), n)
        raw = bc.add_errors(rng, word, rate)
        expect = bc.ldpc_bf.decode(raw)
        converged, iterations, errors, got, cycles = await decode_one(dut, raw, n & 31)
        ok = (converged == expect.converged and iterations == expect.iterations
              and errors == expect.errors and bool((got == expect.word).all()))
        if not ok:
            mismatches += 1
            dut._log.error(f"codeword {n} rate {rate}: rtl conv {converged} it {iterations} err {errors}"
                           f" | model {expect}")
        s = stats.setdefault(rate, [0, 0, 0])
        s[0] += 1
        s[1] += converged
        s[2] += iterations
        if n % 50 == 49:
            dut._log.info(f"{n + 1} codewords, {mismatches} mismatches")
    for rate, (count, conv, its) in sorted(stats.items()):
        dut._log.info(f"rate {rate}: {count} codewords, {conv} converged, average iterations {its / count:.2f}")
    assert mismatches == 0, f"{mismatches} codewords differ from the model"
