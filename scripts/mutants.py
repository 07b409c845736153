#!/usr/bin/env python3
"""Planted-fault runs: draw one-line RTL faults, plant them in a copy, run their tests."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import tempfile
import threading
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
    "rtl/anf_ldpc_rand.sv": "dv/unit/recov/test_recov.py::test_recov_ci",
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


TOKEN = re.compile(r"""\s*(?:(?P<literal>\d*'[sS]?[bdhoBDHO][0-9a-fA-F_xzXZ?]+|'[01xzXZ]|\d[\d_]*)
                      |(?P<name>[A-Za-z_$][\w$]*)
                      |(?P<operator><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|::|->|\+\+|--|\+:|-:|~\^|\^~|[-+*/%<>!~&|^?:;,.=#@'])
                      |(?P<open>[(\[{])|(?P<close>[)\]}]))""", re.X)

# Binding strength of binary operators, higher binds tighter
PRECEDENCE = {"*": 80, "/": 80, "%": 80, "+": 70, "-": 70, "<<": 60, ">>": 60, "<<<": 60, ">>>": 60,
              "<": 50, "<=": 50, ">": 50, ">=": 50, "==": 40, "!=": 40, "===": 40, "!==": 40,
              "&": 30, "^": 25, "~^": 25, "^~": 25, "|": 20, "&&": 15, "||": 10}
BOUNDARY = {";", ",", "?", ":", "=", "assign", "if", "else", "begin", "return", "case"}
SELECTOR = "anf_mutant_pkg::selected"
SELECTOR_PACKAGE = """package anf_mutant_pkg;
  function automatic int read_selection();
    int fault = 0;
    void'($value$plusargs("anf_mutant=%d", fault));
    return fault;
  endfunction
  int selected = read_selection();
endpackage
"""


def tokens(text):
    code = text.split("//")[0]
    found, position = [], 0
    while position < len(code) and code[position:].strip():
        match = TOKEN.match(code, position)
        if not match:
            return None
        kind = match.lastgroup
        found.append((kind, match.group(kind), match.start(kind), match.end(kind)))
        position = match.end()
    return found


def is_assignment(found, index):
    # A nonblocking assignment follows a bare lvalue at the start of the statement
    before = found[:index]
    return bool(before) and all(kind in ("name", "open", "close", "literal") or value in (".", "::", ":", "+:", "-:")
                                for kind, value, _, _ in before)


def binary(found, index):
    kind, value, _, _ = found[index]
    if kind != "operator" or value not in PRECEDENCE:
        return False
    # An operator that opens a line continues an expression from the line above
    if index == 0:
        return value not in ("-", "+", "&", "|", "^", "~^", "^~")
    previous_kind, previous, _, _ = found[index - 1]
    if value == "<=" and is_assignment(found, index):
        return False
    return previous_kind in ("name", "literal", "close")


def region(found, index, strength):
    """Token span of the smallest subexpression around an operator that binds at least this strongly."""
    left = index - 1
    while left >= 0:
        kind, value, _, _ = found[left]
        if kind == "close":
            depth = 0
            while left >= 0:
                depth += {"close": 1, "open": -1}.get(found[left][0], 0)
                if depth == 0:
                    break
                left -= 1
        elif kind == "open" or value in BOUNDARY or (value == "<=" and is_assignment(found, left)):
            break
        elif binary(found, left) and PRECEDENCE[value] < strength:
            break
        left -= 1
    right = index + 1
    while right < len(found):
        kind, value, _, _ = found[right]
        if kind == "open":
            depth = 0
            while right < len(found):
                depth += {"open": 1, "close": -1}.get(found[right][0], 0)
                if depth == 0:
                    break
                right += 1
        elif kind == "close" or value in BOUNDARY:
            break
        elif binary(found, right) and PRECEDENCE[value] <= strength:
            break
        right += 1
    # A span that runs into the start or end of the line may continue on the next one
    if left < 0 or right >= len(found):
        return None
    return left + 1, right - 1


def schema_line(text, number, constants, name=None):
    """The line with its fault behind the run-time selector, or None where the line shape is not handled."""
    if name is None:
        name, mutated = mutate(text)
    else:
        pattern, replacement = next((p, r) for n, p, r in OPERATORS if n == name)
        mutated = re.sub(pattern, replacement, text, count=1)
    found = tokens(text)
    if name is None or found is None:
        return None
    pattern, replacement = next((p, r) for n, p, r in OPERATORS if n == name)
    match = re.search(pattern, text)
    index = next((i for i, token in enumerate(found) if token[2] == match.start()), None)
    if index is None:
        return None
    kind, value, _, _ = found[index]
    if name in ("one-to-zero", "zero-to-one"):
        span = (index, index)
    elif name in ("drop-not", "drop-invert"):
        end = index + 1
        while end + 1 < len(found) and (found[end + 1][1] in (".", "::", "'") or found[end + 1][0] == "open"
                                        or found[end][1] in (".", "::", "'")):
            if found[end + 1][0] == "open":
                depth = 0
                end += 1
                while end < len(found):
                    depth += {"open": 1, "close": -1}.get(found[end][0], 0)
                    if depth == 0:
                        break
                    end += 1
            else:
                end += 1
        if found[index + 1][0] == "open":
            end = index + 1
            depth = 0
            while end < len(found):
                depth += {"open": 1, "close": -1}.get(found[end][0], 0)
                if depth == 0:
                    break
                end += 1
        span = (index, end)
    else:
        if not binary(found, index):
            return None
        new_operator = match.expand(replacement).split()[0]
        span = region(found, index, min(PRECEDENCE[value], PRECEDENCE[new_operator]))
        if span is None:
            return None
    start, end = found[span[0]][2], found[span[1]][3]
    names = {value for kind, value, _, _ in found[span[0]:span[1] + 1] if kind == "name"}
    # Constant expressions (loop bounds, generate conditions) cannot take a run-time selector
    if names and all(item in constants or item.isupper() for item in names):
        return None
    old_text = text[start:end]
    new_text = re.sub(pattern, replacement, old_text, count=1)
    if text[:start] + new_text + text[end:] != mutated:
        return None
    return f"{text[:start]}({SELECTOR} == {number} ? ({new_text}) : ({old_text})){text[end:]}"


def schema_statement(lines, index, number, constants, most=4):
    """A statement that continues below its faulty line, joined onto that line with its fault behind
    the selector, and the lines it was joined from. (None, []) where the statement shape is not handled."""
    first = lines[index].split("//")[0].rstrip()
    name, _ = mutate(first)
    if name is None or first.endswith(";") or re.match(r"\s*(&&|\|\||[-+&|^?:])", first):
        return None, []

    # Gather the lines up to the one that ends the statement
    parts, below = [first.strip()], []
    for following in range(index + 1, min(index + 1 + most, len(lines))):
        code = lines[following].split("//")[0].strip()
        if not code or re.search(r"\b(begin|end|if|else|always_comb|always_ff)\b", code):
            return None, []
        parts.append(code)
        below.append(following)
        if code.endswith(";"):
            break
    else:
        return None, []

    # Keep the fault that the single line names, which mutate could pick differently on the whole text
    indent = first[: len(first) - len(first.lstrip())]
    changed = schema_line(" ".join(parts), number, constants, name)
    if changed is None:
        return None, []
    return indent + changed, below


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
    control, data = candidates(args.units.split(",") if args.units else UNITS)
    control = [line for line in control if tuple(line.split("\t")[1:]) not in taken]
    data = [line for line in data if tuple(line.split("\t")[1:]) not in taken]
    half = {"control": args.count, "data": 0}.get(args.kind, args.count // 2)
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


def find_line(lines, row):
    # Follow a line that edits above it have moved, as long as its text is unique
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def genvars(text):
    return set(re.findall(r"\bgenvar\s+(\w+)", text)) | set(re.findall(r"\blocalparam\s+(?:\w+\s+)*?(\w+)\s*=", text))


def plant(rows, folder, refused):
    """Copy rtl/ once with every fault that fits behind the selector, and list the rows that need their own copy."""
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    package = folder / "rtl" / "anf_pkg.sv"
    package.write_text(SELECTOR_PACKAGE + package.read_text())
    shared, alone, gone = [], [], []
    faulty = {row["old"] for row in rows}
    for row in rows:
        target = folder / row["file"]
        lines = target.read_text().splitlines() if target.exists() else []
        index = find_line(lines, row)
        if index is None:
            # Follow a line that a split moved into another file of its unit, as long as its text is unique
            found = [(path, number) for path in sorted((folder / "rtl").glob(f"anf_{row['unit']}*.sv"))
                     for number, text in enumerate(path.read_text().splitlines()) if text.strip() == row["old"]]
            if len(found) != 1:
                gone.append(row)
                continue
            target, index = found[0]
            row["file"] = str(target.relative_to(folder))
            lines = target.read_text().splitlines()
            print(f"mutant {row['id']}: its line moved to {row['file']}:{index + 1}")
        row["index"] = index
        constants = genvars(target.read_text())
        changed = schema_line(lines[index], int(row["id"]), constants)
        continued = []
        if changed is None:
            changed, continued = schema_statement(lines, index, int(row["id"]), constants)
            # Leave a statement alone when another fault sits on one of its joined lines
            if any(lines[below].strip() in faulty for below in continued):
                changed, continued = None, []
        if changed is None or row["id"] in refused:
            alone.append(row)
            continue
        lines[index] = changed
        for below in continued:
            lines[below] = ""
        target.write_text("\n".join(lines) + "\n")
        shared.append(row)
    return shared, alone, gone


def lint_errors(folder):
    result = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                             "--top-module", "anf_top_ci", "-f", "rtl/anf_top_ci.f"],
                            cwd=folder, capture_output=True, text=True)
    return result.returncode, re.findall(r"%Error[^:]*: (rtl/[\w.]+):(\d+):", result.stderr), result.stderr


def prepare(rows, build, alone_ids):
    """Build the fault copy, moving rows whose selector line does not compile into copies of their own."""
    folder = build / "schemata"
    refused = set(alone_ids)
    while True:
        shared, alone, gone = plant(rows, folder, refused)
        code, errors, output = lint_errors(folder)
        if code == 0:
            break
        failing = {(file, int(line) - 1) for file, line in errors}
        blamed = [row for row in shared if (row["file"], row["index"]) in failing]
        if not blamed:
            raise RuntimeError(f"mutants: the fault copy does not compile\n{output[-3000:]}")
        for row in blamed:
            print(f"mutant {row['id']}: its selector line does not compile, so it gets a copy of its own")
            refused.add(row["id"])
    for row in shared:
        row["rtl"] = folder / "rtl"

    # Plant each remaining fault alone as the plain one-line change
    for row in alone:
        copy = build / f"m{int(row['id']):03d}" / "rtl"
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(ROOT / "rtl", copy)
        target = copy.parent / row["file"]
        lines = target.read_text().splitlines()
        index = row["index"]
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        target.write_text("\n".join(lines) + "\n")
        row["rtl"] = copy
    return shared, alone, gone


def run_counted(command, timeout, **options):
    """Exit code, output and processor seconds of a command and its children, with None as
    the exit code on a time-out."""
    with tempfile.TemporaryFile("w+") as output:
        process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT, text=True, **options)
        expired = threading.Event()

        def stop():
            expired.set()
            process.kill()

        # Reap the child with wait4, because only that returns the processor time of one child
        timer = threading.Timer(timeout, stop)
        timer.start()
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        output.seek(0)
        seconds = usage.ru_utime + usage.ru_stime
        return (None if expired.is_set() else process.returncode), output.read(), seconds


def run_one(row, build):
    workdir = build / f"m{int(row['id']):03d}"
    shutil.rmtree(workdir / "build", ignore_errors=True)
    # Stop the simulation at the first failing test, because one failure already kills the fault
    env = dict(os.environ, ANF_RTL_DIR=str(row["rtl"]), ANF_BUILD_DIR=str(workdir / "build"),
               ANF_MUTANT=row["id"], ANF_MUTANT_MODELS=str(build / "models"), COCOTB_MAX_FAILURES="1")
    env.pop("ANF_COVERAGE_DIR", None)
    code, output, row["processor"] = run_counted([sys.executable, "-m", "pytest", "-x", "-q", "-p", "no:cacheprovider",
                                                  *row["test"].split()], 3600, cwd=ROOT, env=env)
    if code is None:
        return row, "time-out", output
    # A simulation that ran prints its tally, so a missing tally is a build or crash failure.
    # The top-level runner writes each simulation to a log file instead of the pytest output.
    logs = "".join(path.read_text(errors="replace") for path in sorted((workdir / "build").rglob("*.log")))
    tally = re.findall(r"TESTS=(\d+) PASS=(\d+) FAIL=(\d+)", output + logs)
    if code == 0:
        return row, "survived", output
    if any(int(failed) > 0 for _, _, failed in tally):
        return row, "killed", output
    if not tally and "%Error" in output:
        return row, "build error", output
    return row, "no verdict", output


def interleave(rows):
    # Alternate between tests, so that the first faults of a run build different testbenches at once
    groups = {}
    for row in rows:
        groups.setdefault(row["test"], []).append(row)
    ordered = []
    while any(groups.values()):
        for test in list(groups):
            if groups[test]:
                ordered.append(groups[test].pop(0))
    return ordered


EQY_TEMPLATE = """[gold]
read_slang -DSYNTHESIS -f {gold} --top {top}
prep -top {top}
setundef -zero

[gate]
read_slang -DSYNTHESIS -f {gate} --top {top}
prep -top {top}
setundef -zero

[strategy sat]
use sat
depth 5
"""


def prove(row, build):
    """Equivalence of the product module and its faulty copy, by eqy."""
    folder = build / f"m{int(row['id']):03d}" / "eqy"
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    names = [line.strip() for line in (ROOT / "rtl" / "anf_top_ci.f").read_text().splitlines() if line.strip()]
    for side, rtl in (("gold", ROOT / "rtl"), ("gate", row["rtl"])):
        (folder / f"{side}.f").write_text("\n".join(str(rtl / Path(name).name) for name in names) + "\n")
    (folder / "fault.eqy").write_text(EQY_TEMPLATE.format(gold=folder / "gold.f", gate=folder / "gate.f",
                                                          top=Path(row["file"]).stem))
    code, output, row["processor"] = run_counted(["eqy", "-f", "fault.eqy"], 3600, cwd=folder)
    if code is None:
        return row, "time-out", output
    if code == 0 and "DONE (PASS" in output:
        return row, "equivalent", output
    return row, "not proved", output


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
    build = Path(args.build).resolve()
    known = known_survivors()
    rows.sort(key=lambda row: RUN_ORDER.index(row["unit"]) if row["unit"] in RUN_ORDER else len(RUN_ORDER))
    # Survivors listed as equivalent get an equivalence proof of the plain change instead of a simulation
    equivalent = {number for number, reason in known.items() if reason.startswith("Equivalent")}
    shared, alone, gone = prepare(rows, build, equivalent)

    # Plant every row but run only the chosen ones, so that the copy and its models stay the same
    if args.ids:
        chosen = set(args.ids.split(","))
        shared = [row for row in shared if row["id"] in chosen]
        alone = [row for row in alone if row["id"] in chosen]
        gone = [row for row in gone if row["id"] in chosen]
    # Leave out the waived survivors when asked, and name each one
    if args.skip_waived:
        waived = {number for number, reason in known.items() if reason.startswith("Waived")}
        for row in shared + alone:
            if row["id"] in waived:
                print(f"mutant {row['id']}: not run, {known[row['id']]}")
        shared = [row for row in shared if row["id"] not in waived]
        alone = [row for row in alone if row["id"] not in waived]
    print(f"mutants: {len(shared)} faults share one copy of rtl/, {len(alone)} have their own, "
          f"{len(gone)} lines are gone", flush=True)
    failures = 0
    for row in gone:
        print(f"mutant {row['id']} {row['file']}:{row['line']}: line gone, to be removed from the table")
    started = time.monotonic()

    for row in shared + alone:
        row["prove"] = row["id"] in equivalent

    def timed(row):
        start = time.monotonic()
        outcome = prove(row, build) if row["prove"] else run_one(row, build)
        return *outcome, time.monotonic() - start

    # Start the known survivors and proofs first, because they run every listed test, then the faults
    # of the top-level build, so that no long run is left alone at the end
    def start_rank(row):
        return 0 if row["id"] in known else 1 if row["test"].startswith("dv/tests/") else 2

    ordered = sorted(interleave(shared) + alone, key=start_rank)
    tally = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(timed, row) for row in ordered]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, output, seconds = future.result()
            tally[verdict] = tally.get(verdict, 0) + 1
            caught = re.findall(r"^FAILED (\S+)", output, re.M) if verdict == "killed" else []
            print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']}: {verdict} in {seconds:.0f} s, "
                  f"{row.get('processor', 0):.0f} s of processor time" + (f", by {caught[0]}" if caught else ""),
                  flush=True)
            if verdict == "survived" and row["id"] in known:
                print(f"mutant {row['id']}: known survivor, {known[row['id']]}")
            elif verdict == "build error" and row in alone:
                # A fault that does not build leaves the table, it is neither a kill nor a survivor
                print(f"mutant {row['id']}: build error, to be removed from the table")
            elif verdict == "equivalent" and row["prove"]:
                print(f"mutant {row['id']}: proved equivalent with eqy")
            elif verdict != "killed":
                failures += 1
                print(output[-3000:])
    summary = ", ".join(f"{count} {verdict}" for verdict, count in sorted(tally.items()))
    processor = sum(row.get("processor", 0) for row in ordered)
    print(f"mutants: {summary}; {failures} failed in {time.monotonic() - started:.0f} s, "
          f"{processor:.0f} s of processor time")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--units", default="", help="draw from these units only")
    draw_parser.add_argument("--kind", choices=["control", "data"], help="draw one kind only")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--skip-waived", action="store_true",
                            help="do not run the survivors waived in survivors.tsv")
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
