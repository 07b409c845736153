"""Map cache unit tests (cocotb)."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

# Simulated-time watchdog, about ten times the longest passing test of each size
WATCHDOG_US = 1000 if os.environ.get("MAP_FULL", "0") == "1" else 60

UNMAPPED = 0xFFFF_FFFF
LOOKUP, UPDATE, EPOCH = 0, 1, 2
EPOCHS = 8
IDS = 1024
# The base makes entry addresses carry into the high address word
BASE = 0x0000_0001_FFFF_F000
LINE_BYTES = 16


class MapModel:
    """Map as the rules define it: one compare-and-swap per request, in acceptance order."""

    def __init__(self):
        self.entries = {}
        self.advances = 0

    def apply(self, req):
        kind = req["kind"]
        if kind == EPOCH:
            self.advances += 1
            return {"kind": EPOCH, "epoch": self.advances % EPOCHS}, None
        old = self.entries[req["lpn"]]
        if kind == LOOKUP:
            return {"kind": LOOKUP, "ppa": old, "swapped": 0}, None
        swapped = req["match_any"] or old == req["expect"]
        vc = None
        if swapped:
            self.entries[req["lpn"]] = req["new"]
            vc = (old, req["new"])
        return {"kind": UPDATE, "ppa": old, "swapped": int(swapped)}, vc


class MapEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.sets = 8192 if os.environ.get("MAP_FULL") == "1" else 64
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False,
                          size=2**40)
        self.model = MapModel()
        self.queues = {"host": collections.deque(), "gc": collections.deque()}
        self.outstanding = {"host": {}, "gc": {}}
        self.free_ids = {"host": collections.deque(range(IDS)), "gc": collections.deque(range(IDS))}
        self.vc_expected = collections.Counter()
        self.errors = []
        self.accepted = 0
        self.responded = 0
        self.ready_prob = {"host": 1.0, "gc": 1.0, "vc": 1.0}
        self.valid_prob = 1.0
        self.writes_in_flight = collections.Counter()
        self.ar_lines = []
        self.hold_host_rsp = False
        self.advance_open = False
        self.generation = 0
        self.driving = 0
        self.aw_lines = collections.deque()
        self.write_backs = 0

    # Setup

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        for name in ("host_req_valid", "gc_req_valid", "host_rsp_ready", "gc_rsp_ready", "vc_ready",
                     "clean_start", "read_error", "write_error"):
            getattr(self.dut, name).value = 0
        self.dut.map_base.value = BASE
        await self.reset()
        cocotb.start_soon(self.intake())
        cocotb.start_soon(self.outputs())
        cocotb.start_soon(self.axi_monitor())
        cocotb.start_soon(self.events())
        await self.wait_init()

    async def wait_init(self):
        for _ in range(self.sets + 20):
            await RisingEdge(self.dut.clk)
            if int(self.dut.init_done.value):
                return
        raise AssertionError("tag clear did not finish")

    async def reset(self, cycles=5):
        # Drop everything in flight, as the block does
        self.generation += 1
        self.queues = {"host": collections.deque(), "gc": collections.deque()}
        self.outstanding = {"host": {}, "gc": {}}
        self.free_ids = {"host": collections.deque(range(IDS)), "gc": collections.deque(range(IDS))}
        self.vc_expected.clear()
        self.writes_in_flight.clear()
        self.aw_lines.clear()
        self.advance_open = False
        self.model.advances = 0
        self.drive("host", None)
        self.drive("gc", None)
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        for name in ("host_req_ready", "gc_req_ready"):
            if int(getattr(self.dut, name).value):
                self.errors.append(f"{name} high in reset")
        self.dut.rst_n.value = 1

    def prefill(self, lpn):
        if lpn in self.model.entries:
            return
        line = lpn & ~3
        for word in range(4):
            value = UNMAPPED if self.rng.random() < 0.5 else self.rng.getrandbits(32) & 0x7FFF_FFFF
            self.model.entries[line + word] = value
            self.ram.write_dword(BASE + 4 * (line + word), value)

    # Stimulus

    def send(self, port, kind, lpn=0, new=UNMAPPED, expect=UNMAPPED, match_any=True):
        if kind != EPOCH:
            self.prefill(lpn)
        self.queues[port].append({"kind": kind, "lpn": lpn, "new": new, "expect": expect,
                                  "match_any": int(match_any)})

    def drive(self, port, req):
        dut = self.dut
        prefix = f"{port}_req_"
        getattr(dut, prefix + "valid").value = 1 if req is not None else 0
        if req is None:
            return
        getattr(dut, prefix + "kind").value = req["kind"]
        getattr(dut, prefix + "id").value = req["id"]
        getattr(dut, prefix + "lpn").value = req["lpn"]
        getattr(dut, prefix + "match_any").value = req["match_any"]
        getattr(dut, prefix + "expect").value = req["expect"]
        getattr(dut, prefix + "new").value = req["new"]

    async def intake(self):
        current = {"host": None, "gc": None}
        generation = self.generation
        while True:
            await RisingEdge(self.dut.clk)
            if generation != self.generation or not int(self.dut.rst_n.value):
                generation = self.generation
                current = {"host": None, "gc": None}
                self.driving = 0
                continue
            for port in ("host", "gc"):
                req = current[port]
                if req is not None and int(getattr(self.dut, f"{port}_req_ready").value):
                    self.accept(port, req)
                    current[port] = None
                    self.driving -= 1
            for port in ("host", "gc"):
                if current[port] is None and self.queues[port] and self.rng.random() < self.valid_prob:
                    req = self.queues[port][0]
                    if req["kind"] == EPOCH and self.advance_open:
                        pass
                    elif self.free_ids[port]:
                        self.queues[port].popleft()
                        req["id"] = self.free_ids[port].popleft()
                        if req["kind"] == EPOCH:
                            self.advance_open = True
                        current[port] = req
                        self.driving += 1
                self.drive(port, current[port])

    def accept(self, port, req):
        expected, vc = self.model.apply(req)
        expected["adv_from"] = self.model.advances
        expected["req"] = req
        self.outstanding[port][req["id"]] = expected
        if vc is not None:
            self.vc_expected[vc] += 1
        self.accepted += 1

    async def outputs(self):
        dut = self.dut
        generation = self.generation
        while True:
            await RisingEdge(dut.clk)
            if generation != self.generation or not int(dut.rst_n.value):
                # Anything seen at the reset edge belongs to the dropped traffic
                generation = self.generation
                continue
            for port in ("host", "gc"):
                if int(getattr(dut, f"{port}_rsp_valid").value) and int(getattr(dut, f"{port}_rsp_ready").value):
                    self.check_response(port)
            if int(dut.vc_valid.value) and int(dut.vc_ready.value):
                pair = (int(dut.vc_old.value), int(dut.vc_new.value))
                if self.vc_expected[pair] <= 0:
                    self.errors.append(f"unexpected valid-count update {pair[0]:#x} -> {pair[1]:#x}")
                else:
                    self.vc_expected[pair] -= 1
            host_ready = 0 if self.hold_host_rsp else int(self.rng.random() < self.ready_prob["host"])
            dut.host_rsp_ready.value = host_ready
            dut.gc_rsp_ready.value = int(self.rng.random() < self.ready_prob["gc"])
            dut.vc_ready.value = int(self.rng.random() < self.ready_prob["vc"])

    def check_response(self, port):
        dut = self.dut
        prefix = f"{port}_rsp_"
        rsp_id = int(getattr(dut, prefix + "id").value)
        kind = int(getattr(dut, prefix + "kind").value)
        epoch = int(getattr(dut, prefix + "epoch").value)
        expected = self.outstanding[port].pop(rsp_id, None)
        self.responded += 1
        if expected is None:
            self.errors.append(f"{port}: response for unknown id {rsp_id}")
            return
        self.free_ids[port].append(rsp_id)
        req = expected["req"]
        if kind != expected["kind"]:
            self.errors.append(f"{port} id {rsp_id}: kind {kind}, expected {expected['kind']}")
            return
        if kind == EPOCH:
            self.advance_open = False
            if epoch != expected["epoch"]:
                self.errors.append(f"advance answered with epoch {epoch}, expected {expected['epoch']}")
            # Every lookup still out must now carry the new epoch or a later one
            for other in self.outstanding.values():
                for item in other.values():
                    if item["kind"] == LOOKUP:
                        item["adv_from"] = max(item["adv_from"], self.model.advances)
            return
        ppa = int(getattr(dut, prefix + "ppa").value)
        swapped = int(getattr(dut, prefix + "swapped").value)
        if ppa != expected["ppa"] or swapped != expected["swapped"]:
            self.errors.append(
                f"{port} id {rsp_id} lpn {req['lpn']:#x} kind {kind}: ppa {ppa:#x} swapped {swapped}, "
                f"expected {expected['ppa']:#x} swapped {expected['swapped']}")
        allowed = {k % EPOCHS for k in range(expected["adv_from"] - 1 if kind == UPDATE else expected["adv_from"],
                                             self.model.advances + 1)}
        if kind == LOOKUP and epoch not in allowed:
            self.errors.append(f"{port} id {rsp_id}: epoch {epoch} not in {sorted(allowed)}")

    async def axi_monitor(self):
        dut = self.dut
        aw_lines = self.aw_lines
        while True:
            await RisingEdge(dut.clk)
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                line = int(dut.m_axi_awaddr.value)
                aw_lines.append(line)
                self.write_backs += 1
                self.writes_in_flight[line] += 1
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                line = int(dut.m_axi_araddr.value)
                self.ar_lines.append(line)
                if self.writes_in_flight[line] > 0:
                    self.errors.append(f"line {line:#x} read while its write-back is outstanding")
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value) and aw_lines:
                self.writes_in_flight[aw_lines.popleft()] -= 1

    async def events(self):
        # Count internal events so a run shows which cases it reached
        mshr = self.dut.u_map
        self.seen = collections.Counter()
        while True:
            await RisingEdge(self.dut.clk)
            if not int(self.dut.rst_n.value):
                continue
            for name in ("join_list", "miss", "refill", "filled", "wb_push", "swap", "is_epoch"):
                if int(getattr(mshr, name).value):
                    self.seen[name] += 1
            if int(mshr.miss.value) and int(mshr.wb_hit.value):
                self.seen["miss_from_buffer"] += 1
            if int(mshr.p0_op.value) == 2:
                self.seen["replay"] += 1

    # Waiting and checking

    async def drain(self, limit=200000):
        for cycle in range(limit):
            if not self.queues["host"] and not self.queues["gc"] and not self.outstanding["host"] \
                    and not self.outstanding["gc"] and self.driving == 0:
                break
            await RisingEdge(self.dut.clk)
            if cycle % 5000 == 4999:
                self.dut._log.info("drain: %d accepted, %d responded", self.accepted, self.responded)
        else:
            self.errors.append(f"no progress: {len(self.outstanding['host'])} host and "
                               f"{len(self.outstanding['gc'])} gc requests outstanding")
        await ClockCycles(self.dut.clk, 20)

    async def clean_and_compare(self):
        await self.drain()
        self.dut.clean_start.value = 1
        await ClockCycles(self.dut.clk, 2)
        self.dut.clean_start.value = 0
        for _ in range(self.sets * 8 + 2000):
            await RisingEdge(self.dut.clk)
            if not int(self.dut.clean_busy.value):
                break
        else:
            self.errors.append("clean walk did not finish")
        wrong = 0
        for lpn, value in sorted(self.model.entries.items()):
            got = self.ram.read_dword(BASE + 4 * lpn)
            if got != value:
                wrong += 1
                if wrong <= 5:
                    self.errors.append(f"DRAM lpn {lpn:#x}: {got:#x}, expected {value:#x}")
        if sum(self.vc_expected.values()) != 0:
            self.errors.append(f"{sum(self.vc_expected.values())} valid-count updates missing")
        self.dut._log.info("clean walk done, %d entries compared, %d wrong", len(self.model.entries), wrong)
        self.dut._log.info("events: %s", ", ".join(f"{k} {v}" for k, v in sorted(self.seen.items())))

    def finish(self):
        for error in self.errors[:20]:
            self.dut._log.error(error)
        assert not self.errors, f"{len(self.errors)} errors"

    def set_lpn(self, set_index, way_line, word=0):
        """LPN of the given word in the way_line-th line that maps to set_index."""
        return ((way_line * self.sets + set_index) << 2) | word


def pause_all(env, channel_names, prob):
    def generator():
        while True:
            yield env.rng.random() < prob
    for name in channel_names:
        side = env.ram.read_if if name in ("ar_channel", "r_channel") else env.ram.write_if
        getattr(side, name).set_pause_generator(generator())


async def make_env(dut, seed):
    env = MapEnv(dut, seed)
    await env.start()
    return env


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def first_cycle_after_reset(dut):
    """A request held valid through reset is taken only after the tag clear."""
    env = MapEnv(dut, 11)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.map_base.value = BASE
    for name in ("gc_req_valid", "clean_start", "read_error", "write_error"):
        getattr(dut, name).value = 0
    dut.host_rsp_ready.value = 1
    dut.gc_rsp_ready.value = 1
    dut.vc_ready.value = 1
    env.prefill(40)
    dut.rst_n.value = 0
    env.drive("host", {"kind": LOOKUP, "id": 7, "lpn": 40, "new": 0, "expect": 0, "match_any": 0})
    await ClockCycles(dut.clk, 3)
    assert not int(dut.host_req_ready.value), "ready high in reset"
    assert not int(dut.m_axi_rready.value) and not int(dut.m_axi_bready.value), "AXI ready high in reset"
    dut.rst_n.value = 1
    cycles = 0
    while True:
        await RisingEdge(dut.clk)
        cycles += 1
        if int(dut.host_req_ready.value):
            assert int(dut.init_done.value), "request taken before the tag clear finished"
            break
        assert cycles < env.sets + 20, "request never taken"
    dut._log.info("request taken %d cycles after reset", cycles)
    await RisingEdge(dut.clk)
    env.drive("host", None)
    for _ in range(200):
        await RisingEdge(dut.clk)
        if int(dut.host_rsp_valid.value):
            break
    assert int(dut.host_rsp_valid.value), "no response"
    assert int(dut.host_rsp_ppa.value) == env.model.entries[40]
    assert int(dut.host_rsp_id.value) == 7


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def hits_misses_and_eviction(dut):
    """Updates and lookups across six lines of one set, so dirty lines are evicted."""
    env = await make_env(dut, 1)
    lpns = [env.set_lpn(5, k, k % 4) for k in range(6)]
    for round_index in range(4):
        for k, lpn in enumerate(lpns):
            env.send("host", UPDATE, lpn, new=0x100 * round_index + k)
            env.send("host", LOOKUP, lpn)
        await env.drain()
        dut._log.info("round %d done, %d responses", round_index, env.responded)
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def mshr_merge_in_order(dut):
    """Requests that meet a pending miss replay in arrival order."""
    env = await make_env(dut, 2)
    lpn = env.set_lpn(9, 3, 2)
    env.prefill(lpn)
    env.ram.read_if.r_channel.pause = True
    value = env.model.entries[lpn]
    for step in range(12):
        env.send("host" if step % 2 else "gc", UPDATE, lpn, new=0x2000 + step, expect=value, match_any=False)
        env.send("host", LOOKUP, lpn ^ 1)
        value = 0x2000 + step
    await ClockCycles(dut.clk, 80)
    env.ram.read_if.r_channel.pause = False
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def mshr_exhaustion(dut):
    """Forty misses with DRAM reads held fill every MSHR and stop intake."""
    env = await make_env(dut, 3)
    env.ram.read_if.ar_channel.pause = True
    for k in range(40):
        env.send("host", LOOKUP, env.set_lpn(k % 64, k // 64 + 1))
    stalled = 0
    for _ in range(200):
        await RisingEdge(dut.clk)
        if int(dut.host_req_valid.value) and not int(dut.host_req_ready.value):
            stalled += 1
    dut._log.info("intake stalled %d of 200 cycles with reads held", stalled)
    assert stalled > 150, "intake did not stop with every MSHR busy"
    env.ram.read_if.ar_channel.pause = False
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def compare_and_swap_loss(dut):
    """A GC move whose source no longer matches is dropped and counts nothing."""
    env = await make_env(dut, 4)
    lpn = env.set_lpn(3, 0, 1)
    env.send("host", UPDATE, lpn, new=0x500)
    env.send("gc", UPDATE, lpn, new=0x600, expect=0x400, match_any=False)
    env.send("gc", UPDATE, lpn, new=0x700, expect=0x500, match_any=False)
    env.send("host", LOOKUP, lpn)
    await env.clean_and_compare()
    assert env.model.entries[lpn] == 0x700
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def write_back_buffer_hit(dut):
    """A miss to a line whose write-back is held is served from the buffer."""
    env = await make_env(dut, 5)
    lpns = [env.set_lpn(7, k) for k in range(6)]
    for k in range(4):
        env.send("host", UPDATE, lpns[k], new=0x800 + k)
    await env.drain()
    env.ram.write_if.w_channel.pause = True
    for k in (4, 5):
        env.send("host", UPDATE, lpns[k], new=0x800 + k)
    await env.drain()
    reads_before = len(env.ar_lines)
    for k in (0, 1):
        env.send("host", LOOKUP, lpns[k])
    await env.drain()
    new_reads = len(env.ar_lines) - reads_before
    dut._log.info("evicted lines looked up with their writes held, %d new reads", new_reads)
    assert new_reads == 0, "evicted lines were read from DRAM"
    env.ram.write_if.w_channel.pause = False
    await env.clean_and_compare()
    env.finish()


async def fatal_case(dut, which):
    env = await make_env(dut, 6)
    for k in range(8):
        env.send("host", UPDATE, env.set_lpn(11, k), new=0xA00 + k)
    await env.drain()
    getattr(dut, which).value = 1
    if which == "read_error":
        env.send("host", LOOKUP, env.set_lpn(12, 9))
    else:
        env.dut.clean_start.value = 1
    for _ in range(400):
        await RisingEdge(dut.clk)
        if int(dut.fatal.value):
            break
    getattr(dut, which).value = 0
    env.dut.clean_start.value = 0
    assert int(dut.fatal.value), "AXI error did not raise fatal"
    env.queues["host"].clear()
    env.send("host", LOOKUP, env.set_lpn(13, 0))
    for _ in range(100):
        await RisingEdge(dut.clk)
        assert not int(dut.host_req_ready.value), "request taken after a fatal error"
    dut._log.info("fatal held intake off, resetting")
    await env.reset()
    await env.wait_init()
    assert not int(dut.fatal.value), "fatal survived reset"
    # The cache content is lost, so the model restarts from DRAM
    env.model.entries = {lpn: env.ram.read_dword(BASE + 4 * lpn) for lpn in env.model.entries}
    env.send("host", UPDATE, env.set_lpn(11, 1), new=0xB00)
    env.send("host", LOOKUP, env.set_lpn(11, 1))
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_error_is_fatal(dut):
    """SLVERR on a line read stops intake until reset."""
    await fatal_case(dut, "read_error")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def write_error_is_fatal(dut):
    """SLVERR on a write-back stops intake until reset."""
    await fatal_case(dut, "write_error")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def read_error_ends_results(dut):
    """A line read answered SLVERR raises fatal once, and no request in flight gets a result."""
    env = await make_env(dut, 15)
    for k in range(6):
        env.send("host", UPDATE, env.set_lpn(17, k), new=0xE00 + k)
    await env.drain()

    # Misses wait on held reads, with a second request on one of the lines
    env.ram.read_if.r_channel.pause = True
    missing = [env.set_lpn(18 + k, 2, k % 4) for k in range(3)]
    for lpn in missing:
        env.send("host", LOOKUP, lpn)
    env.send("gc", UPDATE, missing[0], new=0xF00, match_any=True)
    await ClockCycles(dut.clk, 60)
    waiting = len(env.outstanding["host"]) + len(env.outstanding["gc"])
    assert waiting == 4, f"{waiting} requests waiting on their lines, expected 4"

    rises = 0
    before = 0
    dut.read_error.value = 1
    env.ram.read_if.r_channel.pause = False
    responded = env.responded
    for _ in range(300):
        await RisingEdge(dut.clk)
        level = int(dut.fatal.value)
        rises += level and not before
        before = level
        assert not int(dut.host_req_ready.value) or not level, "request taken after a fatal error"
    dut.read_error.value = 0
    dut._log.info("fatal rose %d times, %d results after the error", rises, env.responded - responded)
    assert rises == 1 and before, "fatal did not rise exactly once and stay"
    assert env.responded == responded, "a request got a result after the bus error"

    await env.reset()
    await env.wait_init()
    assert not int(dut.fatal.value), "fatal survived reset"
    env.model.entries = {lpn: env.ram.read_dword(BASE + 4 * lpn) for lpn in env.model.entries}
    env.send("host", LOOKUP, missing[1])
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def eviction_and_walk_many_lines(dut):
    """One update in each of more lines than the cache holds, evicted lines read back,
    then a clean walk: DRAM holds every entry."""
    env = await make_env(dut, 16)
    capacity = env.sets * 4
    lines = capacity + env.sets * 3 // 8
    lpns = [4 * line + line % 4 for line in range(lines)]
    for k, lpn in enumerate(lpns):
        env.send("host", UPDATE, lpn, new=0x10_0000 + k)
    await env.drain()
    evicted = env.write_backs
    dut._log.info("%d lines updated, cache holds %d, %d written back", lines, capacity, evicted)
    assert evicted >= lines - capacity, f"{evicted} write-backs, at least {lines - capacity} needed"
    for lpn in lpns[:32]:
        env.send("host", LOOKUP, lpn)
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def walk_progresses_under_hits(dut):
    """Hits offered in every cycle do not hold the clean walk off, and still flow."""
    env = await make_env(dut, 17)
    lpns = [env.set_lpn(k % env.sets, k // env.sets, k % 4) for k in range(env.sets * 4)]
    for k, lpn in enumerate(lpns):
        env.send("host", UPDATE, lpn, new=0x20_0000 + k)
    await env.drain()

    # Keep the host port busy with hits for the whole walk
    hot = lpns[:16]
    for k in range(4000):
        env.send("host", LOOKUP, hot[k % len(hot)])
    await ClockCycles(dut.clk, 20)
    start = env.accepted
    dut.clean_start.value = 1
    await ClockCycles(dut.clk, 2)
    dut.clean_start.value = 0
    cycles = 0
    while int(dut.clean_busy.value):
        await RisingEdge(dut.clk)
        cycles += 1
        assert env.queues["host"], "hits ran out before the walk finished"
        assert cycles < 20 * len(lpns), f"walk not done after {cycles} cycles of hits"
    taken = env.accepted - start
    dut._log.info("walk of %d dirty lines done in %d cycles of hits, %d hits taken", len(lpns), cycles, taken)
    assert taken >= cycles // 2, "hits were held off during the walk"
    wrong = [lpn for lpn in lpns if env.ram.read_dword(BASE + 4 * lpn) != env.model.entries[lpn]]
    assert not wrong, f"{len(wrong)} entries not written back, first {wrong[0]:#x}"
    env.queues["host"].clear()
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def advance_waits_for_older_results(dut):
    """Model case 1: an advance is answered only after older lookup results are taken."""
    env = await make_env(dut, 7)
    lpn = env.set_lpn(2, 0)
    env.send("host", UPDATE, lpn, new=0x1234)
    await env.drain()
    env.hold_host_rsp = True
    env.send("host", LOOKUP, lpn)
    for _ in range(20):
        await RisingEdge(dut.clk)
    env.send("gc", UPDATE, lpn, new=0x5678, expect=0x1234, match_any=False)
    env.send("gc", EPOCH)
    answered_early = False
    for _ in range(100):
        await RisingEdge(dut.clk)
        if int(dut.gc_rsp_valid.value) and int(dut.gc_rsp_kind.value) == EPOCH:
            answered_early = True
    assert int(dut.host_rsp_valid.value), "lookup result not waiting"
    assert not answered_early, "advance answered while an older lookup result was not taken"
    env.hold_host_rsp = False
    await env.drain()
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def replay_meets_newer_request(dut):
    """Model case 2: a newer request just ahead of the last replay still waits behind it."""
    env = await make_env(dut, 8)
    for delay in range(12):
        lpn = env.set_lpn(20 + delay, 1, 3)
        env.prefill(lpn)
        env.ram.read_if.r_channel.pause = True
        env.send("host", UPDATE, lpn, new=0x3000 + delay)
        await ClockCycles(dut.clk, 30)
        env.ram.read_if.r_channel.pause = False
        await ClockCycles(dut.clk, delay)
        env.send("gc", UPDATE, lpn, new=0x4000 + delay, expect=0x3000 + delay, match_any=False)
        env.send("host", UPDATE, lpn, new=0x5000 + delay, expect=0x4000 + delay, match_any=False)
        await env.drain()
    dut._log.info("12 replay timings checked")
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def back_to_back_set_updates(dut):
    """Model case 3: updates to one set on consecutive cycles see each other."""
    env = await make_env(dut, 9)
    lpns = [env.set_lpn(30, k % 4, k % 3) for k in range(8)]
    for lpn in lpns:
        env.send("host", LOOKUP, lpn)
    await env.drain()
    values = {lpn: env.model.entries[lpn] for lpn in lpns}
    for step in range(64):
        lpn = lpns[step % len(lpns)] if step % 5 else lpns[0]
        new = 0x6000 + step
        env.send("host", UPDATE, lpn, new=new, expect=values[lpn], match_any=False)
        values[lpn] = new
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def waiting_pool_fills(dut):
    """Model case 4: many requests on one missing line stall intake without overflow."""
    env = await make_env(dut, 10)
    lpn = env.set_lpn(40, 2, 1)
    env.prefill(lpn)
    env.ram.read_if.r_channel.pause = True
    value = env.model.entries[lpn]
    for step in range(90):
        if step % 3:
            env.send("host", LOOKUP, lpn)
        else:
            env.send("host", UPDATE, lpn, new=0x7000 + step, expect=value, match_any=False)
            value = 0x7000 + step
    await ClockCycles(dut.clk, 300)
    dut._log.info("%d of 90 requests taken with the line read held", env.accepted)
    assert env.accepted < 90, "intake did not stop at the waiting-pool limit"
    env.ram.read_if.r_channel.pause = False
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fill_waits_on_locked_ways(dut):
    """A fill finds every way of its set held by replays and goes round again."""
    env = await make_env(dut, 13)
    hits = [env.set_lpn(60, 0, k % 4) for k in range(8)]
    for lpn in hits:
        env.send("host", LOOKUP, lpn)
    await env.drain()
    env.ram.read_if.r_channel.pause = True
    for k in range(5):
        for _ in range(2):
            env.send("host", LOOKUP, env.set_lpn(50, k + 1, k % 4))
    await ClockCycles(dut.clk, 30)
    # Fill the host results with hits, so replays wait and keep their ways locked
    env.hold_host_rsp = True
    for lpn in hits:
        env.send("host", LOOKUP, lpn)
    await ClockCycles(dut.clk, 30)
    env.ram.read_if.r_channel.pause = False
    await ClockCycles(dut.clk, 200)
    dut._log.info("fills sent round again: %d", env.seen["refill"])
    assert env.seen["refill"] > 0, "no fill met a fully locked set"
    env.hold_host_rsp = False
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_with_misses_outstanding(dut):
    """Reset while MSHRs wait on DRAM and a write-back is held, then work on."""
    env = await make_env(dut, 14)
    for k in range(5):
        env.send("host", UPDATE, env.set_lpn(33, k), new=0xC00 + k)
    await env.drain()
    env.ram.read_if.r_channel.pause = True
    env.ram.write_if.w_channel.pause = True
    for k in range(10):
        env.send("gc" if k % 2 else "host", LOOKUP, env.set_lpn(34 + k, 1))
    env.send("host", UPDATE, env.set_lpn(33, 6), new=0xCCC)
    await ClockCycles(dut.clk, 40)
    dut._log.info("resetting with %d requests outstanding", len(env.outstanding["host"]) + len(env.outstanding["gc"]))
    env.ram.read_if.r_channel.pause = False
    env.ram.write_if.w_channel.pause = False
    await env.reset()
    await env.wait_init()
    env.model.entries = {lpn: env.ram.read_dword(BASE + 4 * lpn) for lpn in env.model.entries}
    for k in range(12):
        env.send("host", UPDATE, env.set_lpn(33, k % 7, k % 4), new=0xD00 + k)
        env.send("gc", LOOKUP, env.set_lpn(34 + k, 1))
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def hit_rate_and_latency(dut):
    """Hits are taken one per cycle and answered four cycles after acceptance."""
    env = await make_env(dut, 12)
    lpns = [env.set_lpn(k, 0, k % 4) for k in range(32)]
    for lpn in lpns:
        env.send("host", LOOKUP, lpn)
    await env.drain()

    # Latency of one hit on an idle pipeline
    start = env.accepted
    env.send("host", LOOKUP, lpns[3])
    accepted_at = None
    latency = None
    for cycle in range(50):
        await RisingEdge(dut.clk)
        if accepted_at is None and env.accepted > start:
            accepted_at = cycle
        if accepted_at is not None and int(dut.host_rsp_valid.value):
            latency = cycle - accepted_at
            break
    await env.drain()

    # Rate of back-to-back hits
    for k in range(256):
        env.send("host", LOOKUP, lpns[k % 32])
    await ClockCycles(dut.clk, 5)
    start = env.accepted
    await ClockCycles(dut.clk, 200)
    taken = env.accepted - start
    dut._log.info("hit latency %s cycles from acceptance to result, %d hits taken in 200 cycles", latency, taken)
    assert latency is not None and latency <= 4, "hit result later than four cycles"
    assert taken >= 195, "hits are not taken one per cycle"
    await env.clean_and_compare()
    env.finish()


async def random_run(dut, seed, count, reset_at=None):
    env = await make_env(dut, seed)
    env.ready_prob = {"host": 0.7, "gc": 0.6, "vc": 0.8}
    env.valid_prob = 0.8
    pause_all(env, ["ar_channel", "r_channel", "aw_channel", "w_channel", "b_channel"], 0.3)
    lines = [env.set_lpn(env.rng.randrange(6), env.rng.randrange(7)) for _ in range(24)]
    lines += [env.set_lpn(env.rng.randrange(64), env.rng.randrange(40)) for _ in range(40)]
    issued = {}
    for n in range(count):
        lpn = env.rng.choice(lines) | env.rng.randrange(4)
        env.prefill(lpn)
        guess = issued.get(lpn, env.model.entries[lpn])
        roll = env.rng.random()
        if roll < 0.4:
            env.send(env.rng.choice(["host", "gc"]), LOOKUP, lpn)
        elif roll < 0.7:
            new = env.rng.getrandbits(31) if env.rng.random() < 0.9 else UNMAPPED
            env.send("host", UPDATE, lpn, new=new)
            issued[lpn] = new
        elif roll < 0.97:
            new = env.rng.getrandbits(31)
            expect = guess if env.rng.random() < 0.7 else env.rng.getrandbits(31)
            env.send("gc", UPDATE, lpn, new=new, expect=expect, match_any=False)
        else:
            env.send("gc", EPOCH)
        if n % 200 == 199:
            await ClockCycles(dut.clk, 150)
            dut._log.info("seed %d: %d sent, %d accepted, %d responded", seed, n + 1, env.accepted,
                          env.responded)
        if reset_at is not None and n == reset_at:
            await ClockCycles(dut.clk, 40)
            dut._log.info("seed %d: reset in mid-traffic", seed)
            await env.reset()
            await env.wait_init()
            env.model.entries = {k: env.ram.read_dword(BASE + 4 * k) for k in env.model.entries}
            issued = {}
    await env.clean_and_compare()
    env.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_seed_1(dut):
    """Random traffic with backpressure on every channel."""
    await random_run(dut, 101, 2000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_seed_2(dut):
    """Random traffic with backpressure on every channel."""
    await random_run(dut, 202, 2000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_reset_in_traffic(dut):
    """Random traffic with a reset in the middle."""
    await random_run(dut, 303, 1200, reset_at=600)
