"""anf_dec_arb with the sources level 1, recovery and the rebuild produce."""

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

WATCHDOG_US = 500
ROWS = 8
ROW_W = 1035
RESULT_W = 246
# Result bits below the descriptor, then descriptor bits below stg_slot and owner
RESULT_DESC_SHIFT = 2 + 14 + 5 + 128
RESULT_SLOT_SHIFT = RESULT_DESC_SHIFT + 2 + 32 + 32 + 3
RESULT_OWNER_SHIFT = RESULT_SLOT_SHIFT + 6 + 10
RESULT_PEER_BIT = RESULT_DESC_SHIFT
KEY_W = 8


def pack_row(slot, index, row, data):
    return (slot << 1029) | (index << 1027) | (row << 1024) | data


def pack_result(slot, index, marker, peer=0, owner=0):
    return ((owner << RESULT_OWNER_SHIFT) | (slot << RESULT_SLOT_SHIFT) | (index << (RESULT_SLOT_SHIFT - 2))
            | (peer << RESULT_PEER_BIT) | marker)


def unpack_row(value):
    return (value >> 1029) & 0x3F, (value >> 1027) & 3, (value >> 1024) & 7, value & ((1 << 1024) - 1)


def unpack_result(value):
    return ((value >> RESULT_SLOT_SHIFT) & 0x3F, (value >> (RESULT_SLOT_SHIFT - 2)) & 3,
            (value >> RESULT_PEER_BIT) & 1, (value >> RESULT_OWNER_SHIFT) & 0x3FF)


def idle_peer_ports(dut):
    dut.claim_valid.value = 0
    dut.claim_key.value = 0
    dut.peer_wr_ready.value = 1
    dut.peer_result_ready.value = 1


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
    idle_peer_ports(dut)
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


class PeerSource:
    """Codewords of one source, some of them peers of a claimed codeword. A peer
    packet carries the claimed slot and index, and its result has desc.peer set.
    A source that cannot carry peers sends claimed keys as ordinary codewords,
    as the rebuild does with its own output."""

    def __init__(self, rng, number, codewords, claims, peer_capable):
        self.rng = rng
        self.packets = []
        for serial in range(codewords):
            peer = peer_capable and rng.random() < 0.5
            claimed = not peer_capable and rng.random() < 0.5
            if peer or claimed:
                owner = int(rng.integers(0, claims))
                slot, index = 48 + owner, owner & 3
            else:
                owner = 0
                slot, index = (number * 16 + serial // 4) & 0x2F, serial & 3
            with_rows = rng.random() >= 0.3
            data = [int(rng.integers(0, 1 << 62)) for _ in range(ROWS)] if with_rows else []
            rows = [pack_row(slot, index, row, value) for row, value in enumerate(data)]
            result = pack_result(slot, index, number * 1000 + serial, int(peer), owner)
            self.packets.append({"rows": rows, "result": result, "peer": peer, "owner": owner,
                                 "key": (slot, index), "data": data, "marker": number * 1000 + serial})
        self.row_position = 0
        self.packet_position = 0

    def offer_row(self):
        if self.packet_position >= len(self.packets) or self.rng.random() < 0.2:
            return None
        packet = self.packets[self.packet_position]
        if self.row_position < len(packet["rows"]):
            return packet["rows"][self.row_position]
        return None

    def offer_result(self):
        if self.packet_position >= len(self.packets) or self.rng.random() < 0.2:
            return None
        packet = self.packets[self.packet_position]
        if self.row_position < len(packet["rows"]):
            return None
        return packet["result"]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def test_peer_steering(dut):
    """Packets of claimed codewords from peer sources go to the rebuild, with their
    claim as context, and every other packet goes to staging."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(19)
    sources = len(dut.in_wr_valid)
    claims = len(dut.claim_valid)
    peer_sources = int(os.environ.get("DEC_ARB_PEER_SOURCES", str((1 << sources) - 1)))
    dut._log.info("%d sources, %d claims, peer sources 0b%s", sources, claims, format(peer_sources, "b"))
    feeds = [PeerSource(rng, number, 80, claims, bool(peer_sources >> number & 1)) for number in range(sources)]

    dut.rst_n.value = 0
    dut.in_wr_valid.value = 0
    dut.in_result_valid.value = 0
    dut.out_wr_ready.value = 0
    dut.out_result_ready.value = 0
    idle_peer_ports(dut)
    dut.claim_valid.value = (1 << claims) - 1
    dut.claim_key.value = sum(((48 + claim) << 2 | (claim & 3)) << (KEY_W * claim) for claim in range(claims))
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    offered_rows = [None] * sources
    offered_results = [None] * sources
    staged_rows, staged_results, peer_rows, peer_results = [], [], [], []
    total = sum(len(feed.packets) for feed in feeds)
    cycle = 0
    while len(staged_results) + len(peer_results) < total:
        await RisingEdge(dut.clk)
        cycle += 1
        assert cycle < 60_000, f"{len(staged_results) + len(peer_results)} of {total} results after {cycle} cycles"
        valid_rows, valid_results, row_bus, result_bus = 0, 0, 0, 0
        for number, feed in enumerate(feeds):
            if offered_rows[number] is None:
                offered_rows[number] = feed.offer_row()
            if offered_results[number] is None:
                offered_results[number] = feed.offer_result()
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
        dut.peer_wr_ready.value = int(rng.random() < 0.8)
        dut.peer_result_ready.value = int(rng.random() < 0.8)
        await ReadOnly()
        row_ready = int(dut.in_wr_ready.value)
        result_ready = int(dut.in_result_ready.value)
        for number, feed in enumerate(feeds):
            if valid_rows >> number & 1 and row_ready >> number & 1:
                feed.row_position += 1
                offered_rows[number] = None
            if valid_results >> number & 1 and result_ready >> number & 1:
                feed.packet_position += 1
                feed.row_position = 0
                offered_results[number] = None
                offered_rows[number] = None
        assert not (int(dut.out_wr_valid.value) and int(dut.peer_wr_valid.value)), "row offered to both sides"
        if int(dut.out_wr_valid.value) and int(dut.out_wr_ready.value):
            staged_rows.append(unpack_row(int(dut.out_wr.value)))
        if int(dut.peer_wr_valid.value) and int(dut.peer_wr_ready.value):
            peer_rows.append(unpack_row(int(dut.peer_wr.value)) + (int(dut.peer_wr_context.value),))
        if int(dut.out_result_valid.value) and int(dut.out_result_ready.value):
            staged_results.append(int(dut.out_result.value))
        if int(dut.peer_result_valid.value) and int(dut.peer_result_ready.value):
            peer_results.append(int(dut.peer_result.value))

    # Each side gets exactly its packets, rows whole and in order
    expected_staged = [p for feed in feeds for p in feed.packets if not p["peer"]]
    expected_peer = [p for feed in feeds for p in feed.packets if p["peer"]]
    marker_mask = (1 << 20) - 1
    assert sorted(r & marker_mask for r in staged_results) == sorted(p["marker"] for p in expected_staged), \
        "staging results differ"
    assert sorted(r & marker_mask for r in peer_results) == sorted(p["marker"] for p in expected_peer), \
        "peer results differ"
    for result in peer_results:
        assert unpack_result(result)[2] == 1, "result without desc.peer on the peer side"
    for rows, side in ((staged_rows, "staging"), (peer_rows, "peer")):
        assert len(rows) % ROWS == 0, f"{side}: {len(rows)} rows"
        for start in range(0, len(rows), ROWS):
            group = rows[start:start + ROWS]
            assert len({(r[0], r[1]) for r in group}) == 1 and [r[2] for r in group] == list(range(ROWS)), \
                f"{side}: rows {start} to {start + ROWS - 1} interleave codewords"
    for slot, index, _, _, context in peer_rows:
        assert (slot, index) == (48 + context, context & 3), f"peer row of {(slot, index)} sent as context {context}"
    peer_data = sorted(tuple(p["data"]) for p in expected_peer if p["data"])
    got_data = sorted(tuple(r[3] for r in peer_rows[start:start + ROWS]) for start in range(0, len(peer_rows), ROWS))
    assert got_data == peer_data, "peer row data differ"
    dut._log.info("%d packets to staging, %d to the rebuild in %d cycles", len(staged_results), len(peer_results), cycle)
