#!/usr/bin/env python3
"""RTL coverage report"""

import argparse
import fnmatch
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.tsv"
CONTROL = ROOT / "dv" / "coverage" / "anf_cover.vlt"
PLAN = ROOT / "doc" / "verification_plan.rst"
FILE_LISTS = [ROOT / "rtl" / "anf_top.f", ROOT / "rtl" / "anf_top_ci.f"]
UNIT = re.compile(r"anf_([a-z]+)")

# Shared blocks and top-level glue are reported on their own rows
GROUPS = {"fifo": "shared", "ram": "shared", "slice": "shared", "sync": "shared", "rst": "shared",
          "pkg": "shared", "dec": "top", "read": "top"}

# Exclusions of these kinds say that the code is not shipped logic, so a hit on them is expected
NOT_SHIPPED = ("all", "ifndef SYNTHESIS")

# Point kinds that an anchored exclusion may name, the line points and the arms of a branch
POINT_KINDS = ("line", "if", "else", "elsif", "cond_then", "cond_else")


def unit_of(name):
    unit = UNIT.match(name).group(1)
    return GROUPS.get(unit, unit)


def line_key(text):
    name, _, line = text.partition(":")
    return unit_of(name), name, int(line.split()[0])


def parse_points(path):
    """Points of a Verilator coverage file, summed over instances of one source position."""
    points = {}
    for text in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            if text.startswith("#") or not text.strip():
                continue
            raise ValueError(f"unparsed line in {path}: {text[:120]}")
        fields = dict(re.findall(r"\x01([^\x02]+)\x02([^\x01]*)", match.group(1)))
        page = fields.get("page", "")
        key = (fields.get("f", ""), int(fields.get("l", 0)), int(fields.get("n", 0)), page.split("/")[0],
               fields.get("o", ""))
        entry = points.setdefault(key, {"count": 0, "lines": fields.get("S", ""), "page": page})
        entry["count"] += int(match.group(2))
    return points


def user_hits(path):
    """Hit counts of the cover points in one simulation's data, by label."""
    hits = {}
    for text in path.read_text(errors="replace").splitlines():
        if "v_user" not in text:
            continue
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            raise ValueError(f"unparsed line in {path}: {text[:120]}")
        fields = dict(re.findall(r"\x01([^\x02]+)\x02([^\x01]*)", match.group(1)))
        label = fields.get("o", "").split(".")[-1]
        hits[label] = hits.get(label, 0) + int(match.group(2))
    return hits


def test_name(path):
    """Test case of a data file named pid-run-case.dat by conftest.py."""
    return path.stem.split("-", 2)[-1]


def covered_lines(first, spans):
    lines = set()
    for part in filter(None, spans.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}


def shipped_sources():
    """Design files of the full-size and CI-size file lists."""
    names = set()
    for listing in FILE_LISTS:
        if not listing.exists():
            raise FileNotFoundError(f"{listing} is missing")
        for text in listing.read_text().splitlines():
            word = text.split("//")[0].split("#")[0].strip()
            if word and word[0] not in "-+":
                names.add(Path(word).name)
    return {name: ROOT / "rtl" / name for name in sorted(names)}


def has_statements(path):
    """Whether a file holds procedural blocks outside the assertion regions.

    Verilator puts line points on procedural blocks and the functions they call. Continuous
    assignments and instances carry none, and neither do package functions inlined into callers."""
    text = path.read_text()
    for low, high in guarded_regions(path):
        lines = text.splitlines()
        text = "\n".join(lines[:low - 1] + [""] * (high - low + 1) + lines[high:])
    return re.search(r"^\s*(always\w*|initial)\b", text, re.MULTILINE) is not None


def guarded_regions(path):
    """Line ranges between `ifndef SYNTHESIS and its matching `endif, nested conditionals counted."""
    regions, depth, start = [], 0, None
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        word = text.strip()
        if start is None:
            if word.startswith("`ifndef SYNTHESIS"):
                start, depth = number, 1
            continue
        if word.startswith(("`ifdef", "`ifndef")):
            depth += 1
        elif word.startswith("`else") and depth == 1:
            raise ValueError(f"{path}:{number}: `else inside `ifndef SYNTHESIS, whose other arm is shipped")
        elif word.startswith("`endif"):
            depth -= 1
            if depth == 0:
                regions.append((start, number))
                start = None
    if start is not None:
        raise ValueError(f"{path}:{start}: `ifndef SYNTHESIS without its `endif")
    return regions


def anchored_lines(path, where):
    """Lines and point kind of an exclusion given as "source text", optionally followed by +N for the
    N lines below and by a point kind (line, or a branch arm such as else or cond_then)."""
    match = re.fullmatch(r'"(.+)"(?:\s*\+(\d+))?(?:\s+(\w+))?', where.strip())
    if not match:
        raise ValueError(f"{path.name}: cannot read the place {where!r}")
    anchor, extra, kind = match.group(1), int(match.group(2) or 0), match.group(3)
    if kind and kind not in POINT_KINDS:
        raise ValueError(f"{path.name}: unknown point kind {kind!r} in {where!r}")
    found = [number for number, text in enumerate(path.read_text().splitlines(), start=1) if anchor in text]
    if len(found) != 1:
        raise ValueError(f"{path.name}: the text {anchor!r} is on {len(found)} lines, not on exactly one")
    return found[0], found[0] + extra, kind


def build_exclusions():
    """File patterns that anf_cover.vlt leaves out of the coverage build."""
    if not CONTROL.exists():
        raise FileNotFoundError(f"{CONTROL} is missing")
    return set(re.findall(r'coverage_off\s+-file\s+"([^"]+)"', CONTROL.read_text()))


def read_exclusions(sources):
    """Excluded line ranges per rtl file and waived cover points, each with its reason."""
    ranges, waived, left_out = {}, {}, set()
    if not EXCLUSIONS.exists():
        raise FileNotFoundError(f"{EXCLUSIONS} is missing")
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or len(fields[2].split()) < 3:
            raise ValueError(f"{EXCLUSIONS}:{number}: expected three tab-separated fields, the last a reason")
        target, where, reason = fields
        if target == "cover":
            waived[where] = reason
            continue
        if where == "build":
            left_out.add(target)
            continue
        matched = [path for name, path in sources.items() if fnmatch.fnmatch(name, target)]
        if not matched:
            raise ValueError(f"{EXCLUSIONS}:{number}: {target} matches no shipped file in rtl/")
        for path in matched:
            if where == "ifndef SYNTHESIS":
                spans = [(low, high, None) for low, high in guarded_regions(path)]
            elif where == "all":
                spans = [(1, 1_000_000, None)]
            elif where.startswith('"'):
                spans = [anchored_lines(path, where)]
            elif re.fullmatch(r"\d+(-\d+)?", where):
                low, _, high = where.partition("-")
                spans = [(int(low), int(high or low), None)]
            else:
                raise ValueError(f"{EXCLUSIONS}:{number}: unknown place {where!r}")
            ranges.setdefault(path.name, []).extend((low, high, kind, where, number) for low, high, kind in spans)

    # Every file that the control file leaves out needs its row and reason here
    control = build_exclusions()
    if control != left_out:
        raise ValueError(f"{EXCLUSIONS} and {CONTROL} disagree on the files left out of the build: "
                         f"{sorted(control ^ left_out)}")
    return ranges, waived


def exclusion_of(ranges, name, line, kind):
    """The exclusion row that covers a point of one kind on a line, or None."""
    for low, high, only, where, number in ranges.get(name, []):
        if low <= line <= high and only in (None, kind):
            return where, number
    return None


def plan_rows():
    """Tests and cover points of every row of the plan's test tables."""
    rows, cells = [], None
    for text in PLAN.read_text().splitlines():
        start = re.match(r"\s*\* - (.*)", text)
        cell = re.match(r"\s+- (.*)", text)
        if start:
            cells = [start.group(1)]
            rows.append(cells)
        elif cell and cells is not None:
            cells.append(cell.group(1))
        elif cells is not None and text.startswith("       ") and text.strip():
            cells[-1] += " " + text.strip()
        elif text.strip():
            cells = None
    table = []
    for cells in rows:
        points = re.findall(r"``(cov_\w+)``", cells[-1])
        if len(cells) >= 3 and points:
            table.append((re.findall(r"``(test_\w+)``", cells[0]), points))
    return table


def tests_phrase(tests):
    """Test names as a phrase, "test_a" or "tests test_a and test_b"."""
    if len(tests) == 1:
        return f"its test {tests[0]}"
    return f"its tests {', '.join(tests[:-1])} and {tests[-1]}"


def plan_cover_points():
    return sorted(set(re.findall(r"``(cov_\w+)``", PLAN.read_text())))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, nargs="+", help="folders of coverage.dat files, one per simulation")
    parser.add_argument("--report", required=True, help="output folder")
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--lines-report-only", action="store_true",
                        help="print line and branch figures below the minimum without failing")
    args = parser.parse_args()
    report = Path(args.report)
    report.mkdir(parents=True, exist_ok=True)

    # Merge every simulation's data with verilator_coverage
    inputs = sorted(path for folder in args.data for path in Path(folder).glob("*.dat"))
    if not inputs:
        print(f"coverage: no coverage data in {' '.join(args.data)}")
        return 1
    merged = report / "merged.dat"
    print(f"coverage: merging {len(inputs)} data files from {' '.join(args.data)}", flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, inputs)], check=True)
    print("coverage: annotating sources", flush=True)
    subprocess.run(["verilator_coverage", "--annotate", str(report / "annotated"), "--annotate-min", "1",
                    str(merged)], check=True, capture_output=True)
    print("coverage: reading points and exclusions", flush=True)
    points = parse_points(merged)
    sources = shipped_sources()
    ranges, waived = read_exclusions(sources)
    failures, shortfalls = [], []

    # Count lines and branches of the shipped RTL per unit
    lines, branches, seen = {}, {}, set()
    excluded_hits, anchors_used = {}, set()
    for (file, first, column, kind, comment), entry in points.items():
        name = Path(file).name
        if name not in sources or "/rtl/" not in f"/{file}" or kind not in ("v_line", "v_branch"):
            continue
        seen.add(name)
        spots = covered_lines(first, entry["lines"]) if kind == "v_line" else {first}
        for line in spots:
            exclusion = exclusion_of(ranges, name, line, "line" if kind == "v_line" else comment)
            if exclusion:
                anchors_used.add((name, exclusion[1]))
                if exclusion[0] not in NOT_SHIPPED and entry["count"]:
                    excluded_hits[(name, line)] = exclusion[1]
            elif kind == "v_line":
                lines[(name, line)] = lines.get((name, line), 0) + entry["count"]
            else:
                key = (name, first, column, comment)
                branches[key] = branches.get(key, 0) + entry["count"]
    if not lines or not branches:
        print("coverage: no line or branch points of rtl/ in the data")
        return 1

    # A shipped file that no simulation built is a failure, not a zero
    fully_excluded = {name for name, spans in ranges.items() if any(span[3] == "all" for span in spans)}
    for name, path in sources.items():
        if name not in seen and name not in fully_excluded and has_statements(path):
            failures.append(f"{name} has code but no coverage point in the data, so no simulation built it")

    # An exclusion of unreachable code must match a point and must not be hit
    for name, spans in sorted(ranges.items()):
        for _, _, _, where, number in spans:
            if where not in NOT_SHIPPED and (name, number) not in anchors_used:
                failures.append(f"exclusions.tsv line {number} ({name} {where}) covers no coverage point")
    for (name, line), number in sorted(excluded_hits.items()):
        failures.append(f"{name}:{line} is excluded as unreachable by exclusions.tsv line {number} but was hit")

    def share(table, unit=None):
        keys = [key for key in table if unit is None or unit_of(key[0]) == unit]
        hit = sum(table[key] > 0 for key in keys)
        return hit, len(keys)

    units = sorted({unit_of(name) for name, _ in lines})
    rows = [("unit", "lines hit", "line %", "branches hit", "branch %")]
    for unit in units + [None]:
        line_hit, line_total = share(lines, unit)
        branch_hit, branch_total = share(branches, unit)
        rows.append((unit or "all", f"{line_hit}/{line_total}", f"{100 * line_hit / max(line_total, 1):.1f}",
                     f"{branch_hit}/{branch_total}", f"{100 * branch_hit / max(branch_total, 1):.1f}"))
    table = "\n".join(f"{a:<10} {b:>12} {c:>7} {d:>14} {e:>9}" for a, b, c, d, e in rows)

    # List missed lines and branches unit by unit, in line order
    missed = [f"{name}:{line} line" for (name, line), count in lines.items() if count == 0]
    missed += [f"{key[0]}:{key[1]} {key[3]}" for key, count in branches.items() if count == 0]
    (report / "missed.txt").write_text("\n".join(sorted(missed, key=line_key)) + "\n")

    # Tests that ran on the design, by the names of their data files. A run without the cover
    # points, such as a stand-in design that reuses a test name, does not count.
    ran, hitting = set(), {}
    for path in inputs:
        labels = user_hits(path)
        if labels:
            ran.add(test_name(path))
        for label, count in labels.items():
            if count:
                hitting.setdefault(label, set()).add(test_name(path))
    named = {}
    for tests, labels in plan_rows():
        for label in labels:
            named.setdefault(label, set()).update(tests)

    # Check every cover point of the plan against the tests that ran
    hits = {}
    for (file, _, _, kind, comment), entry in points.items():
        if kind == "v_user":
            label = comment.split(".")[-1]
            hits[label] = hits.get(label, 0) + entry["count"]
    cover_rows = []
    for name in plan_cover_points():
        count = hits.get(name)
        tests = sorted(named.get(name, ()))
        absent = [test for test in tests if test not in ran]
        if count:
            state = "hit, waiver not needed" if name in waived else "hit"
        elif absent:
            state = f"not hit, {', '.join(absent)} did not run"
            failures.append(f"cover point {name} was not hit, and {tests_phrase(absent)} did not run")
        elif count is None:
            state = "missing"
            failures.append(f"cover point {name} is not in any testbench")
        elif name in waived:
            state = f"waived: {waived[name]}"
        elif not tests:
            state = "not hit, no test of the plan names it"
            failures.append(f"cover point {name} was not hit, and no test of the plan names it")
        else:
            state = f"not hit by {', '.join(tests)}"
            failures.append(f"cover point {name} was not hit by {tests_phrase(tests)}")
        cover_rows.append(f"{name:<28} {count if count is not None else '-':>8}  {state}")
    for name in sorted(set(waived) - set(plan_cover_points())):
        failures.append(f"exclusions.tsv waives {name}, which is not a cover point of the plan")

    (report / "cover_tests.txt").write_text("".join(
        f"{name:<28} {', '.join(sorted(hitting.get(name, ()))) or '-'}\n" for name in plan_cover_points()))

    line_hit, line_total = share(lines)
    branch_hit, branch_total = share(branches)
    for label, hit, total in (("lines", line_hit, line_total), ("branches", branch_hit, branch_total)):
        if 100 * hit / total < args.minimum:
            shortfalls.append(f"{label} {100 * hit / total:.1f}% below {args.minimum:.0f}%")

    points_hit = sum(1 for name in plan_cover_points() if hits.get(name))
    text = (f"Line and branch coverage of rtl/ from {len(inputs)} simulations\n\n{table}\n\n"
            f"Cover points, {points_hit} of {len(plan_cover_points())} hit\n\n" + "\n".join(cover_rows) + "\n")
    (report / "report.txt").write_text(text)
    print(text)
    print(f"coverage: missed lines and branches in {report / 'missed.txt'}, annotated sources in "
          f"{report / 'annotated'}, tests of each cover point in {report / 'cover_tests.txt'}")
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    for shortfall in shortfalls:
        print(f"coverage: {'NOT ENFORCED' if args.lines_report_only else 'FAIL'} {shortfall}")
    return 1 if failures or (shortfalls and not args.lines_report_only) else 0


if __name__ == "__main__":
    sys.exit(main())
