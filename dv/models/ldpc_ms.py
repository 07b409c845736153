"""Bit-exact model of the anf_ms layered offset min-sum decoder.

Channel LLRs are the 6-bit signed table entries. Posteriors are 8-bit signed,
saturated to +/-127. A variable-to-check value keeps 8 bits for the write
back and is clipped to a 5-bit magnitude for the minimum search, so check
messages are a sign and a 5-bit magnitude. Layers run in order 0 to 6. A
codeword stops after seven layers in a row whose checks held when they were
read and whose write back changed no decision. At the iteration limit, read
passes without write back confirm the remaining layers.

Run as a script to write the schedule package rtl/anf_ms_pkg.sv, or with
--search to print a new column order.
"""

import math
import random
import sys
from pathlib import Path

import numpy as np

try:
    from . import ldpc_matrix as lm
except ImportError:
    import ldpc_matrix as lm

Z = lm.CIRCULANT
LAYERS = lm.ROWS
COLUMNS = lm.COLUMNS
CODEWORD_BITS = COLUMNS * Z
INFO_BITS = lm.INFO_COLUMNS * Z
MAX_ITERATIONS = 20
LLR_W = 6
APP_MAX = 127
MAG_MAX = 31
TABLE_ENTRIES = 10
HARD_ZERO = 8

# Pipeline of the RTL: cycles from the read of a pair to the first read that
# sees its write back (RAM read, rotate, check input, sort, merge, final,
# buffer read, update, rotate, write), and the slack kept before the next
# layer's first write so that a stop decision lands first.
WRITE_LAG = 9
STOP_SLACK = 6
PAIR_SLOTS = 32


def iteration_limit(setting):
    """Iteration budget from the port (0 or above 20 means 20)."""
    return MAX_ITERATIONS if setting == 0 or setting > MAX_ITERATIONS else int(setting)


# Read order of the columns per layer, even columns in slot 0 and odd ones in
# slot 1, written by search_order(). Any order gives the same decisions, since
# equal minima give equal messages. The order only sets the layer gaps.
ORDER_EVEN = [
    [4, 28, 24, 66, 46, 60, 10, 54, 48, 64, 52, 0, 2, 34, 14, 26, 16, 36, 32, 30, 42, 62, 58, 22, 20],
    [40, 12, 44, 18, 50, 4, 38, 60, 28, 8, 48, 56, 24, 52, 66, 6, 54, 64, 16, 0, 32, 36, 10, 62, 26],
    [46, 40, 12, 18, 34, 68, 42, 38, 8, 60, 4, 56, 24, 2, 48, 54, 52, 64, 30, 58, 28, 50, 62, 20],
    [22, 10, 6, 12, 14, 44, 68, 34, 18, 38, 42, 32, 40, 36, 60, 24, 54, 46, 8, 52, 2, 56, 64, 4, 30],
    [26, 20, 10, 0, 22, 16, 58, 14, 50, 12, 6, 28, 42, 44, 36, 18, 40, 24, 54, 46, 70, 34, 60],
    [48, 20, 56, 0, 38, 26, 16, 2, 14, 32, 30, 22, 58, 28, 8, 62, 40, 6, 50, 44, 70, 12],
    [4, 42, 46, 18, 52, 10, 0, 64, 48, 56, 38, 20, 2, 34, 14, 16, 36, 26, 32, 30, 22, 50, 62, 8, 58, 44, 6],
]
ORDER_ODD = [
    [15, 21, 57, 51, 27, 19, 43, 5, 41, 39, 1, 45, 11, 31, 49, 33, 63, 59, 53, 37, 65, 13, 9, 7],
    [17, 23, 15, 29, 21, 57, 51, 3, 43, 67, 27, 47, 55, 41, 1, 19, 11, 5, 33, 39, 63, 31, 59, 37],
    [35, 9, 49, 29, 61, 13, 45, 43, 25, 15, 17, 27, 67, 41, 1, 7, 19, 5, 11, 3, 23, 57, 37, 55, 33],
    [31, 53, 35, 59, 9, 61, 69, 49, 13, 43, 29, 47, 65, 25, 39, 51, 15, 17, 63, 19, 1, 27, 21, 57],
    [45, 23, 3, 35, 7, 55, 53, 31, 61, 49, 9, 29, 47, 41, 25, 33, 59, 37, 51, 13, 63, 17, 69, 1, 5],
    [21, 71, 11, 23, 7, 39, 3, 45, 55, 61, 35, 19, 15, 31, 25, 53, 49, 47, 59, 51, 9, 33, 43, 37, 63, 5],
    [27, 57, 21, 41, 11, 65, 7, 23, 17, 39, 3, 13, 55, 45, 71, 29, 25, 35, 61, 53, 47],
]


def layer_pairs(layer, even=None, odd=None):
    """Columns read per cycle, -1 for none."""
    even = list((even or ORDER_EVEN)[layer])
    odd = list((odd or ORDER_ODD)[layer])
    count = max(len(even), len(odd))
    even += [-1] * (count - len(even))
    odd += [-1] * (count - len(odd))
    return list(zip(even, odd))


def layer_gaps(pairs):
    """Cycles from the first read of a layer to the next one."""
    gaps = []
    for layer in range(LAYERS):
        after = (layer + 1) % LAYERS
        count = len(pairs[layer])
        position = {c: t for t, pair in enumerate(pairs[layer]) for c in pair if c >= 0}
        gap = count + 2
        for t, pair in enumerate(pairs[after]):
            for c in pair:
                if c in position:
                    gap = max(gap, count + WRITE_LAG + position[c] - t)
        # The next layer's first write comes after this layer's stop decision
        gap = max(gap, 2 * count - len(pairs[after]) + STOP_SLACK)
        gaps.append(gap)
    return gaps


def search_order(steps=200000, seed=1):
    """Swap columns within a slot by simulated annealing to shorten the gaps."""
    rng = random.Random(seed)
    even = [[c for c in range(0, COLUMNS, 2) if lm.BASE[layer][c] >= 0] for layer in range(LAYERS)]
    odd = [[c for c in range(1, COLUMNS, 2) if lm.BASE[layer][c] >= 0] for layer in range(LAYERS)]

    def cost():
        gaps = layer_gaps([layer_pairs(layer, even, odd) for layer in range(LAYERS)])
        return sum(gaps) + sum(g * g for g in gaps) / 10000

    current = cost()
    for step in range(steps):
        columns = rng.choice([even, odd])[rng.randrange(LAYERS)]
        i, j = rng.randrange(len(columns)), rng.randrange(len(columns))
        columns[i], columns[j] = columns[j], columns[i]
        value = cost()
        temperature = max(0.01, 1.0 - step / steps)
        if value <= current or rng.random() < math.exp((current - value) / temperature):
            current = value
        else:
            columns[i], columns[j] = columns[j], columns[i]
    return even, odd


PAIRS = [layer_pairs(layer) for layer in range(LAYERS)]
GAPS = layer_gaps(PAIRS)


def _edge_positions():
    """Codeword position seen by check i at each edge, edges in read order."""
    rows = np.arange(Z)
    layers = []
    for layer in range(LAYERS):
        edges = []
        for pair in PAIRS[layer]:
            for c in pair:
                if c >= 0:
                    edges.append(c * Z + (rows + lm.BASE[layer][c]) % Z)
        layers.append(np.array(edges, dtype=np.int64))
    return layers


EDGES = _edge_positions()


class Result:
    def __init__(self, bits, converged, iterations, errors):
        self.bits = bits
        self.converged = converged
        self.iterations = iterations
        self.errors = errors

    def __iter__(self):
        return iter((self.bits, self.converged, self.iterations, self.errors))

    def __repr__(self):
        return (f"Result(codewords={len(self.converged)}, converged={int(self.converged.sum())}, "
                f"mean iterations={self.iterations.mean():.2f})")


def table_values(llr_table):
    """Table entries as 6-bit two's complement numbers."""
    raw = np.asarray(llr_table, dtype=np.int64) & ((1 << LLR_W) - 1)
    return (raw - ((raw >> (LLR_W - 1)) << LLR_W)).astype(np.int16)


def channel_llrs(hard, strobe_low, strobe_high, level3, llr_table):
    table = table_values(llr_table)
    hard = np.asarray(hard, dtype=np.int64)
    index = HARD_ZERO + hard
    level3 = np.broadcast_to(np.asarray(level3, dtype=bool).reshape(-1, 1), hard.shape)
    if strobe_low is not None and strobe_high is not None:
        soft = (hard << 2) | (np.asarray(strobe_low, dtype=np.int64) << 1) | np.asarray(strobe_high, dtype=np.int64)
        index = np.where(level3, soft, index)
    return table[index]


class _Batch:
    """Decoder state of the codewords still running."""

    def __init__(self, llr, ids):
        count = llr.shape[0]
        self.ids = ids
        self.app = llr.astype(np.int16)
        self.mag1 = np.zeros((LAYERS, count, Z), dtype=np.int16)
        self.mag2 = np.zeros((LAYERS, count, Z), dtype=np.int16)
        self.index = np.zeros((LAYERS, count, Z), dtype=np.int16)
        self.sign = [np.zeros((count, len(e), Z), dtype=bool) for e in EDGES]
        self.streak = np.zeros(count, dtype=np.int16)

    def keep(self, mask):
        self.ids = self.ids[mask]
        self.app = self.app[mask]
        self.mag1 = self.mag1[:, mask]
        self.mag2 = self.mag2[:, mask]
        self.index = self.index[:, mask]
        self.sign = [s[mask] for s in self.sign]
        self.streak = self.streak[mask]


def _old_messages(batch, layer, first):
    degree = len(EDGES[layer])
    if first:
        return np.zeros((batch.app.shape[0], degree, Z), dtype=np.int16)
    edge = np.arange(degree, dtype=np.int16)[None, :, None]
    magnitude = np.where(edge == batch.index[layer][:, None, :], batch.mag2[layer][:, None, :],
                         batch.mag1[layer][:, None, :])
    return np.where(batch.sign[layer], -magnitude, magnitude)


def _layer(batch, layer, first, offset):
    """One layer: read, check, write back. Returns (satisfied, flipped) per codeword."""
    positions = EDGES[layer]
    posterior = batch.app[:, positions]
    old_negative = posterior < 0
    satisfied = ~np.logical_xor.reduce(old_negative, axis=1).any(axis=1)

    # Variable-to-check values
    q = np.clip(posterior - _old_messages(batch, layer, first), -APP_MAX, APP_MAX)
    magnitude = np.minimum(np.abs(q), MAG_MAX)
    negative = q < 0
    parity = np.logical_xor.reduce(negative, axis=1)

    # Two smallest magnitudes per check
    index = magnitude.argmin(axis=1)
    min1 = np.take_along_axis(magnitude, index[:, None, :], axis=1)[:, 0, :]
    masked = magnitude.copy()
    np.put_along_axis(masked, index[:, None, :], MAG_MAX + 1, axis=1)
    min2 = masked.min(axis=1)
    mag1 = np.maximum(min1 - offset, 0).astype(np.int16)
    mag2 = np.maximum(min2 - offset, 0).astype(np.int16)

    # New messages and posteriors
    edge = np.arange(len(positions))[None, :, None]
    out_magnitude = np.where(edge == index[:, None, :], mag2[:, None, :], mag1[:, None, :])
    out_negative = negative ^ parity[:, None, :]
    updated = np.clip(q + np.where(out_negative, -out_magnitude, out_magnitude), -APP_MAX, APP_MAX)
    flipped = ((updated < 0) != old_negative).any(axis=(1, 2))

    batch.app[:, positions] = updated
    batch.mag1[layer] = mag1
    batch.mag2[layer] = mag2
    batch.index[layer] = index
    batch.sign[layer] = out_negative
    return satisfied, flipped


def _layer_check(batch, layer):
    positions = EDGES[layer]
    negative = batch.app[:, positions] < 0
    return ~np.logical_xor.reduce(negative, axis=1).any(axis=1)


def decode_llr(llr, hard, offset=1, max_iter=MAX_ITERATIONS):
    """Decode channel LLRs (N x 9,216). hard is the read used for the error count."""
    llr = np.atleast_2d(np.asarray(llr, dtype=np.int16))
    hard = np.atleast_2d(np.asarray(hard, dtype=np.uint8))
    count = llr.shape[0]
    limit = iteration_limit(max_iter)
    offset = int(offset) & 7

    app = np.zeros((count, CODEWORD_BITS), dtype=np.int16)
    converged = np.zeros(count, dtype=bool)
    iterations = np.full(count, limit, dtype=np.int64)
    batch = _Batch(llr, np.arange(count))

    for iteration in range(1, limit + 1):
        for layer in range(LAYERS):
            if batch.ids.size == 0:
                break
            satisfied, flipped = _layer(batch, layer, iteration == 1, offset)
            batch.streak = np.where(satisfied & ~flipped, batch.streak + 1, 0).astype(np.int16)
            done = batch.streak == LAYERS
            if done.any():
                ids = batch.ids[done]
                app[ids] = batch.app[done]
                converged[ids] = True
                iterations[ids] = iteration
                batch.keep(~done)

    # Confirm the layers not yet seen to hold, without write back
    failed = np.zeros(batch.ids.size, dtype=bool)
    for layer in range(LAYERS):
        waiting = (batch.streak < LAYERS) & ~failed
        if not waiting.any():
            break
        satisfied = _layer_check(batch, layer)
        batch.streak = np.where(waiting & satisfied, batch.streak + 1, batch.streak).astype(np.int16)
        failed |= waiting & ~satisfied
    app[batch.ids] = batch.app
    converged[batch.ids] = batch.streak == LAYERS

    bits = (app < 0).astype(np.uint8)
    errors = (bits != hard).sum(axis=1).astype(np.int64)
    return Result(bits, converged, iterations, errors)


def decode(hard, strobe_low, strobe_high, level3, llr_table, offset=1, max_iter=MAX_ITERATIONS,
           chunk=2000):
    """Decode read bits through a 10-entry LLR table. hard and the strobes are (N, 9,216)."""
    hard = np.atleast_2d(np.asarray(hard, dtype=np.uint8))
    level3 = np.broadcast_to(np.asarray(level3, dtype=bool).reshape(-1), (hard.shape[0],))
    low = None if strobe_low is None else np.atleast_2d(np.asarray(strobe_low, dtype=np.uint8))
    high = None if strobe_high is None else np.atleast_2d(np.asarray(strobe_high, dtype=np.uint8))
    parts = []
    for start in range(0, hard.shape[0], chunk):
        span = slice(start, start + chunk)
        llr = channel_llrs(hard[span], None if low is None else low[span], None if high is None else high[span],
                           level3[span], llr_table)
        parts.append(decode_llr(llr, hard[span], offset, max_iter))
    return Result(np.concatenate([p.bits for p in parts]), np.concatenate([p.converged for p in parts]),
                  np.concatenate([p.iterations for p in parts]), np.concatenate([p.errors for p in parts]))


def cycles_per_iteration():
    return sum(GAPS)


def write_package(path):
    """Write the schedule tables of the RTL."""
    lines = [
        "// Min-sum decoder schedule",
        "// Generated by dv/models/ldpc_ms.py. Do not edit.",
        "",
        "// Tables keep one row per line",
        "// verilog_format: off",
        "/* verilator lint_off UNUSEDPARAM */",
        "package anf_ms_pkg;",
        "",
        f"  localparam int unsigned MS_LAYERS = {LAYERS};",
        f"  localparam int unsigned MS_PAIR_SLOTS = {PAIR_SLOTS};",
        f"  localparam int unsigned MS_WRITE_LAG = {WRITE_LAG};",
        "  localparam int unsigned MS_APP_W = 8;",
        f"  localparam int unsigned MS_APP_MAX = {APP_MAX};",
        "  localparam int unsigned MS_MAG_W = 5;",
        "  localparam int unsigned MS_EDGE_W = 6;",
        f"  localparam int unsigned MS_ITERATION_CYCLES = {cycles_per_iteration()};",
        "",
        "  // Pairs read per layer, and cycles from a layer's first read to the next layer's",
        f"  localparam int unsigned MS_LAYER_PAIRS[{LAYERS}] = '{{{', '.join(str(len(p)) for p in PAIRS)}}};",
        f"  localparam int unsigned MS_LAYER_GAP[{LAYERS}] = '{{{', '.join(str(g) for g in GAPS)}}};",
        "",
    ]
    for slot, name in ((0, "EVEN"), (1, "ODD")):
        lines.append(f"  // Column and shift of slot {slot} ({name.lower()} columns) per layer and pair, -1 for none")
        for kind in ("COLUMN", "SHIFT"):
            lines.append(f"  localparam int MS_{name}_{kind}[{LAYERS}][{PAIR_SLOTS}] = '{{")
            rows = []
            for layer in range(LAYERS):
                values = []
                for t in range(PAIR_SLOTS):
                    c = PAIRS[layer][t][slot] if t < len(PAIRS[layer]) else -1
                    if c < 0:
                        values.append(-1)
                    else:
                        values.append(c if kind == "COLUMN" else lm.BASE[layer][c])
                rows.append("    '{" + ", ".join(str(v) for v in values) + "}")
            lines.append(",\n".join(rows))
            lines.append("  };")
        lines.append("")
    lines.append("endpackage")
    Path(path).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    if sys.argv[1:2] == ["--search"]:
        found_even, found_odd = search_order()
        print(f"ORDER_EVEN = {found_even}")
        print(f"ORDER_ODD = {found_odd}")
        sys.exit(0)
    target = sys.argv[1] if len(sys.argv) > 1 else str(Path(__file__).resolve().parents[2] / "rtl" / "anf_ms_pkg.sv")
    write_package(target)
    print(f"wrote {target}: {cycles_per_iteration()} cycles per iteration, gaps {GAPS}")
