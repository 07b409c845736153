"""Bus time and array read causes of a read stream"""

import collections

import numpy as np

import cocotb
from cocotb.triggers import ValueChange

from dv.env import onfi

# Bus cycle causes in the order of the counters of anf_tb_phy_meter
BUS_CAUSES = ("data", "command", "gap", "suspend", "axi_held", "not_started", "paused", "array_busy", "no_work")
BUS_TITLES = {
    "data": "data words",
    "command": "command and address words",
    "gap": "timing gaps",
    "suspend": "suspend stops",
    "axi_held": "page ready, AXI write held",
    "not_started": "page ready, data out not started",
    "paused": "page ready, data out paused",
    "array_busy": "no page ready, a die busy",
    "no_work": "no page ready, no die busy",
}
COUNT_BITS = 32
COUNT_MASK = (1 << COUNT_BITS) - 1

READ_CAUSES = ("host, one plane", "host, two planes", "cache read", "host page read again", "sweep offset read",
               "soft strobe", "rebuild peer read", "GC read")
# Sweep reads of one codeword when SWEEP_OFFSETS is 0 or above 16
SWEEP_DEFAULT = 16
SWEEP_STEP_BIT = 1


def unpack(value):
    return [value >> (COUNT_BITS * index) & COUNT_MASK for index in range(len(BUS_CAUSES))]


def difference(later, earlier):
    return [after - before for after, before in zip(later, earlier)]


def cause_table(log, title, columns, names, titles):
    """One table with a row per cause and a column per channel, in cycles and shares."""
    width = 20
    label = max(len(titles[name]) for name in names) + 2
    log.info("%s", title)
    log.info("  %s%s", "".ljust(label), "".join(f"ch{channel}".rjust(width) for channel in columns))
    totals = {channel: sum(values) for channel, values in columns.items()}
    for index, name in enumerate(names):
        cells = []
        for channel, values in columns.items():
            share = 100.0 * values[index] / totals[channel] if totals[channel] else 0.0
            cells.append(f"{values[index]:,} ({share:.1f}%)".rjust(width))
        log.info("  %s%s", titles[name].ljust(label), "".join(cells))
    log.info("  %s%s", "total".ljust(label), "".join(f"{totals[channel]:,}".rjust(width) for channel in columns))


class BusMeter:
    """Bus time by cause of every channel, counted per cycle in anf_tb_phy_meter. Python
    takes the totals at the end and the totals latched at each window boundary."""

    def __init__(self, env, window):
        self.env = env
        self.window = window
        self.latches = {phy.channel: [] for phy in env.phys}
        self.problems = []
        for phy in env.phys:
            handle = phy.handle
            handle.cfg_meter_window.value = window
            handle.cfg_suspend_program.value = env.vendor.prog_suspend
            handle.cfg_suspend_erase.value = env.vendor.erase_suspend
            handle.cfg_meter_enable.value = 1
            cocotb.start_soon(self.watch(phy))

    async def watch(self, phy):
        while True:
            await ValueChange(phy.handle.meter_window_seq)
            self.latches[phy.channel].append(unpack(int(phy.handle.meter_window_totals.value)))

    def windows(self, channel):
        """Counts of every whole window of the channel, from its first data word."""
        counts = []
        previous = [0] * len(BUS_CAUSES)
        for latch in self.latches[channel]:
            counts.append(difference(latch, previous))
            previous = latch
        return counts

    def first_and_last(self, channel):
        handle = self.env.phys[channel].handle
        return int(handle.meter_first_cycle.value), int(handle.meter_last_cycle.value)

    def run_counts(self, channel):
        """Counts from the channel's first data word to its last."""
        return unpack(int(self.env.phys[channel].handle.meter_last_totals.value))

    def log_run(self, title):
        columns = {channel: self.run_counts(channel) for channel in self.latches}
        cause_table(self.env.log, title, columns, BUS_CAUSES, BUS_TITLES)
        for channel, values in columns.items():
            first, last = self.first_and_last(channel)
            span = last - first + 1
            if sum(values) != span:
                self.problems.append(f"channel {channel}: {sum(values)} cycles counted between its first and last "
                                     f"data word, {span} apart")
                self.env.log.error("%s", self.problems[-1])
        return columns

    def log_windows(self, title, counts):
        """The sum of the first counts[channel] windows of every channel."""
        columns = {}
        for channel, count in counts.items():
            windows = self.windows(channel)[:count]
            columns[channel] = [sum(values) for values in zip(*windows)] if windows else [0] * len(BUS_CAUSES)
        cause_table(self.env.log, title, columns, BUS_CAUSES, BUS_TITLES)
        return columns

    def window_line(self, channel, index):
        """One window of one channel as shares of its cycles, largest idle causes first."""
        values = self.windows(channel)[index]
        total = sum(values) or 1
        idle = sorted(((value, name) for value, name in zip(values, BUS_CAUSES) if name != "data"), reverse=True)
        return f"data {100.0 * values[0] / total:.1f}%, " + ", ".join(
            f"{BUS_TITLES[name]} {100.0 * value / total:.1f}%" for value, name in idle if value)


class ArrayReadCauses:
    """Every array read of the run with its cause, from the decoded PHY operations, the
    die model's tags and the host reads.

    A read whose data outs are all of one codeword is a recovery read. Its codeword
    position (block, page, plane, codeword) names the recovery: the die with the most
    such reads of the position owns it, and the reads of the other dies there are
    rebuild peer reads. The owner's first SWEEP_OFFSETS + 1 reads are the sweep and the
    rest the soft re-read, so a fresh level-2 read counts as a sweep read. A read whose
    data outs carry no LPN with a host read in flight is a GC read."""

    def __init__(self, env, reads_by_lpn, sweep_reads):
        self.env = env
        self.reads_by_lpn = reads_by_lpn
        self.sweep_reads = sweep_reads
        self.records = []
        self.by_die = collections.defaultdict(list)
        self.queued_plane = {}
        self.out = {}
        for phy in env.phys:
            phy.listeners.append(self.on_op)
            phy.codeword_listeners.append(self.on_codeword)

    @staticmethod
    async def sweep_count(env):
        """Reads of one sweep, including its read at the calibrated step, or 0 when it is off."""
        value = await env.regs.read("RECOVERY")
        steps = (value & env.defs["ANF_RECOVERY_STEP_ENABLE_MASK"]) >> env.defs["ANF_RECOVERY_STEP_ENABLE_SHIFT"]
        offsets = (value & env.defs["ANF_RECOVERY_SWEEP_OFFSETS_MASK"]) >> env.defs["ANF_RECOVERY_SWEEP_OFFSETS_SHIFT"]
        if not steps >> SWEEP_STEP_BIT & 1:
            return 0
        return (offsets if 0 < offsets <= SWEEP_DEFAULT else SWEEP_DEFAULT) + 1

    def open_record(self, die, block, page, planes, cache, start):
        record = {"die": die, "block": block, "page": page, "planes": planes, "cache": cache, "start": start,
                  "outs": [], "host": False}
        self.records.append(record)
        self.by_die[die].append(record)

    def on_op(self, op):
        if op.status_op or not op.cmds:
            return
        die = self.env.geometry.die_number(op.channel, op.ce)
        closing = op.cmds[-1]
        self.out.pop(die, None)
        if closing == onfi.READ_MULTI and op.row() is not None:
            self.queued_plane[die] = self.env.rows.decode(op.row())[2]
        elif closing == onfi.READ_END and op.row() is not None:
            block, page, plane = self.env.rows.decode(op.row())
            planes = {plane}
            if die in self.queued_plane:
                planes.add(self.queued_plane.pop(die))
            self.open_record(die, block, page, planes, False, op.start)
        elif closing == onfi.CACHE_SEQ and self.by_die[die]:
            previous = self.by_die[die][-1]
            self.open_record(die, previous["block"], previous["page"] + 1, set(previous["planes"]), True, op.start)
        elif closing == onfi.COLUMN_END and op.row() is not None:
            block, page, plane = self.env.rows.decode(op.row())
            record = next((record for record in reversed(self.by_die[die][-3:])
                           if (record["block"], record["page"]) == (block, page) and plane in record["planes"]),
                          None)
            if record is None:
                return
            position = op.column() // onfi.CW_BYTES
            out = {"plane": plane, "position": position, "codewords": 0}
            record["outs"].append(out)
            self.out[die] = out
            tag = self.env.flash.codeword_tag(die, block, page, plane, position)
            read = self.reads_by_lpn.get(tag.lpn) if tag is not None else None
            if read is not None and read.response_cycle is None:
                record["host"] = True

    def on_codeword(self, channel, ce, start, end, between):
        out = self.out.get(self.env.geometry.die_number(channel, ce))
        if out is not None:
            out["codewords"] += 1

    def classify(self):
        """Cause of every array read, in the order they were issued."""
        causes = []
        seen = set()
        recovery = collections.defaultdict(list)
        for record in sorted(self.records, key=lambda record: record["start"]):
            pages = {(record["die"], record["block"], record["page"], plane) for plane in record["planes"]}
            outs = [out for out in record["outs"] if out["codewords"]]
            if record["cache"]:
                cause = "cache read"
            elif outs and all(out["codewords"] == 1 for out in outs):
                cause = None
                out = outs[0]
                recovery[(record["block"], record["page"], out["plane"], out["position"])].append(record)
            elif outs and not record["host"]:
                cause = "GC read"
            elif pages & seen:
                cause = "host page read again"
            elif len(record["planes"]) > 1:
                cause = "host, two planes"
            else:
                cause = "host, one plane"
            seen |= pages
            causes.append((record, cause))

        # Split the recovery reads of each codeword position
        named = {}
        for records in recovery.values():
            per_die = collections.Counter(record["die"] for record in records)
            owner = max(per_die, key=lambda die: (per_die[die], -min(record["start"] for record in records
                                                                     if record["die"] == die)))
            order = 0
            for record in records:
                if record["die"] != owner:
                    named[id(record)] = "rebuild peer read"
                else:
                    named[id(record)] = "sweep offset read" if order < self.sweep_reads else "soft strobe"
                    order += 1
        return [(record, cause or named[id(record)]) for record, cause in causes]

    def log_table(self, title):
        geometry = self.env.geometry
        columns = {channel: [0] * len(READ_CAUSES) for channel in range(geometry.channels)}
        for record, cause in self.classify():
            columns[geometry.die_channel(record["die"])][READ_CAUSES.index(cause)] += 1
        titles = {name: name for name in READ_CAUSES}
        cause_table(self.env.log, title, columns, READ_CAUSES, titles)
        return columns


class DefaultLevelErrors:
    """Raw bit error rate of the page reads at the default read levels, against the stored pages.
    Offset reads of the sweep and the soft re-read are left out, because their levels are
    moved on purpose."""

    def __init__(self, flash):
        self.flash = flash
        self.errors = 0
        self.bits = 0
        self.offset_reads = 0
        original = flash.raw_page

        def measure(die, block, page, plane):
            data = original(die, block, page, plane)
            stored = flash.pages.get((die.number, block, page, plane))
            if stored is None:
                return data
            if die.offsets[page % onfi.LEVELS] != 0:
                self.offset_reads += 1
                return data
            length = onfi.PAGE_DATA_BYTES
            read = np.frombuffer(data[:length], dtype=np.uint8)
            expected = np.frombuffer(stored[:length], dtype=np.uint8)
            self.errors += int(np.unpackbits(read ^ expected).sum())
            self.bits += 8 * length
            return data

        flash.raw_page = measure

    def line(self):
        rate = 100.0 * self.errors / self.bits if self.bits else float("nan")
        return (f"raw bit error rate at the default read levels: {rate:.4f}% ({self.errors} of {self.bits} bits, "
                f"{self.offset_reads} offset page reads left out)")
