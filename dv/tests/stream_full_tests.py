"""Streaming read run of the full-size design (eight channels of eight dies)"""

import collections
import os
import re
from pathlib import Path

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, ValueChange

from dv.env import die_model, onfi
from dv.env.env import AnfEnv
from dv.env.refmodel import OK, UNCORRECTABLE
from dv.models import ldpc_bf
from stream_meter import ArrayReadCauses, BusMeter, DefaultLevelErrors
from nand_tests import (ARRAY_READ_CYCLES, CHANNEL_BUSY_LIMIT, CONVERGED_ITERATIONS, LAST_BEAT_LIMIT, STREAM_BER,
                        StreamProbe)
from top_helpers import (DIE_TIMEOUT_EVENT, PHY_RX_LATENCY, SLOTS_PER_DIE_WORDLINE, event_count, expected_place,
                         stripe_members, write_and_flush)

FULL_GEOMETRY = onfi.Geometry(channels=8, ces=8, blocks=4096, wordlines=512)
# The superblock walk covers 4,096 blocks at this size
READY_LIMIT_FULL = 8 * 4096
# ANF_STREAM_SIZE=ci runs the same measurement on the CI-size build, to check it in minutes
STREAM_SIZE = os.environ.get("ANF_STREAM_SIZE", "full")
STRIPES = int(os.environ.get("ANF_STREAM_STRIPES", "4"))
# ANF_STREAM_ERRORS=bsc reads with independent bit errors in place of the threshold-voltage model
ERROR_MODEL = os.environ.get("ANF_STREAM_ERRORS", "voltage")
WINDOW_CYCLES = 100_000
SAMPLE_CYCLES = 250
UNCORRECTABLE_EVENT = 2
RECOVERY_COUNTERS = ("LEVEL2_ATTEMPTS", "LEVEL2_SUCCESSES", "SWEEP_ATTEMPTS", "SWEEP_SUCCESSES", "SOFT_ATTEMPTS",
                     "SOFT_SUCCESSES", "REBUILD_ATTEMPTS", "REBUILD_SUCCESSES")
ROOT = Path(__file__).resolve().parents[2]
DIE_W = 6
CODEWORDS_PER_SLOT = onfi.CW_PER_PAGE // onfi.SLOTS_PER_PAGE
STALL_DUMPS = 2
HOST_CLASS = 0
RECOVERY_SAMPLES = 8
# Whole windows that every channel must read at full size
MIN_WINDOWS = 6

# Firmware policy
# Blocks in this run are freshly programmed, so their read levels are expected unshifted.
EXPECTED_SHIFT = 0
# The sweep re-reads at the upper step of its valley bin. Two steps, one below the expected shift
# and one at it, always calibrate to the expected shift and put the soft strobes one step either
# side, where a wider window only adds 30,000-cycle array reads or finds its valley at an edge.
SWEEP_STEPS = 2
OFFSET_VALUES = tuple(EXPECTED_SHIFT - 1 + step for step in range(16))
# Keep every step. Level 2 costs no array read, and the rebuild is the last step that can return data.
RECOVERY_STEPS = 0xF
# Only host reads use staging while the stream runs. The other classes keep the minimum of 1, so the
# 61 slots above their minimums lift each channel's host-read share from 2 slots to 7.
STAGE_MIN = {"HOST_READ": 16, "HOST_WRITE": 1, "GC": 1, "RECOV": 1}
# Recovery reads set read offsets, so the window must cover the full-size minimum with three set
# features per page read (55,252 + 14,553 cycles).
RESUME_WINDOW = 69_805
# The reset value (four full-size array reads) assumes the array read time of the read phase.
TIMEOUT_READ = 120_000

# Probed design fields
STAGE_COUNT_W = 7
# anf_dsched_queue_t of each die, 16 bits with the read and recovery flags at 7 and 6
QUEUE_BITS = 16
QUEUE_READ_BIT = 7
QUEUE_RECOV_BIT = 6
DIE_GROUPS = {
    "array": ("DIE_READ_CMD", "DIE_READ_DONE", "DIE_READ_BUSY", "DIE_CACHE_CMD", "DIE_CACHE_DONE",
              "DIE_CACHE_BUSY"),
    "stage": ("DIE_OUT_STAGE", "DIE_OUT_GRANT", "DIE_READ_RESERVE"),
    "out": ("DIE_OUT_POP", "DIE_OUT_POP_WAIT", "DIE_OUT_CMD", "DIE_OUT_WAIT", "DIE_CACHE_DECIDE", "DIE_PEEK",
            "DIE_PEEK_WAIT", "DIE_READ_ISSUE", "DIE_READ_ISSUE_WAIT", "DIE_REQUEUE", "DIE_REQUEUE_WAIT"),
    "idle": ("DIE_IDLE",),
}
SEQ_KINDS = ("transfer", "frame wait", "column gap", "no descriptor", "no credit", "command", "end gap", "idle",
             "other")


def enum_names(path, type_name):
    """Member names of an enum in declaration order, for enums numbered from zero."""
    text = path.read_text()
    match = re.search(r"typedef enum logic \[[^\]]*\] \{([^}]*)\}\s*" + type_name, text)
    assert match, f"enum {type_name} not found in {path.name}"
    names = []
    for entry in match.group(1).split(","):
        name = entry.split("=")[0].strip()
        if name:
            names.append(name)
    return names


def child(parent, name, index=None):
    """A scope below parent, with generate scopes as an array or as a plain name."""
    if index is None:
        return getattr(parent, name)
    try:
        return getattr(parent, name)[index]
    except (TypeError, AttributeError, IndexError, KeyError):
        return parent[f"{name}[{index}]"]


class NoDesignProbe:
    """Stands in for DesignProbe where the design signals are not readable. Its samples are
    empty, and the design-state lines of every window are skipped with the reason."""

    def __init__(self, env, reason):
        self.env = env
        self.reason = reason

    def sample(self):
        return {"dies": collections.Counter(), "seq": collections.Counter(), "no_read": [], "recov": 0,
                "stage_free": 0, "stage_host_read": 0, "stage_recov": 0, "ops": 0}

    def dump(self):
        self.env.log.info("  die contexts and channels: %s", self.reason_line())

    def reason_line(self):
        return f"skipped, design probe not readable ({self.reason})"


def design_probe(env):
    """DesignProbe when its signals can be read, else NoDesignProbe. The probe feeds only the
    design-state lines that explain each window, never a figure that the run checks."""
    try:
        probe = DesignProbe(env)
        probe.sample()
        return probe
    except (AttributeError, AssertionError, KeyError, IndexError, TypeError, ValueError) as error:
        missing = NoDesignProbe(env, f"{type(error).__name__}: {error}")
        env.log.info("design state of the windows: %s", missing.reason_line())
        return missing


def busy_windows(spans, first, until, length=WINDOW_CYCLES):
    """(start, busy share) of every whole window of one channel from its first data beat up to
    a cycle. A codeword span counts its 288 words, spread over the cycles it covers."""
    windows = []
    start = first
    while start + length <= until:
        end = start + length
        words = 0.0
        for begin, last in spans:
            overlap = min(last, end - 1) - max(begin, start) + 1
            if overlap > 0:
                words += overlap * onfi.CW_WORDS / (last - begin + 1)
        windows.append((start, words / length))
        start = end
    return windows


class LastBeatProbe:
    """Last beat to AXI write of every host-read codeword. Each codeword is named by the tag
    of the codeword at its column, counted from the column of its data out, so data outs
    that stream several slots or continue after a stop are placed right. The raw page that
    the codeword came from is kept for the level-1 iteration count."""

    def __init__(self, env, reads_by_lpn):
        self.env = env
        self.reads_by_lpn = reads_by_lpn
        self.current = {}
        self.raw = {}
        self.ends = []
        self.stamps = {}
        for phy in env.phys:
            phy.listeners.append(self.on_op)
            phy.codeword_listeners.append(self.on_codeword)
        env.aw_listeners.append(self.on_aw)
        flash = env.flash
        original = flash.raw_page

        def capture(die, block, page, plane):
            data = original(die, block, page, plane)
            self.raw[(die.number, block, page, plane)] = data
            return data

        flash.raw_page = capture

    def on_op(self, op):
        if op.status_op or not op.cmds:
            return
        if op.cmds[-1] == onfi.COLUMN_END and op.row() is not None:
            die = self.env.geometry.die_number(op.channel, op.ce)
            page_key = (die, *self.env.rows.decode(op.row()))
            self.current[(op.channel, op.ce)] = [page_key, op.column() // onfi.CW_BYTES, self.raw.get(page_key)]
        else:
            self.current.pop((op.channel, op.ce), None)

    def on_codeword(self, channel, ce, start, end, between):
        entry = self.current.get((channel, ce))
        if entry is None:
            return
        page_key, position, raw = entry
        entry[1] += 1
        tag = self.env.flash.codeword_tag(*page_key, position)
        read = self.reads_by_lpn.get(tag.lpn) if tag is not None and tag.crc_ok else None
        if read is not None and read.addr is not None:
            self.ends.append((read.addr + 1024 * tag.cw_index, end + PHY_RX_LATENCY, (*page_key, position), raw,
                              channel))

    def on_aw(self, address, stamp):
        self.stamps.setdefault(address, stamp)

    def latencies(self):
        """Latencies of every codeword matched to its AXI write, and those over the limit whose
        raw bits level 1 corrects within CONVERGED_ITERATIONS. A codeword without its raw page
        counts against the limit."""
        latencies = []
        slow = []
        for address, ready, key, raw, channel in self.ends:
            stamp = self.stamps.get(address)
            if stamp is None or stamp < ready:
                continue
            latency = stamp - ready
            latencies.append(latency)
            if latency <= LAST_BEAT_LIMIT:
                continue
            iterations = None
            if raw is not None:
                start = key[4] * onfi.CW_BYTES
                bits = np.unpackbits(np.frombuffer(raw[start:start + onfi.CW_BYTES], dtype=np.uint8),
                                     bitorder="little")
                result = ldpc_bf.decode(bits)
                iterations = result.iterations if result.converged else None
            if raw is None or (iterations is not None and iterations <= CONVERGED_ITERATIONS):
                slow.append((address, latency, iterations, channel))
        return latencies, slow


class DesignProbe:
    """Samples die context states, die queues, the sequencers, staging slots and the op pool."""

    def __init__(self, env):
        self.env = env
        geometry = env.geometry
        top = env.dut.u_dut.u_top
        self.dsched = top.u_dsched
        self.die_states = {}
        self.chans = []
        for channel in range(geometry.channels):
            chan = child(child(self.dsched, "g_chan", channel), "u_chan")
            self.chans.append(chan)
            for ce in range(geometry.ces):
                die = geometry.die_number(channel, ce)
                self.die_states[die] = child(child(chan, "g_die", ce), "u_die").state
        self.seqs = [child(child(top, "g_channel", channel), "u_chan").u_seq for channel in range(geometry.channels)]
        self.stage = top.u_stage.u_slots
        self.pool = self.dsched.u_pool
        self.state_names = enum_names(ROOT / "rtl" / "anf_dsched_pkg.sv", "anf_dsched_state_e")
        self.group_of = {}
        for group, members in DIE_GROUPS.items():
            for name in members:
                assert name in self.state_names, f"die state {name} not in anf_dsched_state_e"
                self.group_of[self.state_names.index(name)] = group
        self.seq_names = enum_names(ROOT / "rtl" / "anf_chan_seq.sv", "seq_state_e")

    def seq_kind(self, seq):
        name = self.seq_names[int(seq.state.value)]
        gap = int(seq.u_timer.gap_count.value) != 0
        if name == "S_IDLE":
            return "idle"
        if name == "S_DATA_OUT":
            if gap:
                return "column gap"
            if int(seq.beat.value) != 0 or int(seq.out_start_ok.value):
                return "transfer"
            if int(seq.desc_count.value) <= int(seq.out_cw.value):
                return "no descriptor"
            if not int(seq.credit_ok.value):
                return "no credit"
            return "frame wait"
        if name in ("S_PREFIX", "S_OPCODE", "S_ADDR", "S_CONFIRM", "S_CAPTURE", "S_FEAT_CMD", "S_FEAT_ADDR",
                    "S_FEAT_DATA"):
            return "command"
        if name == "S_DONE":
            return "end gap"
        return "other"

    def die_queues(self):
        value = int(self.dsched.queues.value)
        flags = {}
        for die in range(self.env.geometry.dies):
            entry = value >> (QUEUE_BITS * die)
            flags[die] = (bool(entry >> QUEUE_READ_BIT & 1), bool(entry >> QUEUE_RECOV_BIT & 1))
        return flags

    def sample(self):
        groups = collections.Counter()
        for die, handle in self.die_states.items():
            groups[self.group_of.get(int(handle.value), "other")] += 1
        seq = collections.Counter(self.seq_kind(seq) for seq in self.seqs)
        queues = self.die_queues()
        used = int(self.stage.used.value)
        mask = (1 << STAGE_COUNT_W) - 1
        return {
            "dies": groups,
            "seq": seq,
            "no_read": [die for die, (read, _) in queues.items() if not read],
            "recov": sum(1 for _, recov in queues.values() if recov),
            "stage_free": int(self.stage.free_count.value),
            "stage_host_read": used & mask,
            "stage_recov": used >> (3 * STAGE_COUNT_W) & mask,
            "ops": int(self.pool.ops_used.value),
        }

    def dump(self):
        """Every die context that is not idle, and each channel's commands in flight."""
        log = self.env.log
        queues = self.die_queues()
        for die, handle in sorted(self.die_states.items()):
            name = self.state_names[int(handle.value)]
            if name != "DIE_IDLE" or any(queues[die]):
                log.info("  die %d: %s, host reads queued %d, recovery reads queued %d", die, name, *queues[die])
        for channel, (chan, seq) in enumerate(zip(self.chans, self.seqs)):
            log.info("  channel %d: %d transfers in flight, bus lock %d, sequencer %s", channel,
                     int(chan.long_out.value), int(chan.out_lock.value), self.seq_names[int(seq.state.value)])

        # The die model and PHY side of every die whose context waits on the array
        geometry = self.env.geometry
        for die, handle in sorted(self.die_states.items()):
            if self.group_of.get(int(handle.value)) != "array":
                continue
            channel, ce = geometry.die_channel(die), geometry.die_ce(die)
            phy = self.env.phys[channel]
            model = self.env.flash.dies[die]
            log.info("  die %d model: in flight %s, suspended %s, array ready at %d, cache %s, register %s | PHY "
                     "busy count %d, hold %d, R/B# %d, actions queued %d", die, model.inflight, model.suspended,
                     model.array_ready_at, model.cache_pages, model.data_reg, int(phy.handle.busy_count[ce].value),
                     int(phy.handle.busy_hold[ce].value), int(phy.handle.phy_rb_n.value) >> ce & 1, len(phy.queue))
        for text in self.env.flash.errors[-6:]:
            log.info("  die model error: %s", text)
        for phy in self.env.phys:
            for text in phy.errors[-3:]:
                log.info("  PHY error: %s", text)


class ReadLedger:
    """Per die: reads taken into anf_dsched, slots moved, array read times."""

    def __init__(self, env):
        self.env = env
        self.entered = collections.Counter()
        self.codewords = collections.Counter()
        self.recovery_outs = collections.Counter()
        self.current = {}
        self.out_codewords = {}
        self.out_place = {}
        self.recovery_keys = []
        self.array_cycles = collections.defaultdict(list)
        self.first_out = {}
        self.last_out = {}
        self.host_entered = 0
        self.run_reads = None
        self.last_queued = None
        for phy in env.phys:
            phy.listeners.append(self.on_op)
            phy.codeword_listeners.append(self.on_codeword)

    async def watch_intake(self):
        dut = self.env.dut
        last = int(dut.dsched_read_seq.value)
        while True:
            await ValueChange(dut.dsched_read_seq)
            seq = int(dut.dsched_read_seq.value)
            die = int(dut.dsched_read_ppa.value) & ((1 << DIE_W) - 1)
            # Count by sequence, because transfers in back-to-back cycles can show as one change
            step = (seq - last) & 0xFFFFFFFF
            self.entered[die] += step
            last = seq
            if int(dut.dsched_read_class.value) == HOST_CLASS:
                self.host_entered += step
                if self.host_entered >= self.run_reads and self.last_queued is None:
                    self.last_queued = int(dut.dsched_read_cycle.value)

    def on_codeword(self, channel, ce, start, end, between):
        die = self.env.geometry.die_number(channel, ce)
        self.codewords[die] += 1
        if die in self.out_codewords:
            self.out_codewords[die] += 1
        self.first_out.setdefault(die, start)
        self.last_out[die] = end

    def end_data_out(self, die):
        """A data out of exactly one codeword is a recovery read's."""
        count = self.out_codewords.pop(die, None)
        record = self.current.get(die)
        if count is None or record is None:
            return
        if count == 1:
            self.recovery_outs[die] += 1
            record["single"] += 1
            block, page, plane, column = self.out_place[die]
            slot, codeword = divmod(column // onfi.CW_BYTES, CODEWORDS_PER_SLOT)
            self.recovery_keys.append((die, block, page, plane, CODEWORDS_PER_SLOT * slot + codeword))
        else:
            record["codewords"] += count

    def close(self, die):
        """End the die's last array read once its data outs are known."""
        self.end_data_out(die)
        self.current.pop(die, None)

    def on_op(self, op):
        geometry = self.env.geometry
        die = geometry.die_number(op.channel, op.ce)
        cmds = op.cmds
        if not cmds:
            return
        self.end_data_out(die)
        if cmds[-1] == onfi.READ_END and op.row() is not None:
            self.close(die)
            self.current[die] = {"codewords": 0, "single": 0}
            self.array_cycles[die].append(op.start)
        elif cmds[-1] == onfi.CACHE_SEQ:
            previous = self.current.get(die)
            self.close(die)
            if previous is not None:
                self.current[die] = {"codewords": 0, "single": 0}
            self.array_cycles[die].append(op.start)
        elif cmds[-1] == onfi.COLUMN_END and op.row() is not None:
            self.out_codewords[die] = 0
            self.out_place[die] = (*self.env.rows.decode(op.row()), op.column())

    def queued(self, die):
        return self.entered[die] - self.codewords[die] // CODEWORDS_PER_SLOT

    def finish(self):
        for die in list(self.current):
            self.close(die)


class RunMonitor:
    """Window by window: bus busy per channel, reads queued per die, the testbench's own
    issue rate and command queue occupancy, and the sampled design state."""

    def __init__(self, env, probe, ledger, design, die_of_lpn, raw_errors):
        self.env = env
        self.probe = probe
        self.ledger = ledger
        self.design = design
        self.die_of_lpn = die_of_lpn
        self.raw_errors = raw_errors
        self.recovery_seen = 0
        self.recovery_positions = set()
        self.pushed = 0
        self.open_reads = collections.Counter()
        self.windows = []
        self.dumps = 0
        self.running = True
        env.frontend.listeners.append(self.on_command)

    def push(self, lpn):
        self.pushed += 1
        self.open_reads[self.die_of_lpn[lpn]] += 1

    def on_command(self, event, command):
        if event == "response" and command.lpn in self.die_of_lpn:
            self.open_reads[self.die_of_lpn[command.lpn]] -= 1

    async def run(self):
        dut = self.env.dut
        window_start = self.env.cycle()
        pushed_start = self.pushed
        done_start = self.env.frontend.responses
        collected = []
        while self.running:
            await ClockCycles(dut.clk, SAMPLE_CYCLES)
            sample = self.design.sample()
            sample["cycle"] = self.env.cycle()
            sample["cmdq"] = self.env.frontend.accepted - self.env.frontend.responses
            dies = range(self.env.geometry.dies)
            sample["tb_empty"] = sum(1 for die in dies if self.open_reads[die] <= 0)
            sample["queued"] = sum(max(0, self.ledger.queued(die)) for die in dies)
            collected.append(sample)
            if sample["cycle"] - window_start >= WINDOW_CYCLES:
                self.close_window(window_start, sample["cycle"], collected, pushed_start, done_start)
                window_start = sample["cycle"]
                pushed_start = self.pushed
                done_start = self.env.frontend.responses
                collected = []
        if collected:
            self.close_window(window_start, self.env.cycle(), collected, pushed_start, done_start)

    def close_window(self, start, end, samples, pushed_start, done_start):
        window = self.summarize(start, end, samples, self.pushed - pushed_start,
                                self.env.frontend.responses - done_start)
        self.windows.append(window)
        self.log_new_recoveries()
        self.raw_errors.decode_pending(self.env.log)
        if window["done"] == 0 and window["cmdq"] > 0 and self.dumps < STALL_DUMPS:
            self.dumps += 1
            self.env.log.info("no read returned in window %d-%d, die contexts and channels:", start, end)
            self.design.dump()

    def log_new_recoveries(self):
        """The first single-codeword read of a codeword position is its owner's, because peer
        reads come only with the rebuild at the end of the ladder."""
        keys = self.ledger.recovery_keys
        for key in keys[self.recovery_seen:]:
            if key[1:] in self.recovery_positions:
                continue
            self.recovery_positions.add(key[1:])
            self.env.log.info("  recovery reads for die %d block %d page %d plane %d codeword %d: %s", *key,
                              self.raw_errors.describe(self.raw_errors.judge(key)))
        self.recovery_seen = len(keys)
        self.env.log.info("  codeword positions with recovery reads so far: %d", len(self.recovery_positions))

    def summarize(self, start, end, samples, pushed, done):
        count = len(samples)
        dies = collections.Counter()
        seq = collections.Counter()
        no_read = collections.Counter()
        for sample in samples:
            dies.update(sample["dies"])
            seq.update(sample["seq"])
            no_read.update(sample["no_read"])
        busy = []
        for channel in range(self.env.geometry.channels):
            covered = 0
            for first, last in self.probe.spans[channel]:
                covered += max(0, min(last, end) - max(first, start) + 1)
            busy.append(covered / max(1, end - start))
        channels = self.env.geometry.channels
        window = {
            "start": start,
            "end": end,
            "busy": busy,
            "pushed": pushed,
            "done": done,
            "cmdq": sum(sample["cmdq"] for sample in samples) / count,
            "queued": sum(sample["queued"] for sample in samples) / count,
            "tb_empty": sum(sample["tb_empty"] for sample in samples) / count,
            "no_read": sum(no_read.values()) / count,
            "never_empty": [die for die in range(self.env.geometry.dies) if no_read[die] == 0],
            "recov": max(sample["recov"] for sample in samples),
            "dies": {group: dies[group] / count for group in ("array", "out", "stage", "idle", "other")},
            "seq": {kind: seq[kind] / (count * channels) for kind in SEQ_KINDS},
            "stage_free": min(sample["stage_free"] for sample in samples),
            "stage_host_read": max(sample["stage_host_read"] for sample in samples),
            "stage_recov": max(sample["stage_recov"] for sample in samples),
            "ops": max(sample["ops"] for sample in samples),
        }
        log = self.env.log
        log.info("window %d-%d: busy %s", start, end, " ".join(f"{100 * value:.0f}%" for value in busy))
        log.info("  testbench: %d reads pushed, %d returned, %.0f in the command queue, dies without an open "
                 "read %.1f", pushed, done, window["cmdq"], window["tb_empty"])
        if isinstance(self.design, NoDesignProbe):
            window["no_read"] = None
            log.info("  data outs owed %.0f | design state %s", window["queued"], self.design.reason_line())
            return window
        log.info("  dies: without a queued host read %.1f, with a recovery read max %d, data outs owed %.0f | "
                 "contexts: array %.1f, data out %.1f, staging wait %.1f, idle %.1f, other %.1f",
                 window["no_read"], window["recov"], window["queued"],
                 *(window["dies"][group] for group in ("array", "out", "stage", "idle", "other")))
        log.info("  sequencers: %s", ", ".join(f"{kind} {100 * window['seq'][kind]:.1f}%" for kind in SEQ_KINDS))
        log.info("  staging: free min %d, host read max %d, recovery max %d | op pool max %d", window["stage_free"],
                 window["stage_host_read"], window["stage_recov"], window["ops"])
        return window


def read_order(env, lpns, members):
    """Page by page over every die: the eight reads of one die's page in a row, then the same
    page of the next die. Every die then has its next pages queued for the whole run."""
    places = {}
    for index, lpn in enumerate(lpns):
        die, page, plane, slot, _ = expected_place(env, index, members)
        places[lpn] = (page, die, plane, slot)
    return sorted(lpns, key=lambda lpn: places[lpn])


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def test_read_stream_full(dut):
    """Every die of eight channels reads its pages at the full-size array read time with
    0.3% raw bit errors: channel busy on every channel and array reads per page."""
    assert ERROR_MODEL in ("voltage", "bsc"), f"ANF_STREAM_ERRORS is {ERROR_MODEL}, not voltage or bsc"
    if ERROR_MODEL == "voltage":
        errors = die_model.ErrorModel.voltage(STREAM_BER)
    else:
        errors = die_model.ErrorModel(base_ber=STREAM_BER)
    if STREAM_SIZE == "ci":
        env = AnfEnv(dut, fill_timeout=0xFFFFFF, backpressure=False, errors=errors)
    else:
        env = AnfEnv(dut, fill_timeout=0xFFFFFF, backpressure=False, errors=errors, geometry=FULL_GEOMETRY,
                     capacity=1 << 14)
    await env.start()
    await env.reset_dut(8)
    await env.wait_ready(**({} if STREAM_SIZE == "ci" else {"limit": READY_LIMIT_FULL}))
    dut._log.info("%s size, %d channels of %d dies, %d stripes, %s error model (sigma %s)", STREAM_SIZE,
                  env.geometry.channels, env.geometry.ces, STRIPES, ERROR_MODEL, errors.sigma)

    # Load the firmware policy before intake
    env.vendor.offset_values = OFFSET_VALUES
    policy = {
        "RECOVERY": env.compose("RECOVERY", STEP_ENABLE=RECOVERY_STEPS, SWEEP_OFFSETS=SWEEP_STEPS),
        "STAGE_MIN": env.compose("STAGE_MIN", **STAGE_MIN),
        "RESUME_WINDOW": RESUME_WINDOW,
        "TIMEOUT_READ": TIMEOUT_READ,
    }
    dut._log.info("policy: sweep of %d steps at offsets %s, steps %X, STAGE_MIN %s, RESUME_WINDOW %d, "
                  "TIMEOUT_READ %d", SWEEP_STEPS, OFFSET_VALUES[:SWEEP_STEPS + 1], RECOVERY_STEPS, STAGE_MIN,
                  RESUME_WINDOW, TIMEOUT_READ)
    await env.configure(extra=policy)
    members = stripe_members(env)
    lpns = list(range(STRIPES * (len(members) - 1) * SLOTS_PER_DIE_WORDLINE))
    dut._log.info("writing %d LPNs over %d dies, %d stripes", len(lpns), len(members), STRIPES)
    await write_and_flush(env, lpns)
    await env.wait_quiet(1000)

    dut._log.info("array read set to %d cycles for the read stream", ARRAY_READ_CYCLES)
    timing = die_model.DieTiming.realistic()
    env.flash.timing.t_r = ARRAY_READ_CYCLES
    env.flash.timing.t_rcbsy = timing.t_rcbsy
    stats_before = dict(env.flash.stats)
    events_before = {index: await event_count(env, index) for index in (UNCORRECTABLE_EVENT, DIE_TIMEOUT_EVENT)}
    recovery_before = {name: await env.regs.read(name) for name in RECOVERY_COUNTERS}
    reads_by_lpn = {}
    probe = StreamProbe(env, reads_by_lpn)
    last_beats = LastBeatProbe(env, reads_by_lpn)
    ledger = ReadLedger(env)
    die_of_lpn = {lpn: expected_place(env, index, members)[0] for index, lpn in enumerate(lpns)}
    ledger.run_reads = len(lpns)
    raw_errors = DefaultLevelErrors(env.flash)
    monitor = RunMonitor(env, probe, ledger, design_probe(env), die_of_lpn, raw_errors)
    meter = BusMeter(env, WINDOW_CYCLES)
    array_reads = ArrayReadCauses(env, reads_by_lpn, await ArrayReadCauses.sweep_count(env))
    cocotb.start_soon(ledger.watch_intake())
    cocotb.start_soon(monitor.run())

    start = env.cycle()
    reads = []
    order = read_order(env, lpns, members)
    dut._log.info("reading %d LPNs page by page over every die", len(order))
    for lpn in order:
        read = await env.read(lpn)
        reads_by_lpn[lpn] = read
        reads.append(read)
        monitor.push(lpn)
        if len(reads) % 500 == 0:
            dut._log.info("%d reads queued at cycle %d", len(reads), env.cycle())
    dut._log.info("last read sent to the block at cycle %d", env.cycle())
    await env.wait_done(reads, 40_000_000)
    queued_end = ledger.last_queued
    assert queued_end is not None, (f"{ledger.host_entered} host reads seen entering their die queues, "
                                    f"{len(reads)} sent")
    dut._log.info("last read of the run queued on its die at cycle %d", queued_end)
    end = env.cycle()
    monitor.running = False
    ledger.finish()
    dut._log.info("%d reads in %d cycles", len(reads), end - start)

    # Channel busy over the whole run, for comparison with earlier runs
    for channel in range(env.geometry.channels):
        share, window = probe.busy_share(channel)
        dut._log.info("channel %d: data bus busy %.1f%% of %d cycles from its first to its last data beat", channel,
                      100 * share, window)

    # Channel busy by window, from each channel's first data beat until the last read was queued
    lowest = {}
    low_windows = []
    window_counts = {}
    for channel in range(env.geometry.channels):
        spans = probe.spans[channel]
        first = min(start for start, _ in spans) if spans else None
        windows = busy_windows(spans, first, queued_end) if first is not None else []
        window_counts[channel] = len(windows)
        for index, (window_start, share) in enumerate(windows):
            if index < len(meter.windows(channel)):
                dut._log.info("channel %d window %d from cycle %d: busy %.1f%% | %s", channel, index, window_start,
                              100 * share, meter.window_line(channel, index))
            else:
                meter.problems.append(f"channel {channel} window {index}: no meter totals latched")
                dut._log.error("%s", meter.problems[-1])
        last_beat = max(end for _, end in spans) if spans else None
        drain = last_beat - queued_end if last_beat is not None else None
        if windows:
            worst = min(windows, key=lambda window: window[1])
            lowest[channel] = worst[1]
            low_windows += [(channel, start, share) for start, share in windows if share < CHANNEL_BUSY_LIMIT]
            dut._log.info("channel %d: %d windows of %d cycles from cycle %d, lowest %.1f%% at cycle %d (limit "
                          "%.0f%%), drain %d cycles after the last read was queued", channel, len(windows),
                          WINDOW_CYCLES, first, 100 * worst[1], worst[0], 100 * CHANNEL_BUSY_LIMIT, drain)
        else:
            dut._log.error("channel %d: no whole window between its first data beat (%s) and the last read "
                           "queued (%d)", channel, first, queued_end)
    dut._log.info("lowest window per channel: %s", " ".join(f"{100 * lowest[channel]:.1f}%" if channel in lowest
                                                           else "none" for channel in range(env.geometry.channels)))
    dut._log.info("run end: last read answered %d cycles after the last read was queued", end - queued_end)

    # Bus time by cause
    meter.log_windows("bus cycles by cause, whole windows from each channel's first data word until the last "
                      "read was queued", window_counts)
    meter.log_run("bus cycles by cause, each channel's first data word to its last")

    # Last beat to AXI write inside the stream
    latencies, slow = last_beats.latencies()
    if latencies:
        dut._log.info("last beat to AXI write in the stream: max %d, mean %.1f cycles over %d codewords, %d over "
                      "%d cycles, %d of them with level 1 within %d iterations (limit 0)", max(latencies),
                      sum(latencies) / len(latencies), len(latencies),
                      sum(1 for latency in latencies if latency > LAST_BEAT_LIMIT), LAST_BEAT_LIMIT, len(slow),
                      CONVERGED_ITERATIONS)

    # Array reads per page and their causes
    codewords = sum(len(spans) for spans in probe.spans.values())
    array_ops = (env.flash.stats["array_reads"] - stats_before.get("array_reads", 0)
                 + env.flash.stats["cache_reads"] - stats_before.get("cache_reads", 0))
    pages = codewords / onfi.CW_PER_PAGE
    dut._log.info("array reads per page moved: %.3f (%d array reads, %.1f pages)",
                  array_ops / pages if pages else float("nan"), array_ops, pages)
    array_reads.log_table("array reads by cause")
    dut._log.info("%s", raw_errors.line())
    raw_errors.decode_pending(env.log)
    raw_errors.log_summary(env.log)
    array_reads.log_recoveries(raw_errors)
    dut._log.info("recovery data outs of one codeword: %d", sum(ledger.recovery_outs.values()))

    # Whether the level-1 model corrects the raw reads of codewords that went to recovery
    for key in ledger.recovery_keys[:RECOVERY_SAMPLES]:
        dut._log.info("recovery read of %s: (level-1, level-2) model outcome per raw read %s", key,
                      probe.model_outcomes(key, env.llr_entries))

    # Decoding and recovery
    sample = [key for _, _, key in probe.ends[::max(1, len(probe.ends) // 48)]][:48]
    counts = [value for value in (probe.iterations(key) for key in sample) if value is not None]
    if counts:
        dut._log.info("level-1 iterations (bit-exact model on %d raw codewords of the run): average %.2f, max %d",
                      len(counts), sum(counts) / len(counts), max(counts))
    else:
        dut._log.info("level-1 iterations: no raw codewords captured")
    recovery = {name: await env.regs.read(name) - recovery_before[name] for name in RECOVERY_COUNTERS}
    dut._log.info("recovery counters: %s", ", ".join(f"{name} {value}" for name, value in recovery.items()))
    events = {index: await event_count(env, index) - events_before[index] for index in events_before}
    dut._log.info("events: uncorrectable %d, die timeout %d", events[UNCORRECTABLE_EVENT], events[DIE_TIMEOUT_EVENT])

    # Offered load and completion over the run
    responses = sorted(read.response_cycle for read in reads)
    for fraction in (0.25, 0.5, 0.75, 1.0):
        index = max(0, int(fraction * len(responses)) - 1)
        dut._log.info("%.0f%% of reads done %d cycles after the first was queued", 100 * fraction,
                      responses[index] - start)
    first_dout = min(ledger.first_out.values())
    last_dout = max(ledger.last_out.values())
    inside = [window for window in monitor.windows if window["start"] >= first_dout and window["end"] <= last_dout]
    if isinstance(monitor.design, NoDesignProbe):
        dut._log.info("windows inside the data outs in which some die had no host read queued in anf_dsched: %s",
                      monitor.design.reason_line())
    else:
        starved = [window for window in inside if window["no_read"] > 0]
        dut._log.info("windows inside the data outs in which some die had no host read queued in anf_dsched: %d of "
                      "%d, first at cycle %s", len(starved), len(inside), starved[0]["start"] if starved else "none")
    for die in sorted(ledger.last_out, key=lambda die: ledger.last_out[die])[-4:]:
        dut._log.info("die %d: data outs %d to %d, %d codewords, %d array reads, the last at %s", die,
                      ledger.first_out[die], ledger.last_out[die], ledger.codewords[die],
                      len(ledger.array_cycles[die]), ledger.array_cycles[die][-4:])

    uncorrectable = [read for read in reads if read.status == UNCORRECTABLE]
    failed = [read for read in reads if read.status != OK]
    dut._log.info("%d of %d reads returned UNCORRECTABLE, %d a status other than OK", len(uncorrectable), len(reads),
                  len(failed))

    # Per channel: UNCORRECTABLE reads and slow codewords
    geometry = env.geometry
    for channel in range(geometry.channels):
        lost = sum(1 for read in uncorrectable if geometry.die_channel(die_of_lpn[read.lpn]) == channel)
        late = sum(1 for item in slow if item[3] == channel)
        dut._log.info("channel %d: %d reads UNCORRECTABLE, %d codewords over %d cycles from last beat to AXI with "
                      "level 1 within %d iterations", channel, lost, late, LAST_BEAT_LIMIT, CONVERGED_ITERATIONS)
    env.finish()
    assert not failed, f"{failed[0].name()} returned a status other than OK"
    assert not meter.problems, f"bus meter: {meter.problems[0]}"
    missing = [channel for channel in range(env.geometry.channels) if channel not in lowest]
    assert not missing, f"channels {missing} have no whole {WINDOW_CYCLES}-cycle window to measure"
    if STREAM_SIZE == "full":
        short = {channel: count for channel, count in window_counts.items() if count < MIN_WINDOWS}
        assert not short, f"channels with fewer than {MIN_WINDOWS} whole windows (channel: windows): {short}"
    assert not low_windows, (f"{len(low_windows)} windows under {100 * CHANNEL_BUSY_LIMIT:.0f}%, first channel "
                             f"{low_windows[0][0]} at cycle {low_windows[0][1]} with {100 * low_windows[0][2]:.1f}%")
    assert latencies, "no codeword matched to its AXI write"
    assert not slow, f"{len(slow)} codewords over {LAST_BEAT_LIMIT} cycles, first {slow[:3]}"
