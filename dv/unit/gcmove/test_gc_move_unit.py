"""GC relocation unit tests against Python models of the stripe record, reads, map and allocator."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

FULL = os.environ.get("GC_MOVE_FULL", "0") == "1"
DIES = 64 if FULL else 8
WORDLINES = 512 if FULL else 8
MOVES = 32
STG_SLOTS = 64
CW_PER_SLOT = 4
LPN_PAD = 0xFFFF_FFFF
UNMAPPED = 0xFFFF_FFFF

RC_GC = 1
MAP_LOOKUP, MAP_UPDATE = 0, 1
OWN_GC = 1
DEC_OK, DEC_FAIL, DEC_CRC = 0, 1, 2
WATCHDOG_CYCLES = 200_000


class Packed:
    """Packs and unpacks a SystemVerilog packed struct, first field in the high bits."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


STRIPE_QUERY = Packed(("block", 12), ("wordline", 10))
STRIPE_INFO = Packed(("members", 64), ("xored_out", 64), ("parity_die", 6), ("open", 1), ("written", 1),
                     ("no_parity", 1), ("programmed", 64), ("stream", 1), ("acc", 1))
READ_REQ = Packed(("rclass", 2), ("owner", 10), ("lpn", 32), ("ppa", 32))
CW_DESC = Packed(("rclass", 2), ("owner", 10), ("op", 10), ("stg_slot", 6), ("cw_index", 2), ("lpn", 32),
                 ("ppa", 32), ("parity", 1), ("raw_only", 1), ("peer", 1))
TAG = Packed(("crc", 32), ("seq", 62), ("cw_index", 2), ("lpn", 32))
CW_RESULT = Packed(("desc", CW_DESC.width), ("status", 2), ("errors", 14), ("iterations", 5), ("tag", 128))
MAP_REQ = Packed(("kind", 2), ("id", 10), ("lpn", 32), ("match_any", 1), ("expect_ppa", 32), ("new_ppa", 32))
MAP_RSP = Packed(("kind", 2), ("id", 10), ("swapped", 1), ("ppa", 32), ("epoch", 3))
ALLOC_REQ = Packed(("owner", 2), ("id", 10), ("lpn", 32))
SLOT_DONE = Packed(("owner", 2), ("id", 10), ("lpn", 32), ("ppa", 32), ("ok", 1))


def make_ppa(block, wordline, die, index):
    page = 3 * wordline + (index >> 3)
    return (block << 20) | (page << 9) | (((index >> 2) & 1) << 8) | ((index & 3) << 6) | die


class Slot:
    """One 4 KiB slot of the victim and what the testbench expects of it."""

    def __init__(self, ppa, kind, lpn, bad_cw):
        self.ppa = ppa
        self.kind = kind
        self.lpn = lpn
        self.bad_cw = bad_cw
        self.owner = None
        self.stg = None
        self.results_taken = 0
        self.looked_up = False
        self.done_ok = False
        self.resolved = False
        self.host_ppa = None
        self.alloc_open = False
        self.given_up = 0


class Victim:
    """A superblock with its stripe records, slot contents and map entries."""

    def __init__(self, rng, block, written, next_lpn, mapping, padding=0.1, failing=0.05, stale=0.25,
                 xor_share=0.1):
        self.block = block
        self.written = written
        self.stripes = []
        self.slots = []
        for wordline in range(WORDLINES):
            count = rng.randint(2, DIES)
            members = sorted(rng.sample(range(DIES), count))
            parity = members[wordline % count]
            xored = [die for die in members if die != parity and rng.random() < xor_share]
            info = {"members": sum(1 << die for die in members), "xored_out": sum(1 << die for die in xored),
                    "parity_die": parity, "open": 0, "written": int(wordline < written), "no_parity": 0}
            self.stripes.append(info)
            if wordline >= written:
                continue
            data = [die for die in members if die != parity and die not in xored]
            order = [(die, 8 * level + within) for level in range(3) for die in data for within in range(8)]
            for die, index in order:
                ppa = make_ppa(block, wordline, die, index)
                draw = rng.random()
                bad_cw = rng.randrange(CW_PER_SLOT) if rng.random() < failing else None
                if draw < padding:
                    self.slots.append(Slot(ppa, "pad", LPN_PAD, bad_cw))
                    continue
                lpn = next_lpn()
                slot = Slot(ppa, "live", lpn, bad_cw)
                if rng.random() < stale:
                    slot.kind = "stale"
                    mapping[lpn] = rng.choice([UNMAPPED, (0xF00 << 20) | rng.randrange(1 << 19)])
                else:
                    mapping[lpn] = ppa
                self.slots.append(slot)


class Bench:

    def __init__(self, dut, seed, pressure):
        self.dut = dut
        self.rng = random.Random(seed)
        self.give_up = 0.1
        self.given_up = 0
        self.pressure = pressure
        self.cycle = 0
        self.errors = []
        self.mapping = {}
        self.lpn_counter = 0x100
        self.new_ppa_counter = 0
        self.epoch = 0
        self.stg_free = list(range(STG_SLOTS))
        self.stg_owner = {}
        self.limit = 8
        self.held_max = 0
        self.victim = None
        self.read_cursor = 0
        self.by_owner = {}
        self.query_pending = []
        self.results = []
        self.result_head = None
        self.map_pending = []
        self.map_head = None
        self.alloc_pending = []
        self.done_head = None
        self.last_epoch = None
        self.expect_free = {}
        self.host_raced = 0
        # With fill set, the allocator programs a GC die wordline only when it is full or flushed
        self.fill = None
        self.open_wordline = []
        self.flushes = 0
        # Share of GC die wordline programs that fail and are allocated again by the allocator
        self.program_fail = 0.0
        self.failed_programs = []
        self.program_failures = 0
        self.failed_twice = 0
        self.realloc_next = False
        self.spurious_realloc = 0.0
        self.watchdog = WATCHDOG_CYCLES
        self.events = 0
        self.failed_total = 0

    def next_lpn(self):
        self.lpn_counter += 1
        return self.lpn_counter

    def check(self, condition, message):
        if not condition:
            self.errors.append(f"cycle {self.cycle}: {message}")

    def busy(self, share):
        return self.rng.random() < share * self.pressure

    async def reset(self):
        dut = self.dut
        for name in ("move_start_valid", "move_start_block", "move_done_ready", "stripe_query_ready",
                     "stripe_info_valid", "stripe_info", "read_req_ready", "result_valid", "result",
                     "map_req_ready", "map_rsp_valid", "map_rsp", "alloc_req_ready", "slot_done_valid",
                     "slot_done", "event_busy", "realloc_done"):
            getattr(dut, name).value = 0
        dut.stg_min_gc.value = self.limit
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    # Drive the inputs for the coming edge
    def drive(self):
        dut = self.dut
        rng = self.rng
        dut.stripe_query_ready.value = int(not self.busy(0.3))
        dut.read_req_ready.value = int(not self.busy(0.5))
        dut.map_req_ready.value = int(not self.busy(0.3))
        dut.alloc_req_ready.value = int(not self.busy(0.6))
        dut.move_done_ready.value = int(not self.busy(0.3))
        dut.event_busy.value = int(self.busy(0.3))

        info = None
        for item in self.query_pending:
            item[0] -= 1
        if self.query_pending and self.query_pending[0][0] <= 0:
            info = self.query_pending.pop(0)[1]
        dut.stripe_info_valid.value = int(info is not None)
        dut.stripe_info.value = STRIPE_INFO.pack(**info) if info else 0

        # Results leave in a shuffled order once their read has waited
        if self.result_head is None:
            ready = [item for item in self.results if item[0] <= self.cycle]
            if ready and not self.busy(0.4):
                self.result_head = rng.choice(ready)
                self.results.remove(self.result_head)
        if self.result_head is not None:
            dut.result_valid.value = 1
            dut.result.value = self.result_head[1]
        else:
            dut.result_valid.value = 0

        if self.map_head is None:
            ready = [item for item in self.map_pending if item[0] <= self.cycle]
            if ready and not self.busy(0.3):
                self.map_head = rng.choice(ready)
                self.map_pending.remove(self.map_head)
                self.answer_map(self.map_head)
        dut.map_rsp_valid.value = int(self.map_head is not None)
        dut.map_rsp.value = self.map_head[2] if self.map_head is not None else 0

        if self.done_head is None:
            ready = [item for item in self.alloc_pending if item[0] <= self.cycle]
            if ready and not self.busy(0.3):
                self.done_head = rng.choice(ready)
                self.alloc_pending.remove(self.done_head)
        dut.slot_done_valid.value = int(self.done_head is not None)
        dut.slot_done.value = self.done_head[1] if self.done_head is not None else 0

        # Overwrite the LPN of a live slot between its lookup and its swap now and then
        if self.victim is not None and rng.random() < 0.005:
            waiting = [slot for slot in self.victim.slots if slot.looked_up and not slot.resolved
                       and slot.host_ppa is None and slot.kind == "live"]
            if waiting:
                slot = rng.choice(waiting)
                slot.host_ppa = (0xE00 << 20) | rng.randrange(1 << 19)
                self.mapping[slot.lpn] = slot.host_ppa
                self.host_raced += 1

        if rng.random() < 0.01:
            self.epoch = (self.epoch + 1) % 8

        # Put the slots of a failed program back into the stream, then flag the reallocation
        dut.realloc_done.value = int(self.realloc_next)
        self.realloc_next = rng.random() < self.spurious_realloc
        due = [item for item in self.failed_programs if item[0] <= self.cycle]
        for item in due:
            self.failed_programs.remove(item)
            for entry in item[1]:
                self.open_wordline.append(entry)
                if len(self.open_wordline) == self.fill:
                    self.program_wordline()
            self.realloc_next = True

    def answer_map(self, item):
        """Answer a map request when its response is chosen, so it sees host writes up to then."""
        request = item[1]
        current = self.mapping.get(request["lpn"], UNMAPPED)
        if request["kind"] == MAP_LOOKUP:
            item.append(MAP_RSP.pack(kind=MAP_LOOKUP, id=request["id"], swapped=0, ppa=current,
                                     epoch=self.epoch))
        else:
            swapped = current == request["expect_ppa"]
            if swapped:
                self.mapping[request["lpn"]] = request["new_ppa"]
            item.append(MAP_RSP.pack(kind=MAP_UPDATE, id=request["id"], swapped=int(swapped), ppa=current,
                                     epoch=self.epoch))

    # Observe the handshakes of the coming edge
    def observe(self):
        dut = self.dut
        rng = self.rng
        victim = self.victim

        # Uncorrectable events, one per failed slot, never on a busy event line
        if dut.uncorrectable.value:
            self.check(not dut.event_busy.value, "uncorrectable event raised while the event line is busy")
            self.events += 1

        if dut.stripe_query_valid.value and dut.stripe_query_ready.value:
            query = STRIPE_QUERY.unpack(int(dut.stripe_query.value))
            self.check(victim is not None and query["block"] == victim.block,
                       f"stripe query for block {query['block']}")
            if victim is not None and query["wordline"] < WORDLINES:
                self.query_pending.append([rng.randint(1, 4), victim.stripes[query["wordline"]]])

        if dut.read_req_valid.value and dut.read_req_ready.value:
            request = READ_REQ.unpack(int(dut.read_req.value))
            self.take_read(request)

        if self.result_head is not None and dut.result_ready.value:
            slot = self.result_head[2]
            slot.results_taken += 1
            self.result_head = None

        if dut.map_req_valid.value and dut.map_req_ready.value:
            request = MAP_REQ.unpack(int(dut.map_req.value))
            self.take_map(request)

        if self.map_head is not None and dut.map_rsp_ready.value:
            request = self.map_head[1]
            rsp = MAP_RSP.unpack(self.map_head[2])
            slot = self.by_owner.get(request["id"])
            if request["kind"] == MAP_UPDATE:
                slot.resolved = True
                self.last_epoch = rsp["epoch"]
            elif rsp["ppa"] != slot.ppa:
                slot.resolved = True
                self.last_epoch = rsp["epoch"]
                self.expect_free[slot.stg] = "stale"
            self.map_head = None

        if dut.alloc_req_valid.value and dut.alloc_req_ready.value:
            request = ALLOC_REQ.unpack(int(dut.alloc_req.value))
            self.take_alloc(request)

        if dut.flush_valid.value:
            self.flushes += 1
            if self.fill:
                self.program_wordline()

        if self.done_head is not None and dut.slot_done_ready.value:
            done = SLOT_DONE.unpack(self.done_head[1])
            slot = self.done_head[2]
            slot.alloc_open = False
            if done["ok"]:
                slot.done_ok = True
                self.expect_free[slot.stg] = "moved"
            else:
                slot.given_up += 1
                self.given_up += 1
            self.done_head = None

        if dut.stg_free_valid.value:
            self.take_free(int(dut.stg_free_slot.value))

        held = STG_SLOTS - len(self.stg_free)
        self.held_max = max(self.held_max, held)
        self.check(held <= min(self.limit, MOVES), f"GC holds {held} staging slots, limit {self.limit}")

    def take_read(self, request):
        victim = self.victim
        self.check(request["rclass"] == RC_GC, f"read class {request['rclass']}")
        if victim is None or self.read_cursor >= len(victim.slots):
            self.check(False, f"read of {request['ppa']:#x} beyond the expected pages")
            return
        slot = victim.slots[self.read_cursor]
        self.read_cursor += 1
        self.check(request["ppa"] == slot.ppa, f"read {request['ppa']:#x}, expected {slot.ppa:#x}")
        self.check(request["owner"] < MOVES and request["owner"] not in self.by_owner,
                   f"read owner {request['owner']} in use")
        if not self.stg_free:
            self.check(False, "no staging slot left for a GC read")
            return
        stg = self.stg_free.pop(self.rng.randrange(len(self.stg_free)))
        self.stg_owner[stg] = slot
        slot.owner = request["owner"]
        slot.stg = stg
        self.by_owner[request["owner"]] = slot
        base = self.cycle + self.rng.randint(5, 60)
        for cw in range(CW_PER_SLOT):
            status = DEC_OK
            if slot.bad_cw == cw:
                status = self.rng.choice([DEC_FAIL, DEC_CRC])
            desc = CW_DESC.pack(rclass=RC_GC, owner=request["owner"], stg_slot=stg, cw_index=cw,
                                ppa=slot.ppa)
            tag = TAG.pack(lpn=slot.lpn, cw_index=cw, seq=self.rng.randrange(1 << 40),
                           crc=self.rng.randrange(1 << 32))
            word = CW_RESULT.pack(desc=desc, status=status, tag=tag)
            self.results.append((base + self.rng.randint(0, 40), word, slot))

    def take_map(self, request):
        slot = self.by_owner.get(request["id"])
        if slot is None:
            self.check(False, f"map request for unused id {request['id']}")
            return
        if request["kind"] == MAP_LOOKUP:
            self.check(slot.results_taken == CW_PER_SLOT, "lookup before the four results")
            self.check(slot.kind in ("live", "stale") and slot.bad_cw is None,
                       f"lookup of a {slot.kind} slot (bad cw {slot.bad_cw})")
            self.check(request["lpn"] == slot.lpn, f"lookup of LPN {request['lpn']:#x}, tag {slot.lpn:#x}")
            self.check(not slot.looked_up, "second lookup of one slot")
            slot.looked_up = True
        elif request["kind"] == MAP_UPDATE:
            self.check(slot.done_ok, "swap before the program passed")
            self.check(request["match_any"] == 0, "swap with match_any")
            self.check(request["expect_ppa"] == slot.ppa, "swap expects another PPA than the source")
            self.check(request["lpn"] == slot.lpn, "swap of another LPN")
            self.check(request["new_ppa"] == slot.new_ppa, "swap to another PPA than the program's")
        else:
            self.check(False, f"map request kind {request['kind']}")
        self.map_pending.append([self.cycle + self.rng.randint(2, 30), request])

    def take_alloc(self, request):
        self.check(request["owner"] == OWN_GC, f"allocation owner {request['owner']}")
        slot = self.stg_owner.get(request["id"])
        if slot is None:
            self.check(False, f"allocation names staging slot {request['id']}, which GC does not hold")
            return
        self.check(slot.kind == "live" and slot.looked_up, f"allocation of a {slot.kind} slot")
        self.check(request["lpn"] == slot.lpn, "allocation of another LPN")
        self.check(not slot.alloc_open and not slot.done_ok, "second allocation of a slot still allocated")
        slot.alloc_open = True
        self.new_ppa_counter += 1
        slot.new_ppa = (0xA00 << 20) | self.new_ppa_counter
        when = self.cycle + self.rng.randint(10, 300)
        # A slot that the allocator gives up must be allocated again from its staging slot
        if self.rng.random() < self.give_up:
            failed = SLOT_DONE.pack(owner=OWN_GC, id=request["id"], lpn=slot.lpn, ppa=(0xB00 << 20), ok=0)
            done = (when, failed, slot)
        else:
            done = (when, SLOT_DONE.pack(owner=OWN_GC, id=request["id"], lpn=slot.lpn, ppa=slot.new_ppa, ok=1),
                    slot)
        if not self.fill:
            self.alloc_pending.append(done)
            return
        self.open_wordline.append(done)
        if len(self.open_wordline) == self.fill:
            self.program_wordline()

    def program_wordline(self):
        """Program the open GC die wordline, padded when it is not full. A failed program hands its
        slots back to the stream after the status read, without a slot done."""
        when = self.cycle + self.rng.randint(10, 300)
        if self.open_wordline and self.rng.random() < self.program_fail:
            self.program_failures += 1
            for _, _, slot in self.open_wordline:
                slot.program_failed = getattr(slot, "program_failed", 0) + 1
                if slot.program_failed == 2:
                    self.failed_twice += 1
            self.failed_programs.append((when, self.open_wordline))
            self.open_wordline = []
            return
        for _, word, slot in self.open_wordline:
            self.alloc_pending.append((when, word, slot))
        self.open_wordline = []

    def take_free(self, stg):
        slot = self.stg_owner.pop(stg, None)
        if slot is None:
            self.check(False, f"release of staging slot {stg}, which GC does not hold")
            return
        self.stg_free.append(stg)
        reason = self.expect_free.pop(stg, None)
        if slot.results_taken == CW_PER_SLOT and (slot.kind == "pad" or slot.bad_cw is not None):
            slot.resolved = True
            return
        self.check(reason is not None, f"staging slot {stg} of a {slot.kind} slot released early")
        if reason == "moved":
            self.check(slot.done_ok and slot.kind == "live", "moved slot released before its program")

    async def run_victim(self, written, limit, **shares):
        dut = self.dut
        block = self.rng.randrange(1, 16)
        self.victim = Victim(self.rng, block, written, self.next_lpn, self.mapping, **shares)
        self.read_cursor = 0
        self.by_owner = {}
        self.last_epoch = None
        self.limit = limit
        dut.stg_min_gc.value = limit
        start = self.cycle
        dut._log.info("victim %d: %d written wordlines, %d slots, staging minimum %d", block, written,
                      len(self.victim.slots), limit)

        dut.move_start_valid.value = 1
        dut.move_start_block.value = block
        while True:
            self.drive()
            await ReadOnly()
            started = bool(dut.move_start_valid.value) and bool(dut.move_start_ready.value)
            self.observe()
            await FallingEdge(dut.clk)
            self.cycle += 1
            if started:
                break
        dut.move_start_valid.value = 0

        summary = None
        while summary is None:
            self.drive()
            await ReadOnly()
            if dut.move_done_valid.value and dut.move_done_ready.value:
                summary = (int(dut.move_done_epoch.value), int(dut.move_done_resolved.value),
                           int(dut.move_done_failed.value))
            self.observe()
            await FallingEdge(dut.clk)
            self.cycle += 1
            # Release the owner ids of resolved slots, which the unit may now reuse
            for owner, slot in list(self.by_owner.items()):
                if slot.resolved:
                    del self.by_owner[owner]
            if self.cycle - start > self.watchdog:
                self.errors.append(f"victim {block}: no move_done after {self.watchdog} cycles")
                break
            if self.cycle % 5000 == 0:
                dut._log.info("cycle %d: %d of %d slots read, %d staging slots held", self.cycle,
                              self.read_cursor, len(self.victim.slots), STG_SLOTS - len(self.stg_free))
        self.check_victim(summary, start)

    def check_victim(self, summary, start):
        victim = self.victim
        self.check(self.read_cursor == len(victim.slots),
                   f"{self.read_cursor} of {len(victim.slots)} slots read")
        self.check(not self.stg_owner, f"staging slots {sorted(self.stg_owner)} still held at move_done")
        waiting = [slot.lpn for slot in victim.slots if slot.alloc_open or (slot.given_up and not slot.done_ok)]
        self.check(not waiting, f"move_done while LPNs {waiting[:4]} are only in staging")
        failed = sum(1 for slot in victim.slots if slot.bad_cw is not None)
        self.failed_total += failed
        for slot in victim.slots:
            if slot.bad_cw is not None or slot.kind == "pad":
                continue
            current = self.mapping.get(slot.lpn, UNMAPPED)
            if slot.host_ppa is not None:
                self.check(current == slot.host_ppa, f"LPN {slot.lpn:#x} lost the host write to a move")
            elif slot.kind == "live":
                self.check(current == getattr(slot, "new_ppa", None), f"LPN {slot.lpn:#x} maps {current:#x}, moved to "
                           f"{getattr(slot, 'new_ppa', None)}")
            else:
                self.check(current != slot.ppa and not slot.done_ok, f"stale LPN {slot.lpn:#x} was moved")
        if summary is None:
            return
        epoch, resolved, failed_seen = summary
        self.check(failed_seen == failed, f"move_done_failed {failed_seen}, expected {failed}")
        self.check(resolved == int(self.last_epoch is not None),
                   f"move_done_resolved {resolved}, map results resolved {self.last_epoch is not None}")
        if self.last_epoch is not None:
            self.check(epoch == self.last_epoch, f"move_done_epoch {epoch}, last resolving epoch "
                       f"{self.last_epoch}")
        moved = sum(1 for slot in victim.slots if slot.done_ok)
        self.dut._log.info("victim %d done in %d cycles: %d moved, %d raced by the host, %d failed, "
                           "%d padding, at most %d staging slots held", victim.block, self.cycle - start,
                           moved, sum(1 for slot in victim.slots if slot.host_ppa is not None), failed,
                           sum(1 for slot in victim.slots if slot.kind == "pad"), self.held_max)

    async def drain_events(self):
        """Let owed uncorrectable events out, then compare them with the failed slots."""
        for _ in range(4 * MOVES):
            self.drive()
            await ReadOnly()
            self.observe()
            await FallingEdge(self.dut.clk)
            self.cycle += 1
        self.dut._log.info("%d uncorrectable events for %d failed slots", self.events, self.failed_total)
        self.check(self.events == self.failed_total,
                   f"{self.events} uncorrectable events for {self.failed_total} failed slots")

    def finish(self):
        for message in self.errors[:20]:
            self.dut._log.error(message)
        assert not self.errors, f"{len(self.errors)} errors, first: {self.errors[0]}"


async def start(dut, seed, pressure=1.0):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    bench = Bench(dut, seed, pressure)
    await bench.reset()
    return bench


@cocotb.test()
async def relocate_written_wordlines(dut):
    """Every data slot of the written wordlines is read in order and resolved."""
    bench = await start(dut, 1)
    await bench.run_victim(written=3, limit=24)
    await bench.run_victim(written=WORDLINES if not FULL else 2, limit=32)
    bench.finish()


@cocotb.test()
async def staging_minimum_bounds_gc(dut):
    """GC never holds more staging slots than its minimum, down to one."""
    bench = await start(dut, 2)
    for limit in (1, 5, 8, 64):
        await bench.run_victim(written=2, limit=limit)
    bench.finish()


@cocotb.test()
async def padding_failures_and_races(dut):
    """Padding, failed decodes, stale slots and host writes between lookup and swap."""
    bench = await start(dut, 3)
    await bench.run_victim(written=2, limit=16, padding=0.3, failing=0.2, stale=0.4)
    await bench.drain_events()
    bench.check(bench.failed_total > 0, "no slot failed")
    dut._log.info("host writes raced with moves: %d", bench.host_raced)
    bench.check(bench.host_raced > 0, "no host write raced with a move")
    bench.finish()


@cocotb.test()
async def victims_without_live_slots(dut):
    """A victim with no written wordline, and one of padding only, resolve nothing."""
    bench = await start(dut, 4)
    await bench.run_victim(written=0, limit=8)
    await bench.run_victim(written=1, limit=8, padding=1.0, failing=0.0)
    bench.finish()


@cocotb.test()
async def no_backpressure(dut):
    """Every consumer always ready, every die a member."""
    bench = await start(dut, 5, pressure=0.0)
    await bench.run_victim(written=2, limit=32, xor_share=0.0)
    bench.finish()


@cocotb.test()
async def given_up_programs(dut):
    """Half the GC allocations are given up by the allocator (slot done with ok = 0). Each is allocated
    again from its held staging slot, and move_done waits until every moved slot has passed."""
    bench = await start(dut, 6)
    bench.give_up = 0.5
    await bench.run_victim(written=2, limit=24, padding=0.05, failing=0.0)
    dut._log.info("%d allocations given up and made again", bench.given_up)
    bench.check(bench.given_up > 10, f"only {bench.given_up} allocations given up")
    bench.finish()


@cocotb.test()
async def flush_at_victim_end(dut):
    """The allocator programs a GC die wordline only when its 24 slots are allocated or a flush pads
    it. GC flushes once every slot it holds waits for its program, so each victim ends without a fill
    timeout, with a staging minimum of 24 and below."""
    bench = await start(dut, 7)
    bench.fill = 24
    await bench.run_victim(written=3, limit=24, padding=0.1, failing=0.0, stale=0.3)
    await bench.run_victim(written=2, limit=8, padding=0.0, failing=0.0, stale=0.2)
    dut._log.info("%d flushes, %d slots left in the open die wordline", bench.flushes, len(bench.open_wordline))
    bench.check(bench.flushes > 0, "GC never flushed its stream")
    bench.check(not bench.open_wordline, "slots left in the open GC die wordline")
    bench.finish()


@cocotb.test()
async def failed_programs_padded_again(dut):
    """A failed GC program is allocated again by the allocator on its own, which GC sees only as a
    reallocation flag. GC pads again after it, so no victim waits for a fill timeout, also when a
    program fails twice in a row or a flag comes while GC is between victims."""
    bench = await start(dut, 8)
    bench.fill = 24
    bench.program_fail = 0.5
    bench.spurious_realloc = 0.002
    bench.watchdog = 20_000
    await bench.run_victim(written=1, limit=24, padding=0.1, failing=0.0, stale=0.3)

    # Raise the flag between victims
    flushes = bench.flushes
    bench.realloc_next = True
    await bench.drain_events()
    bench.check(bench.flushes == flushes, "GC flushed between victims")

    await bench.run_victim(written=2, limit=8, padding=0.0, failing=0.0, stale=0.2)
    dut._log.info("%d failed programs, %d slots failed twice, %d flushes", bench.program_failures,
                  bench.failed_twice, bench.flushes)
    bench.check(bench.program_failures > 0, "no GC program failed")
    bench.check(bench.failed_twice > 0, "no slot failed its program twice")
    bench.check(not bench.open_wordline, "slots left in the open GC die wordline")
    bench.finish()
