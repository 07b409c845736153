#!/usr/bin/env python3
"""Generate the QC-LDPC base matrix and the constant tables of the LDPC path.

Writes rtl/anf_ldpc_pkg.sv and dv/models/ldpc_matrix.py. Exits non-zero when
the base matrix has a 4-cycle.
"""

import argparse
import os
import sys

import numpy as np

CIRCULANT = 128
ROWS = 7
COLUMNS = 72
INFO_COLUMNS = 65
INFO_WEIGHT = 5
SEED = 20260
CANDIDATES = 256

CRC_POLY = 0xEDB88320
LFSR_WIDTH = 64
LFSR_TAPS = (0, 1, 3, 4)
RANDOMIZER_SKIP = 1024

# Flip threshold per column weight in each level-1 iteration. Full-weight
# columns start strict, then alternate between majority and one below, which
# breaks the oscillations that a constant threshold settles into. The parity
# columns hold still in the first iteration, when most unsatisfied checks come
# from information bits, and column 65 (weight 3) flips only on three.
MAX_ITERATIONS = 16
FLIP_SCHEDULE = {
    INFO_WEIGHT: (5, 4, 4, 3, 4, 4, 4, 3, 3, 4, 4, 3, 3, 4, 4, 3),
    3: (3,) * MAX_ITERATIONS,
    2: (3,) + (2,) * (MAX_ITERATIONS - 1),
}


def parity_part():
    """Return the fixed dual-diagonal parity block as {(row, column): shift}."""
    entries = {(0, 65): 1, (3, 65): 0, (6, 65): 1}
    for j in range(1, ROWS):
        entries[(j - 1, 65 + j)] = 0
        entries[(j, 65 + j)] = 0
    return entries


def four_cycles(base):
    """Count 4-cycles of the base matrix (each row pair and column pair once)."""
    count = 0
    for r1 in range(ROWS):
        for r2 in range(r1 + 1, ROWS):
            both = [c for c in range(COLUMNS) if base[r1][c] >= 0 and base[r2][c] >= 0]
            for i, c1 in enumerate(both):
                for c2 in both[i + 1:]:
                    delta = base[r1][c1] - base[r1][c2] + base[r2][c2] - base[r2][c1]
                    if delta % CIRCULANT == 0:
                        count += 1
    return count


def six_cycles_with(base, column, rows, shifts):
    """Count 6-cycles that a candidate column would close with earlier columns."""
    total = 0
    placed = [c for c in range(COLUMNS) if c != column and any(base[r][c] >= 0 for r in range(ROWS))]
    for a in range(len(rows)):
        for b in range(len(rows)):
            if a == b:
                continue
            r1, r2 = rows[a], rows[b]
            lead = shifts[a] - shifts[b]
            for r3 in range(ROWS):
                if r3 in (r1, r2):
                    continue
                first = [(c, base[r2][c] - base[r3][c]) for c in placed if base[r2][c] >= 0 and base[r3][c] >= 0]
                second = [(c, base[r3][c] - base[r1][c]) for c in placed if base[r3][c] >= 0 and base[r1][c] >= 0]
                for c2, d2 in first:
                    for c3, d3 in second:
                        if c2 != c3 and (lead + d2 + d3) % CIRCULANT == 0:
                            total += 1
    return total


def build_base(seed):
    """Place the information columns greedily, free of 4-cycles, few 6-cycles."""
    rng = np.random.default_rng(seed)
    base = [[-1] * COLUMNS for _ in range(ROWS)]
    for (r, c), s in parity_part().items():
        base[r][c] = s
    row_weight = [sum(1 for c in range(COLUMNS) if base[r][c] >= 0) for r in range(ROWS)]
    for column in range(INFO_COLUMNS):
        order = sorted(range(ROWS), key=lambda r: (row_weight[r], rng.random()))
        rows = sorted(order[:INFO_WEIGHT])
        best = None
        for _ in range(CANDIDATES):
            shifts = [int(x) for x in rng.integers(0, CIRCULANT, size=len(rows))]
            for r, s in zip(rows, shifts):
                base[r][column] = s
            ok = True
            for r1i in range(len(rows)):
                for r2i in range(r1i + 1, len(rows)):
                    r1, r2 = rows[r1i], rows[r2i]
                    for c in range(COLUMNS):
                        if c == column or base[r1][c] < 0 or base[r2][c] < 0:
                            continue
                        delta = base[r1][column] - base[r1][c] + base[r2][c] - base[r2][column]
                        if delta % CIRCULANT == 0:
                            ok = False
            if ok:
                cost = six_cycles_with(base, column, rows, shifts)
                if best is None or cost < best[0]:
                    best = (cost, shifts)
                if cost == 0:
                    break
            for r in rows:
                base[r][column] = -1
        if best is None:
            raise RuntimeError(f"no 4-cycle-free shifts for column {column}")
        for r, s in zip(rows, best[1]):
            base[r][column] = s
            row_weight[r] += 1
    return base


def check_encodable(base):
    """Confirm the parity block is the expected dual-diagonal form."""
    for (r, c), s in parity_part().items():
        if base[r][c] != s:
            return False
    for r in range(ROWS):
        for c in range(INFO_COLUMNS, COLUMNS):
            if (r, c) not in parity_part() and base[r][c] >= 0:
                return False
    return True


def crc_step_matrix(bits):
    """Return (state matrix, data matrix) of the reflected CRC-32 over `bits` bits.

    Bit j of entry i of the state matrix tells whether output bit i depends on
    state bit j. Data columns follow message bit order.
    """
    def advance(state, data):
        for i in range(bits):
            fb = (state ^ (data >> i)) & 1
            state = (state >> 1) ^ (CRC_POLY if fb else 0)
        return state

    state_cols = [advance(1 << j, 0) for j in range(32)]
    data_cols = [advance(0, 1 << i) for i in range(bits)]
    state_rows = [sum(((state_cols[j] >> i) & 1) << j for j in range(32)) for i in range(32)]
    data_rows = [sum(((data_cols[k] >> i) & 1) << k for k in range(bits)) for i in range(32)]
    return state_rows, data_rows


def lfsr_window(state, length):
    """Expand a 64-bit LFSR state into `length` sequence bits (bit 0 first)."""
    bits = [(state >> i) & 1 for i in range(LFSR_WIDTH)]
    while len(bits) < length:
        n = len(bits) - LFSR_WIDTH
        bits.append(bits[n + LFSR_TAPS[0]] ^ bits[n + LFSR_TAPS[1]] ^ bits[n + LFSR_TAPS[2]] ^ bits[n + LFSR_TAPS[3]])
    return bits[:length]


def lfsr_matrices(width):
    """Return (jump rows, output rows) for a window of `width` bits per step."""
    windows = [lfsr_window(1 << j, width + LFSR_WIDTH) for j in range(LFSR_WIDTH)]
    jump = [sum(windows[j][width + i] << j for j in range(LFSR_WIDTH)) for i in range(LFSR_WIDTH)]
    output = [sum(windows[j][i] << j for j in range(LFSR_WIDTH)) for i in range(width)]
    return jump, output


def thresholds(base):
    """Flip thresholds per iteration and column.

    A bit flips when its unsatisfied checks plus one if it is already flipped
    reach the threshold given by FLIP_SCHEDULE for the column's weight.
    """
    table = []
    for iteration in range(MAX_ITERATIONS):
        row = []
        for c in range(COLUMNS):
            weight = sum(1 for r in range(ROWS) if base[r][c] >= 0)
            row.append(FLIP_SCHEDULE[weight][iteration])
        table.append(row)
    return table


def sv_hex(value, bits):
    return f"{bits}'h{value:0{(bits + 3) // 4}x}"


def write_sv(path, base, crc, lfsr, threshold):
    _, crc_data_1024 = crc[1024]
    crc_state_256, _ = crc[256]
    crc_state_1024, _ = crc[1024]
    crc_state_96, _ = crc[96]
    jump_1024, output_1024 = lfsr[1024]
    jump_256, _ = lfsr[256]
    lines = []
    add = lines.append
    add("// LDPC constant tables")
    add("// Generated by scripts/gen_ldpc.py. Do not edit.")
    add("")
    add("// Tables keep one row per line")
    add("// verilog_format: off")
    add("// Each user reads a different subset of the tables")
    add("/* verilator lint_off UNUSEDPARAM */")
    add("package anf_ldpc_pkg;")
    add("")
    add("  // Code shape")
    add(f"  localparam int unsigned LDPC_Z = {CIRCULANT};")
    add(f"  localparam int unsigned LDPC_ROWS = {ROWS};")
    add(f"  localparam int unsigned LDPC_COLUMNS = {COLUMNS};")
    add(f"  localparam int unsigned LDPC_INFO_COLUMNS = {INFO_COLUMNS};")
    add(f"  localparam int unsigned LDPC_INFO_BITS = {INFO_COLUMNS * CIRCULANT};")
    add(f"  localparam int unsigned LDPC_CODEWORD_BITS = {COLUMNS * CIRCULANT};")
    add("  localparam int unsigned LDPC_SHIFT_BITS = 7;")
    add("")
    add("  // Decoder groups of eight circulant columns")
    add("  localparam int unsigned LDPC_GROUP_COLUMNS = 8;")
    add(f"  localparam int unsigned LDPC_GROUPS = {COLUMNS // 8};")
    add(f"  localparam int unsigned LDPC_GROUP_BITS = {8 * CIRCULANT};")
    add("")
    add("  // Base matrix, a negative entry is a zero circulant")
    add(f"  localparam int LDPC_SHIFT[{ROWS}][{COLUMNS}] = '{{")
    for r in range(ROWS):
        row = ", ".join(str(v) for v in base[r])
        add(f"    '{{{row}}}" + ("," if r < ROWS - 1 else ""))
    add("  };")
    add("")
    add("  // The same shifts packed for generate loops, 8'hff a zero circulant")
    add(f"  localparam logic [{ROWS - 1}:0][{COLUMNS - 1}:0][7:0] LDPC_CIRCULANT = {{")
    rows = []
    for r in reversed(range(ROWS)):
        rows.append("    {" + ", ".join(f"8'h{(v if v >= 0 else 255):02x}" for v in reversed(base[r])) + "}")
    add(",\n".join(rows))
    add("  };")
    add("")
    add("  // Flip thresholds per iteration and column")
    add(f"  localparam int unsigned LDPC_MAX_ITERATIONS = {MAX_ITERATIONS};")
    add(f"  localparam int LDPC_THRESHOLD[{MAX_ITERATIONS}][{COLUMNS}] = '{{")
    for i, row in enumerate(threshold):
        add("    '{" + ", ".join(str(v) for v in row) + "}" + ("," if i < MAX_ITERATIONS - 1 else ""))
    add("  };")
    add("")
    add("  // The same thresholds packed per column, iteration 0 in the low bits")
    add(f"  localparam logic [{COLUMNS - 1}:0][{MAX_ITERATIONS - 1}:0][2:0] LDPC_FLIP_THRESHOLD = {{")
    columns = []
    for c in reversed(range(COLUMNS)):
        columns.append("    {" + ", ".join(f"3'd{threshold[i][c]}" for i in reversed(range(MAX_ITERATIONS))) + "}")
    add(",\n".join(columns))
    add("  };")
    add("")
    add("  // CRC-32 (reflected 0xEDB88320) state and data matrices")
    for name, table in (("CRC_STATE_1024", crc_state_1024), ("CRC_STATE_256", crc_state_256),
                        ("CRC_STATE_96", crc_state_96)):
        add(f"  localparam logic [31:0] {name}[32] = '{{")
        add(",\n".join("    " + sv_hex(v, 32) for v in table))
        add("  };")
    add("  localparam logic [1023:0] CRC_DATA_1024[32] = '{")
    add(",\n".join("    " + sv_hex(v, 1024) for v in crc_data_1024))
    add("  };")
    add("")
    add("  // Randomizer LFSR jump and output matrices")
    add(f"  localparam int unsigned RANDOMIZER_SKIP = {RANDOMIZER_SKIP};")
    for name, table in (("RANDOMIZER_JUMP_1024", jump_1024), ("RANDOMIZER_JUMP_256", jump_256)):
        add(f"  localparam logic [63:0] {name}[64] = '{{")
        add(",\n".join("    " + sv_hex(v, 64) for v in table))
        add("  };")
    add("  localparam logic [63:0] RANDOMIZER_OUTPUT[256] = '{")
    add(",\n".join("    " + sv_hex(v, 64) for v in output_1024[:256]))
    add("  };")
    add("  localparam logic [63:0] RANDOMIZER_OUTPUT_1024[1024] = '{")
    add(",\n".join("    " + sv_hex(v, 64) for v in output_1024))
    add("  };")
    add("")
    add("endpackage")
    add("// verilog_format: on")
    add("/* verilator lint_on UNUSEDPARAM */")
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


def write_py(path, base, threshold):
    lines = [
        "# LDPC base matrix",
        "# Generated by scripts/gen_ldpc.py. Do not edit.",
        "",
        f"CIRCULANT = {CIRCULANT}",
        f"ROWS = {ROWS}",
        f"COLUMNS = {COLUMNS}",
        f"INFO_COLUMNS = {INFO_COLUMNS}",
        f"CRC_POLY = 0x{CRC_POLY:08X}",
        f"LFSR_WIDTH = {LFSR_WIDTH}",
        f"LFSR_TAPS = {LFSR_TAPS}",
        f"RANDOMIZER_SKIP = {RANDOMIZER_SKIP}",
        "",
        "BASE = [",
    ]
    for r in range(ROWS):
        lines.append("    [" + ", ".join(str(v) for v in base[r]) + "],")
    lines.append("]")
    lines.append("")
    lines.append(f"MAX_ITERATIONS = {MAX_ITERATIONS}")
    lines.append("THRESHOLD = [")
    for row in threshold:
        lines.append("    [" + ", ".join(str(v) for v in row) + "],")
    lines.append("]")
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
    parser.add_argument("--seed", type=int, default=SEED)
    args = parser.parse_args()

    print(f"gen_ldpc: building {ROWS} x {COLUMNS} base matrix, seed {args.seed}")
    base = build_base(args.seed)

    # Check structure and girth
    if not check_encodable(base):
        print("gen_ldpc: parity block is not dual-diagonal", file=sys.stderr)
        return 1
    cycles = four_cycles(base)
    print(f"gen_ldpc: 4-cycles {cycles}")
    if cycles:
        print("gen_ldpc: girth below 6", file=sys.stderr)
        return 1
    weights = [sum(1 for c in range(COLUMNS) if base[r][c] >= 0) for r in range(ROWS)]
    print(f"gen_ldpc: row weights {weights}")

    # Build CRC and randomizer tables
    crc = {bits: crc_step_matrix(bits) for bits in (1024, 256, 96)}
    lfsr = {width: lfsr_matrices(width) for width in (1024, 256)}
    threshold = thresholds(base)

    # Write outputs
    sv_path = os.path.join(args.root, "rtl", "anf_ldpc_pkg.sv")
    py_path = os.path.join(args.root, "dv", "models", "ldpc_matrix.py")
    write_sv(sv_path, base, crc, lfsr, threshold)
    write_py(py_path, base, threshold)
    print(f"gen_ldpc: wrote {sv_path}")
    print(f"gen_ldpc: wrote {py_path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
