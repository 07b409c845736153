#!/usr/bin/env python3
"""Planted-fault runs: draw one-line RTL faults, apply each to a copy, run its test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
UNITS = ["cmdq", "map", "alloc", "dsched", "chan", "ldpc", "enc", "bf", "stage", "regs", "ms", "recov", "gc"]

# The quickest test of each unit that exercises it, by file where it differs
UNIT_TESTS = {
    "map": "dv/unit/map/test_map.py::test_map_ci",
    "dsched": "dv/unit/dsched/test_dsched.py",
    "chan": "dv/unit/chan/test_chan_unit.py",
    "ldpc": "dv/unit/enc/test_enc.py::test_enc_ci",
    "enc": "dv/unit/enc/test_enc.py::test_enc_ci",
    "bf": "dv/unit/bf/test_bf.py::test_bf_ci",
    "rtl/anf_bf_dec.sv": "dv/unit/bf/test_bf.py::test_bf_dec",
    "ms": "dv/unit/ms/test_ms.py::test_ms",
    "recov": "dv/unit/recov/test_recov.py::test_recov_ci",
    "gc": "dv/unit/gc/test_gc.py::test_gc_ci",
}
TOP_TEST = "dv/tests/test_top.py"

# Units with the slowest tests start first, so the last runs do not leave a core idle
RUN_ORDER = ["bf", "dsched", "chan", "map", "ms", "recov", "gc", "enc", "ldpc"]

COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("inc-to-dec", r"\+ (\d+'[bdh])?1\b", r"- \g<1>1"),
    ("dec-to-inc", r"- (\d+'[bdh])?1\b", r"+ \g<1>1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("lt-to-ge", r"(?<![<=])<(?![<=])", ">="),
    ("gt-to-le", r"(?<![->=])>(?![>=])", "<="),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
]

CONTROL_WORDS = re.compile(r"valid|ready|state|count|pointer|busy|done|full|empty|grant|\bif\b|case")
SKIP = re.compile(r"^\s*(//|\*|/\*|`|import|module|endmodule|input|output|localparam|parameter|typedef|logic|assert|assume|cover)")


def rtl_files(unit):
    return sorted(p for p in (ROOT / "rtl").glob(f"anf_{unit}*.sv") if not p.name.endswith("_pkg.sv"))


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, None


def candidates(units):
    control, data = [], []
    for unit in units:
        for path in rtl_files(unit):
            in_assert = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if "ifndef SYNTHESIS" in text:
                    in_assert = True
                if in_assert:
                    if "`endif" in text:
                        in_assert = False
                    continue
                if SKIP.match(text) or mutate(text)[0] is None:
                    continue
                entry = f"{unit}\t{path.relative_to(ROOT)}\t{number}"
                (control if CONTROL_WORDS.search(text) else data).append(entry)
    return control, data


def shuf(lines, count, seed):
    # Draw with coreutils shuf from a seeded byte stream, so a draw can be repeated
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
                            input=b"\0" * 65536, capture_output=True, check=True).stdout
    random_file = ROOT / "build" / "shuf-source"
    random_file.parent.mkdir(parents=True, exist_ok=True)
    random_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={random_file}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    rows = []
    if TABLE.exists():
        for text in TABLE.read_text().splitlines():
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    control, data = candidates(UNITS)
    control = [line for line in control if tuple(line.split("\t")[1:]) not in taken]
    data = [line for line in data if tuple(line.split("\t")[1:]) not in taken]
    half = args.count // 2
    picked = [(line, "control") for line in shuf(control, half, args.seed)]
    picked += [(line, "data") for line in shuf(data, args.count - half, args.seed + 1)]
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    with TABLE.open("a") as table:
        if not rows:
            table.write("# Deliberate test bugs: each row is a one-line fault planted in a copy of rtl/,\n")
            table.write("# never in the product. Drawn by scripts/mutants.py draw; rows are only added.\n")
            table.write("\t".join(COLUMNS) + "\n")
        for line, kind in picked:
            unit, file, number = line.split("\t")
            text = (ROOT / file).read_text().splitlines()[int(number) - 1]
            _, new = mutate(text)
            test = UNIT_TESTS.get(file, UNIT_TESTS.get(unit, TOP_TEST))
            table.write("\t".join([str(next_id), unit, file, number, kind, text.strip(), new.strip(),
                                   test]) + "\n")
            print(f"drew {next_id}: {file}:{number} ({kind})")
            next_id += 1


def run_one(row, build):
    workdir = Path(build).resolve() / f"m{int(row['id']):03d}"
    shutil.rmtree(workdir, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", workdir / "rtl")
    target = workdir / row["file"]
    lines = target.read_text().splitlines()
    # Follow a line that edits above it have moved, as long as its text is unique
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone", ""
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    target.write_text("\n".join(lines) + "\n")
    # Stop the simulation at the first failing test, because one failure already kills the fault
    env = dict(os.environ, ANF_RTL_DIR=str(workdir / "rtl"), ANF_BUILD_DIR=str(workdir / "build"),
               COCOTB_MAX_FAILURES="1")
    try:
        result = subprocess.run([sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
                                 row["test"]], cwd=ROOT, env=env, capture_output=True, text=True,
                                timeout=3600)
    except subprocess.TimeoutExpired:
        return row, "time-out", ""
    output = result.stdout + result.stderr
    # A simulation that ran prints its tally, so a missing tally is a build or crash failure
    tally = re.findall(r"TESTS=(\d+) PASS=(\d+) FAIL=(\d+)", output)
    if result.returncode == 0:
        return row, "survived", output
    if any(int(failed) > 0 for _, _, failed in tally):
        return row, "killed", output
    if not tally and "%Error" in output:
        return row, "build error", output
    return row, "no verdict", output


def known_survivors():
    # Survivors listed with a reason are known issues, not failures
    listing = TABLE.parent / "survivors.tsv"
    known = {}
    if listing.exists():
        for text in listing.read_text().splitlines():
            if text and not text.startswith("#"):
                number, reason = text.split("\t", 1)
                known[number] = reason
    return known


def run(args):
    rows = read_table()
    if not rows:
        print("mutants: the table is empty")
        return 1
    units = set(args.units.split(",")) if args.units else set(UNITS)
    rows = [row for row in rows if row["unit"] in units]
    if not rows:
        print(f"mutants: no rows for units {sorted(units)}")
        return 1
    known = known_survivors()
    rows.sort(key=lambda row: RUN_ORDER.index(row["unit"]) if row["unit"] in RUN_ORDER else len(RUN_ORDER))
    print(f"mutants: {len(rows)} faults on {args.jobs} jobs", flush=True)
    failures = 0
    started = time.monotonic()

    def timed(row):
        start = time.monotonic()
        return *run_one(row, args.build), time.monotonic() - start

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(timed, row) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, output, seconds = future.result()
            print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']}: {verdict} in {seconds:.0f} s",
                  flush=True)
            if verdict == "survived" and row["id"] in known:
                print(f"mutant {row['id']}: known survivor, {known[row['id']]}")
            elif verdict in ("line gone", "build error"):
                # Such a row leaves the table, it is neither a kill nor a survivor
                print(f"mutant {row['id']}: {verdict}, to be removed from the table")
            elif verdict != "killed":
                failures += 1
                print(output[-3000:])
    print(f"mutants: {len(rows) - failures} passed, {failures} failed in {time.monotonic() - started:.0f} s")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
