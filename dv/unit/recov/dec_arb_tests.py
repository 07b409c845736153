"""anf_dec_arb with two sources of the kinds level 1 and recovery produce."""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

WATCHDOG_US = 500
ROWS = 8
ROW_W = 1035
RESULT_W = 245
RESULT_SLOT_SHIFT = 149 + 68


def pack_row(slot, index, row, data):
    return (slot << 1029) | (index << 1027) | (row << 1024) | data


def pack_result(slot, index, marker):
    return (slot << RESULT_SLOT_SHIFT) | (index << (RESULT_SLOT_SHIFT - 2)) | marker


class Source:
    """Codewords in order. With overlap, the rows of the next codeword may start
    before the result of the previous one, as the level-1 output does."""

    def __init__(self, rng, number, codewords, overlap, failure_rate):
        self.rng = rng
        self.number = number
        self.overlap = overlap
        self.rows = []
        self.results = []
        self.expected = []
        for serial in range(codewords):
            slot, index = (number * 32 + serial // 4) & 0x3F, serial & 3
            with_rows = rng.random() >= failure_rate
            data = [int(rng.integers(0, 1 << 62)) for _ in range(ROWS)] if with_rows else []
            self.expected.append(((slot, index), data))
            lag = int(rng.integers(0, 6)) if overlap else 0
            self.rows += [(slot, index, row, value) for row, value in enumerate(data)]
            self.results.append((slot, index, len(self.rows), lag))
        self.row_position = 0
        self.result_position = 0
        self.row_taken_at = {}

    def rows_left(self):
        return self.row_position < len(self.rows)

    def offer_row(self):
        if not self.rows_left() or self.rng.random() < 0.2:
            return None
        slot, index, row, value = self.rows[self.row_position]
        pending = self.pending_result()
        if row == 0 and not self.overlap and pending is not None and pending[2] <= self.row_position:
            return None
        return pack_row(slot, index, row, value)

    def pending_result(self):
        if self.result_position < len(self.results):
            return self.results[self.result_position]
        return None

    def offer_result(self, cycle):
        result = self.pending_result()
        if result is None:
            return None
        slot, index, rows_before, lag = result
        if self.row_position < rows_before:
            return None
        ready_at = self.row_taken_at.get(rows_before, 0) + lag
        if cycle < ready_at:
            return None
        return pack_result(slot, index, self.number)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_merge(dut):
    """Rows of one codeword stay together and every result follows its own rows."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(7)
    sources = [Source(rng, 0, 120, overlap=True, failure_rate=0.0),
               Source(rng, 1, 60, overlap=False, failure_rate=0.4)]
    dut.rst_n.value = 0
    dut.in_wr_valid.value = 0
    dut.in_result_valid.value = 0
    dut.out_wr_ready.value = 0
    dut.out_result_ready.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    offered_rows = [None, None]
    offered_results = [None, None]
    out_rows = []
    out_results = []
    cycle = 0
    total = sum(len(source.results) for source in sources)
    while len(out_results) < total:
        await RisingEdge(dut.clk)
        cycle += 1
        assert cycle < 40_000, f"{len(out_results)} of {total} results after {cycle} cycles"
        valid_rows, valid_results = 0, 0
        row_bus, result_bus = 0, 0
        for number, source in enumerate(sources):
            if offered_rows[number] is None:
                offered_rows[number] = source.offer_row()
            if offered_results[number] is None:
                offered_results[number] = source.offer_result(cycle)
            if offered_rows[number] is not None:
                valid_rows |= 1 << number
                row_bus |= offered_rows[number] << (ROW_W * number)
            if offered_results[number] is not None:
                valid_results |= 1 << number
                result_bus |= offered_results[number] << (RESULT_W * number)
        dut.in_wr_valid.value = valid_rows
        dut.in_wr.value = row_bus
        dut.in_result_valid.value = valid_results
        dut.in_result.value = result_bus
        dut.out_wr_ready.value = int(rng.random() < 0.7)
        dut.out_result_ready.value = int(rng.random() < 0.7)
        await ReadOnly()
        row_ready = int(dut.in_wr_ready.value)
        result_ready = int(dut.in_result_ready.value)
        for number, source in enumerate(sources):
            if valid_rows >> number & 1 and row_ready >> number & 1:
                source.row_position += 1
                source.row_taken_at[source.row_position] = cycle
                offered_rows[number] = None
            if valid_results >> number & 1 and result_ready >> number & 1:
                source.result_position += 1
                offered_results[number] = None
        if int(dut.out_wr_valid.value) and int(dut.out_wr_ready.value):
            value = int(dut.out_wr.value)
            out_rows.append(((value >> 1029) & 0x3F, (value >> 1027) & 3, (value >> 1024) & 7,
                             value & ((1 << 1024) - 1)))
        if int(dut.out_result_valid.value) and int(dut.out_result_ready.value):
            value = int(dut.out_result.value)
            out_results.append((len(out_rows), (value >> RESULT_SLOT_SHIFT) & 0x3F,
                                (value >> (RESULT_SLOT_SHIFT - 2)) & 3))

    # Rows come in whole codewords, results after their rows
    groups = {}
    for start in range(0, len(out_rows), ROWS):
        group = out_rows[start:start + ROWS]
        keys = {(slot, index) for slot, index, _, _ in group}
        assert len(keys) == 1 and [row for _, _, row, _ in group] == list(range(ROWS)), \
            f"rows {start} to {start + ROWS - 1} interleave codewords"
        groups[keys.pop()] = ([data for _, _, _, data in group], start + ROWS)
    for number, source in enumerate(sources):
        for key, data in source.expected:
            ends = [rows for rows, slot, index in out_results if (slot, index) == key]
            assert len(ends) == 1, f"source {number} codeword {key}: {len(ends)} results"
            if data:
                assert key in groups and groups[key][0] == data, f"codeword {key}: rows differ"
                assert ends[0] >= groups[key][1], f"codeword {key}: result before its last row"
            else:
                assert key not in groups, f"codeword {key}: rows for a result without rows"
    dut._log.info("%d rows and %d results merged in %d cycles", len(out_rows), len(out_results), cycle)
