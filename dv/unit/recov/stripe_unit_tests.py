"""anf_alloc_stripe against a Python model of the stripe record."""

import itertools

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

WATCHDOG_US = 4000

STREAMS = 2
ACCS = 2
GROWN_ENTRIES = 64
LOST_ENTRIES = 16
WORDLINES = 8
JOBS = 32
FREE, OPEN, CLOSED, RETIRED = 0, 1, 2, 3

QUERY = [("block", 12), ("wordline", 10)]
INFO = [("members", 64), ("xored_out", 64), ("parity_die", 6), ("open", 1), ("written", 1),
        ("no_parity", 1), ("programmed", 64), ("stream", 1), ("acc", 1)]
INFO_W = sum(size for _, size in INFO)
GROWN = [("block", 12), ("die", 6), ("xor_wordline", 10), ("first_wordline", 10), ("timeout", 1)]
GROWN_W = sum(size for _, size in GROWN)
ENTRY = [("written", 10), ("stream", 1), ("state", 2)]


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
    """Frozen rows, superblock entries, the grown-defect table and the open stripes."""

    def __init__(self, dies):
        self.dies = dies
        self.frozen = {}
        self.entries = {}
        self.grown = [None] * GROWN_ENTRIES
        self.block = [0] * STREAMS
        self.written = [0] * STREAMS
        # Open stripe of each accumulator: block, wordline, programmed dies, parity job, parity lost
        self.stripes = [[None] * ACCS for _ in range(STREAMS)]
        # Closed stripes without parity, kept until their superblock is erased
        self.lost = []

    def close(self, stream, acc):
        stripe = self.stripes[stream][acc]
        if stripe["lost"] and len(self.lost) < LOST_ENTRIES:
            self.lost.append((stripe["block"], stripe["wordline"]))
        self.stripes[stream][acc] = None

    def write_state(self, block, entry):
        self.entries[block] = entry
        if entry["state"] in (FREE, RETIRED):
            self.lost = [kept for kept in self.lost if kept[0] != block]

    def written_count(self, block):
        entry = self.entries.get(block, {"state": FREE, "stream": 0, "written": 0})
        stream = entry["stream"]
        if entry["state"] == OPEN and self.block[stream] == block:
            return self.written[stream]
        return entry["written"]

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
        lost = False
        answer = {"members": members, "written": int(wordline < self.written_count(block)), "open": 0}
        for stream in range(STREAMS):
            for acc in range(ACCS):
                stripe = self.stripes[stream][acc]
                if stripe is not None and (stripe["block"], stripe["wordline"]) == (block, wordline):
                    answer.update(open=1, programmed=stripe["programmed"], stream=stream, acc=acc)
                    lost = stripe["lost"]
        lost = lost or (block, wordline) in self.lost
        answer["no_parity"] = int(no_parity or lost)
        answer["lost"] = int(lost)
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
        self.seen = {"open": 0, "written": 0, "no_parity": 0, "programmed": 0, "lost": 0}
        self.kept_lost = 0
        self.next_job = 0

    def idle(self):
        dut = self.dut
        for name in ("query_valid", "row_write", "state_write", "acc_open_valid", "parity_job_valid",
                     "pass_valid", "member_pass_valid", "parity_done_valid", "refetch_fail_valid", "seal_valid"):
            getattr(dut, name).value = 0

    def drive_tables(self):
        model, dut = self.model, self.dut
        dut.stream_block.value = sum(b << (12 * s) for s, b in enumerate(model.block))
        dut.stream_written.value = sum(w << (10 * s) for s, w in enumerate(model.written))
        used, entries = 0, 0
        for index, entry in enumerate(model.grown):
            if entry is not None:
                used |= 1 << index
                entries |= pack(GROWN, entry) << (GROWN_W * index)
        dut.grown_used.value = used
        dut.grown_entry.value = entries

    async def pulse(self, **signals):
        for name, value in signals.items():
            getattr(self.dut, name).value = value
        await RisingEdge(self.dut.clk)
        self.idle()

    def open_stripes(self):
        return [(s, a) for s in range(STREAMS) for a in range(ACCS) if self.model.stripes[s][a] is not None]

    async def event(self):
        """One change of the record inputs, applied to the model as the hardware takes it."""
        rng, model = self.rng, self.model
        kind = rng.choice(["row", "state", "state", "grown", "grown", "stream", "acc_open", "acc_open",
                           "parity_job", "pass", "member_pass", "member_pass", "parity_done", "refetch", "seal"])
        block = int(rng.integers(0, self.blocks))
        if kind == "row":
            row = int(rng.integers(0, 1 << self.dies)) & int(rng.integers(0, 1 << self.dies))
            model.frozen[block] = row
            await self.pulse(row_write=1, row_write_addr=block, row_write_data=row)
        elif kind == "state":
            entry = {"state": int(rng.integers(0, 4)), "stream": int(rng.integers(0, STREAMS)),
                     "written": int(rng.integers(0, WORDLINES + 1))}
            model.write_state(block, entry)
            await self.pulse(state_write=1, state_write_addr=block, state_write_data=pack(ENTRY, entry))
        elif kind == "grown":
            index = int(rng.integers(0, GROWN_ENTRIES))
            if rng.random() < 0.3:
                model.grown[index] = None
            else:
                first = int(rng.integers(0, WORDLINES + 1))
                model.grown[index] = {"block": block, "die": int(rng.integers(0, self.dies)),
                                      "xor_wordline": int(rng.integers(0, first + 1)), "first_wordline": first}
            self.drive_tables()
            await RisingEdge(self.dut.clk)
        elif kind == "stream":
            stream = int(rng.integers(0, STREAMS))
            model.block[stream] = block
            model.written[stream] = int(rng.integers(0, WORDLINES + 1))
            self.drive_tables()
            await RisingEdge(self.dut.clk)
        elif kind == "acc_open":
            stream, acc = int(rng.integers(0, STREAMS)), int(rng.integers(0, ACCS))
            wordline = int(rng.integers(0, WORDLINES))
            model.stripes[stream][acc] = {"block": model.block[stream], "wordline": wordline, "programmed": 0,
                                          "job": None, "lost": False}
            await self.pulse(acc_open_valid=1 << stream, acc_open_index=acc << stream,
                             acc_open_wordline=wordline << (10 * stream))
        elif kind == "parity_job":
            stream, acc = int(rng.integers(0, STREAMS)), int(rng.integers(0, ACCS))
            job = self.next_job
            self.next_job = (self.next_job + 1) % JOBS
            for row in model.stripes:
                for stripe in row:
                    if stripe is not None and stripe["job"] == job:
                        stripe["job"] = None
            if model.stripes[stream][acc] is not None:
                model.stripes[stream][acc]["job"] = job
            await self.pulse(parity_job_valid=1, parity_job_stream=stream, parity_job_acc=acc, parity_job_id=job)
        elif kind == "pass":
            job = int(rng.integers(0, JOBS))
            for stream, acc in self.open_stripes():
                if model.stripes[stream][acc]["job"] == job:
                    model.close(stream, acc)
            await self.pulse(pass_valid=1, pass_job=job)
        elif kind == "member_pass":
            candidates = self.open_stripes()
            if not candidates:
                return
            stream, acc = candidates[int(rng.integers(0, len(candidates)))]
            die = int(rng.integers(0, self.dies))
            model.stripes[stream][acc]["programmed"] |= 1 << die
            await self.pulse(member_pass_valid=1, member_pass_stream=stream, member_pass_acc=acc,
                             member_pass_die=die)
        elif kind == "refetch":
            candidates = self.open_stripes()
            if not candidates:
                return
            stream, acc = candidates[int(rng.integers(0, len(candidates)))]
            model.stripes[stream][acc]["lost"] = True
            await self.pulse(refetch_fail_valid=1, refetch_fail_stream=stream, refetch_fail_acc=acc)
        elif kind == "seal":
            candidates = self.open_stripes()
            if candidates and rng.random() < 0.8:
                stream, acc = candidates[int(rng.integers(0, len(candidates)))]
                block = model.stripes[stream][acc]["block"]
            for stream, acc in self.open_stripes():
                if model.stripes[stream][acc]["block"] == block:
                    model.stripes[stream][acc]["lost"] = True
            await self.pulse(seal_valid=1, seal_block=block)
        else:
            stream, acc = int(rng.integers(0, STREAMS)), int(rng.integers(0, ACCS))
            if model.stripes[stream][acc] is not None:
                model.close(stream, acc)
            await self.pulse(parity_done_valid=1 << stream, parity_done_acc=acc)

    def pick_query(self):
        """Mostly superblocks and wordlines the record knows about, some at random."""
        rng, model = self.rng, self.model
        known = [(s["block"], s["wordline"]) for row in model.stripes for s in row if s is not None]
        known += [(entry["block"], int(rng.integers(0, WORDLINES))) for entry in model.grown if entry is not None]
        known += model.lost
        if known and rng.random() < 0.6:
            block, wordline = known[int(rng.integers(0, len(known)))]
        else:
            block, wordline = int(rng.integers(0, self.blocks)), int(rng.integers(0, WORDLINES))
        return {"block": block, "wordline": wordline}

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
                    offers[port] = self.pick_query()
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
                    got = unpack(INFO, (info_bus >> (INFO_W * port)) & ((1 << INFO_W) - 1))
                    expected = self.model.answer(query["block"], query["wordline"])
                    for name, value in expected.items():
                        if name not in got:
                            continue
                        assert got[name] == value, \
                            f"port {port} block {query['block']} wordline {query['wordline']}: {name} " \
                            f"{got[name]:#x}, expected {value:#x}"
                    for name in self.seen:
                        self.seen[name] += int(bool(expected.get(name, 0)))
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
    """Random table writes, grown defects, stream counts and open stripes, then
    queries on both ports between them."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(5)
    bench = Bench(dut, rng)
    bench.idle()
    bench.drive_tables()
    dut.enable.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    # Clear the table copies as the superblock tables do after reset
    dut._log.info("%d dies, %d blocks, clearing the table copies", bench.dies, bench.blocks)
    for block in range(bench.blocks):
        await bench.pulse(row_write=1, row_write_addr=block, row_write_data=0, state_write=1,
                          state_write_addr=block, state_write_data=0)
    dut.enable.value = 1

    for round_index in range(40):
        for _ in range(int(rng.integers(1, 10))):
            await bench.event()
        bench.kept_lost = max(bench.kept_lost, len(bench.model.lost))
        await bench.queries(40)
        if round_index % 10 == 9:
            dut._log.info("round %d: %d answers checked, %d stripes open", round_index + 1, bench.checked,
                          len(bench.open_stripes()))
    dut._log.info("%d answers checked, of them with a field set: %s", bench.checked, bench.seen)
    dut._log.info("at most %d closed stripes without parity kept at once", bench.kept_lost)
    assert all(bench.seen.values()), f"a field was never set in an answer: {bench.seen}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lost_entries_full(dut):
    """More stripes close without parity than there are entries: the extra ones are not kept,
    and an erase of a superblock frees its entries for later stripes."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    rng = np.random.default_rng(11)
    bench = Bench(dut, rng)
    model = bench.model
    bench.idle()
    bench.drive_tables()
    dut.enable.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for block in range(bench.blocks):
        await bench.pulse(row_write=1, row_write_addr=block, row_write_data=0, state_write=1,
                          state_write_addr=block, state_write_data=0)
    dut.enable.value = 1

    async def close_lost(block, wordline, acc):
        model.block[0] = block
        bench.drive_tables()
        model.stripes[0][acc] = {"block": block, "wordline": wordline, "programmed": 0, "job": None, "lost": True}
        await bench.pulse(acc_open_valid=1, acc_open_index=acc, acc_open_wordline=wordline)
        await bench.pulse(refetch_fail_valid=1, refetch_fail_stream=0, refetch_fail_acc=acc)
        model.close(0, acc)
        await bench.pulse(parity_done_valid=1, parity_done_acc=acc)

    # Close more stripes without parity than the entries hold
    closed = []
    for index in range(LOST_ENTRIES + 4):
        block, wordline = index % bench.blocks, index // bench.blocks
        await close_lost(block, wordline, index % ACCS)
        closed.append((block, wordline))
    dut._log.info("%d stripes closed without parity, %d kept", len(closed), len(model.lost))
    assert len(model.lost) == LOST_ENTRIES

    async def check(label):
        picks = itertools.cycle(closed)
        bench.pick_query = lambda: dict(zip(("block", "wordline"), next(picks)))
        before = bench.seen["lost"]
        await bench.queries(len(closed))
        dut._log.info("%s: %d of %d stripes answered without parity", label, bench.seen["lost"] - before,
                      len(closed))

    await check("table full")

    # Erase the superblock of the first entry and close one more stripe there
    freed = closed[0][0]
    model.write_state(freed, {"state": FREE, "stream": 0, "written": 0})
    await bench.pulse(state_write=1, state_write_addr=freed, state_write_data=0)
    await close_lost(freed, WORDLINES - 1, 0)
    closed.append((freed, WORDLINES - 1))
    dut._log.info("superblock %d erased, %d entries kept", freed, len(model.lost))
    await check("after the erase")
