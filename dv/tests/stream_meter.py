"""Bus time and array read causes of a read stream"""

import collections

import numpy as np

import cocotb
from cocotb.triggers import ValueChange

from dv.env import codeword, onfi
from dv.models import ldpc_bf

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

# Raw bit errors of a codeword from which the level-1 model is run on it
HEAVY_ERRORS = 40
ERROR_BANDS = (40, 45, 50, 55, 60)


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
        self.owners = {}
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
        self.owners = {}
        for position, records in recovery.items():
            per_die = collections.Counter(record["die"] for record in records)
            owner = max(per_die, key=lambda die: (per_die[die], -min(record["start"] for record in records
                                                                     if record["die"] == die)))
            self.owners[position] = owner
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

    def log_recoveries(self, raw_errors):
        """Every codeword that took recovery reads, with its reads by cause and its raw bit
        errors at the default levels."""
        reads = collections.defaultdict(collections.Counter)
        for record, cause in self.classify():
            outs = [out for out in record["outs"] if out["codewords"] == 1]
            if cause in ("sweep offset read", "soft strobe", "rebuild peer read") and outs:
                position = (record["block"], record["page"], outs[0]["plane"], outs[0]["position"])
                reads[position][cause] += 1
        log = self.env.log
        log.info("codeword positions with recovery reads, each under the die with the most: %d", len(self.owners))
        for position, owner in sorted(self.owners.items(), key=lambda item: (item[1], item[0])):
            key = (owner, *position)
            log.info("  die %d (channel %d) block %d page %d plane %d codeword %d: %s | owner reads %d, peer reads "
                     "%d", owner, self.env.geometry.die_channel(owner), *position,
                     raw_errors.describe(raw_errors.judge(key)),
                     reads[position]["sweep offset read"] + reads[position]["soft strobe"],
                     reads[position]["rebuild peer read"])


class DefaultLevelErrors:
    """Raw bit error rate of the page reads at the default read levels, against the stored pages.
    Offset reads of the sweep and the soft re-read are left out, because their levels are
    moved on purpose. Each codeword is counted at its first read, and those with at least
    `heavy` errors are decoded with the level-1 model as the run goes."""

    def __init__(self, flash, heavy=HEAVY_ERRORS):
        self.flash = flash
        self.heavy = heavy
        self.errors = 0
        self.bits = 0
        self.offset_reads = 0
        self.offset_pages = collections.Counter()
        self.codeword_errors = {}
        self.pending = []
        self.outcomes = {}
        original = flash.raw_page

        def measure(die, block, page, plane):
            data = original(die, block, page, plane)
            key = (die.number, block, page, plane)
            stored = flash.pages.get(key)
            if stored is None:
                return data
            if die.offsets[page % onfi.LEVELS] != 0:
                self.offset_reads += 1
                self.offset_pages[key] += 1
                return data
            length = onfi.PAGE_DATA_BYTES
            read = np.frombuffer(data[:length], dtype=np.uint8)
            expected = np.frombuffer(stored[:length], dtype=np.uint8)
            counts = np.unpackbits(read ^ expected).reshape(onfi.CW_PER_PAGE, -1).sum(axis=1)
            self.errors += int(counts.sum())
            self.bits += 8 * length
            self.note_codewords(key, read, counts)
            return data

        flash.raw_page = measure

    def note_codewords(self, page_key, read, counts):
        for position, count in enumerate(counts.tolist()):
            key = (*page_key, position)
            if key in self.codeword_errors:
                continue
            self.codeword_errors[key] = count
            if count >= self.heavy:
                start = position * onfi.CW_BYTES
                bits = np.unpackbits(read[start:start + onfi.CW_BYTES], bitorder="little")
                self.pending.append((key, bits))

    def judge(self, key, bits=None):
        """Level-1 model outcome of one codeword at the default levels: (raw bit errors,
        converged, iterations, delivered, parity). A data codeword is delivered when its
        information bits come out right, which is when its CRC and tag pass."""
        if key in self.outcomes:
            return self.outcomes[key]

        # Regenerate the raw bits where the die model reads the same bits every time
        if key[:4] not in self.flash.pages or (bits is None and self.flash.error_model.sigma is None):
            return None
        stored = np.unpackbits(np.frombuffer(self.flash.pages[key[:4]], dtype=np.uint8)
                               [key[4] * onfi.CW_BYTES:(key[4] + 1) * onfi.CW_BYTES], bitorder="little")
        if bits is None:
            bits = self.flash.codeword_bits(key)
        errors = self.codeword_errors.get(key, int(np.count_nonzero(bits != stored)))
        result = ldpc_bf.decode(bits)
        parity = self.flash.codeword_tag(*key) is None
        info_ok = bool(np.array_equal(result.word[:codeword.INFO_BITS], stored[:codeword.INFO_BITS]))
        delivered = result.converged if parity else info_ok
        self.outcomes[key] = (errors, result.converged, result.iterations, delivered, parity)
        return self.outcomes[key]

    @staticmethod
    def describe(outcome):
        if outcome is None:
            return "raw bits not kept"
        errors, converged, iterations, delivered, parity = outcome
        state = "converged" if converged else "not converged"
        return (f"{errors} raw bit errors, level-1 model {'delivers' if delivered else 'fails'} "
                f"({state} after {iterations} iterations{', parity' if parity else ''})")

    def decode_pending(self, log):
        """Decode the heavy codewords noted since the last call, and log the ones that level 1
        would not deliver."""
        while self.pending:
            key, bits = self.pending.pop(0)
            outcome = self.judge(key, bits)
            if outcome is not None and not outcome[3]:
                log.info("level-1 model fails codeword %s: %s", key, self.describe(outcome))

    def failures(self):
        return sorted(key for key, outcome in self.outcomes.items() if not outcome[3])

    def line(self):
        rate = 100.0 * self.errors / self.bits if self.bits else float("nan")
        return (f"raw bit error rate at the default read levels: {rate:.4f}% ({self.errors} of {self.bits} bits, "
                f"{self.offset_reads} offset page reads left out)")

    def log_summary(self, log):
        counts = np.array(list(self.codeword_errors.values()) or [0])
        log.info("codewords at their first default-level read: %d, raw bit errors per codeword mean %.2f, max %d, "
                 "%s", len(self.codeword_errors), counts.mean(), counts.max(),
                 ", ".join(f"{int((counts >= limit).sum())} with {limit} or more" for limit in ERROR_BANDS))
        heavy = [key for key, outcome in self.outcomes.items() if outcome[0] >= self.heavy]
        log.info("level-1 model on the %d codewords with %d or more errors: %d not delivered", len(heavy), self.heavy,
                 sum(1 for key in heavy if not self.outcomes[key][3]))
        log.info("level-1 model on every codeword decoded (those and the ones with recovery reads so far): %d of %d "
                 "not delivered %s", len(self.failures()), len(self.outcomes), self.failures())
