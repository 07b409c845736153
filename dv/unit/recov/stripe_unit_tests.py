"""anf_alloc_stripe against a Python model of the stripe record."""

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

WATCHDOG_US = 2000

STREAMS = 2
ACCS = 2
GROWN_ENTRIES = 64
TBL_BAD_DIE, TBL_GROWN = 0, 8
WORDLINES = 8

QUERY = [("block", 12), ("wordline", 10)]
INFO = [("members", 64), ("xored_out", 64), ("parity_die", 6), ("open", 1), ("written", 1),
        ("no_parity", 1)]
GROWN = [("block", 12), ("die", 6), ("xor_wordline", 10), ("first_wordline", 10), ("timeout", 1)]
TBL_WR = [("table_id", 4), ("index", 16), ("data", 64)]


def pack(layout, values):
    result = 0
    for name, size in layout:
        result = (result << size) | (values.get(name, 0) & ((1 << size) - 1))
    return result


def unpack(layout, value):
    result = {}
    shift = sum(size for _, size in layout)
    for name, size in layout:
        shift -= size
        result[name] = (value >> shift) & ((1 << size) - 1)
    return result


class Model:
    """Frozen rows, the grown-defect table slot by slot, and the streams' stripes."""

    def __init__(self, dies):
        self.dies = dies
        self.frozen = {}
        self.grown = [None] * GROWN_ENTRIES
        self.holding = [False] * STREAMS
        self.block = [0] * STREAMS
        self.written = [0] * STREAMS
        self.stripes = [[None] * ACCS for _ in range(STREAMS)]

    def drop_block(self, block):
        self.grown = [None if e is not None and e["block"] == block else e for e in self.grown]

    def insert(self, entry):
        free = [i for i, e in enumerate(self.grown) if e is None]
        if free:
            self.grown[free[0]] = entry

    def answer(self, block, wordline):
        everyone = (1 << self.dies) - 1
        excluded, xored = 0, 0
        for entry in self.grown:
            if entry is None or entry["block"] != block:
                continue
            if wordline >= entry["first_wordline"]:
                excluded |= 1 << entry["die"]
            elif wordline >= entry["xor_wordline"]:
                xored |= 1 << entry["die"]
        members = everyone & ~self.frozen.get(block, 0) & ~excluded
        xored &= members
        order = [d for d in range(self.dies) if members >> d & 1]
        parity = order[wordline % len(order)] if order else None
        no_parity = len(order) < 2 or (parity is not None and bool(xored >> parity & 1))
        is_open = any(s is not None and s == (block, wordline) for row in self.stripes for s in row)
        written = not any(self.holding[s] and self.block[s] == block and wordline >= self.written[s]
                          for s in range(STREAMS))
        answer = {"members": members, "open": int(is_open), "written": int(written),
                  "no_parity": int(no_parity)}
        if len(order) >= 2:
            answer["parity_die"] = parity
            answer["xored_out"] = xored & ~(1 << parity)
        return answer


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.dies = int(dut.dies.value)
        self.blocks = int(dut.blocks.value)
        self.model = Model(self.dies)
        self.checked = 0

    def idle(self):
        dut = self.dut
        for name in ("query_valid", "opened_valid", "window_valid", "grown_valid", "erase_valid",
                     "acc_open_valid", "parity_done_valid", "stream_opened", "stream_closed"):
            getattr(dut, name).value = 0

    def drive_streams(self):
        self.dut.stream_block.value = sum(b << (12 * s) for s, b in enumerate(self.model.block))
        self.dut.stream_written.value = sum(w << (10 * s) for s, w in enumerate(self.model.written))

    async def pulse(self, **signals):
        for name, value in signals.items():
            getattr(self.dut, name).value = value
        await RisingEdge(self.dut.clk)
        self.idle()

    async def event(self):
        """One change of the record, applied to the model as the hardware takes it."""
        rng, model = self.rng, self.model
        kind = rng.choice(["open", "grown", "grown", "bad_write", "grown_write", "erase", "acc_open",
                           "parity_done", "close"])
        block = int(rng.integers(0, self.blocks))
        if kind == "open":
            stream = int(rng.integers(0, STREAMS))
            row = int(rng.integers(0, 1 << self.dies)) & int(rng.integers(0, 1 << self.dies))
            model.frozen[block] = row
            model.drop_block(block)
            model.holding[stream] = True
            model.block[stream] = block
            model.written[stream] = 0
            self.drive_streams()
            await self.pulse(opened_valid=1, opened_block=block, opened_bad=row, stream_opened=1 << stream)
        elif kind == "grown":
            first = int(rng.integers(0, WORDLINES + 1))
            entry = {"block": block, "die": int(rng.integers(0, self.dies)),
                     "xor_wordline": int(rng.integers(0, first + 1)), "first_wordline": first}
            model.insert(entry)
            await self.pulse(grown_valid=1, grown=pack(GROWN, entry))
        elif kind == "bad_write":
            row = int(rng.integers(0, 1 << self.dies)) & int(rng.integers(0, 1 << self.dies))
            model.frozen[block] = row
            await self.pulse(window_valid=1, window=pack(TBL_WR, {"table_id": TBL_BAD_DIE, "index": block,
                                                                  "data": row}))
        elif kind == "grown_write":
            index = int(rng.integers(0, GROWN_ENTRIES))
            first = int(rng.integers(0, WORDLINES + 1))
            entry = {"block": block, "die": int(rng.integers(0, self.dies)),
                     "xor_wordline": int(rng.integers(0, first + 1)), "first_wordline": first}
            data = (1 << 63) | entry["block"] | entry["die"] << 16 | entry["xor_wordline"] << 32 \
                | entry["first_wordline"] << 48
            model.grown[index] = entry
            await self.pulse(window_valid=1, window=pack(TBL_WR, {"table_id": TBL_GROWN, "index": index,
                                                                  "data": data}))
        elif kind == "erase":
            model.drop_block(block)
            await self.pulse(erase_valid=1, erase_block=block)
        elif kind == "acc_open":
            stream, acc = int(rng.integers(0, STREAMS)), int(rng.integers(0, ACCS))
            if model.written[stream] >= WORDLINES:
                return
            model.stripes[stream][acc] = (model.block[stream], model.written[stream])
            self.drive_streams()
            await self.pulse(acc_open_valid=1 << stream, acc_open_index=acc << stream)
            model.written[stream] += 1
            self.drive_streams()
        elif kind == "parity_done":
            stream, acc = int(rng.integers(0, STREAMS)), int(rng.integers(0, ACCS))
            model.stripes[stream][acc] = None
            await self.pulse(parity_done_valid=1 << stream, parity_done_acc=acc)
        else:
            stream = int(rng.integers(0, STREAMS))
            model.holding[stream] = False
            await self.pulse(stream_closed=1 << stream)

    async def queries(self, count):
        """Queries on both ports, each answer checked against the model."""
        dut, rng = self.dut, self.rng
        sent = [[], []]
        offers = [None, None]
        answered = 0
        cycle = 0
        while answered < count:
            await RisingEdge(dut.clk)
            cycle += 1
            assert cycle < 20 * count + 200, f"{answered} of {count} answers after {cycle} cycles"
            valid, bus = 0, 0
            for port in range(2):
                if offers[port] is None and sum(len(s) for s in sent) + answered < count and rng.random() < 0.7:
                    offers[port] = {"block": int(rng.integers(0, self.blocks)),
                                    "wordline": int(rng.integers(0, WORDLINES))}
                if offers[port] is not None:
                    valid |= 1 << port
                    bus |= pack(QUERY, offers[port]) << (22 * port)
            dut.query_valid.value = valid
            dut.query.value = bus
            await ReadOnly()
            ready = int(dut.query_ready.value)
            info_valid = int(dut.info_valid.value)
            info_bus = int(dut.info.value)
            for port in range(2):
                if info_valid >> port & 1:
                    assert sent[port], f"port {port}: answer without a query"
                    query = sent[port].pop(0)
                    got = unpack(INFO, (info_bus >> (137 * port)) & ((1 << 137) - 1))
                    expected = self.model.answer(query["block"], query["wordline"])
                    for name, value in expected.items():
                        assert got[name] == value, \
                            f"port {port} block {query['block']} wordline {query['wordline']}: {name} " \
                            f"{got[name]:#x}, expected {value:#x}"
                    answered += 1
                if valid >> port & 1 and ready >> port & 1:
                    sent[port].append(offers[port])
                    offers[port] = None
        self.checked += answered
        await RisingEdge(dut.clk)
        dut.query_valid.value = 0
        for _ in range(40):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.info_valid.value) == 0, "answer without a query"
        await RisingEdge(dut.clk)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stripe_records(dut):
    """Random opens, grown defects, window writes, erases and open stripes, then
    queries on both ports between them."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(5)
    bench = Bench(dut, rng)
    bench.idle()
    bench.drive_streams()
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(bench.blocks + 4):
        await RisingEdge(dut.clk)
    dut._log.info("%d dies, %d blocks", bench.dies, bench.blocks)
    for round_index in range(30):
        for _ in range(int(rng.integers(1, 8))):
            await bench.event()
        await bench.queries(40)
        if round_index % 10 == 9:
            dut._log.info("round %d: %d answers checked", round_index + 1, bench.checked)
    dut._log.info("%d answers checked", bench.checked)
