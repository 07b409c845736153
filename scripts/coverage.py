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
UNIT = re.compile(r"anf_([a-z]+)")

# Shared blocks and top-level glue are reported on their own rows
GROUPS = {"fifo": "shared", "ram": "shared", "slice": "shared", "sync": "shared", "rst": "shared",
          "pkg": "shared", "dec": "top", "read": "top"}


def unit_of(name):
    unit = UNIT.match(name).group(1)
    return GROUPS.get(unit, unit)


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
        elif word.startswith("`endif"):
            depth -= 1
            if depth == 0:
                regions.append((start, number))
                start = None
    if start is not None:
        raise ValueError(f"{path}:{start}: `ifndef SYNTHESIS without its `endif")
    return regions


def build_exclusions():
    """File patterns that anf_cover.vlt leaves out of the coverage build."""
    if not CONTROL.exists():
        raise FileNotFoundError(f"{CONTROL} is missing")
    return set(re.findall(r'coverage_off\s+-file\s+"([^"]+)"', CONTROL.read_text()))


def read_exclusions():
    """Excluded line ranges per rtl file and waived cover points, each with its reason."""
    ranges, waived, left_out = {}, {}, set()
    if not EXCLUSIONS.exists():
        raise FileNotFoundError(f"{EXCLUSIONS} is missing")
    sources = sorted((ROOT / "rtl").glob("anf_*.sv"))
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            raise ValueError(f"{EXCLUSIONS}:{number}: expected three tab-separated fields with a reason")
        target, where, reason = fields
        if target == "cover":
            waived[where] = reason
            continue
        if where == "build":
            left_out.add(target)
            continue
        matched = [path for path in sources if fnmatch.fnmatch(path.name, target)]
        if not matched:
            raise ValueError(f"{EXCLUSIONS}:{number}: {target} matches no file in rtl/")
        for path in matched:
            if where == "ifndef SYNTHESIS":
                spans = guarded_regions(path)
            elif where == "all":
                spans = [(1, 1_000_000)]
            else:
                low, _, high = where.partition("-")
                spans = [(int(low), int(high or low))]
            ranges.setdefault(path.name, []).extend((low, high, reason) for low, high in spans)

    # Every file that the control file leaves out needs its row and reason here
    control = build_exclusions()
    if control != left_out:
        raise ValueError(f"{EXCLUSIONS} and {CONTROL} disagree on the files left out of the build: "
                         f"{sorted(control ^ left_out)}")
    return ranges, waived


def excluded(ranges, name, line):
    return any(low <= line <= high for low, high, _ in ranges.get(name, []))


def plan_cover_points():
    return sorted(set(re.findall(r"``(cov_\w+)``", PLAN.read_text())))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of coverage.dat files, one per simulation")
    parser.add_argument("--report", required=True, help="output folder")
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--lines-report-only", action="store_true",
                        help="print line and branch figures below the minimum without failing")
    args = parser.parse_args()
    report = Path(args.report)
    report.mkdir(parents=True, exist_ok=True)

    # Merge every simulation's data with verilator_coverage
    inputs = sorted(Path(args.data).glob("*.dat"))
    if not inputs:
        print(f"coverage: no coverage data in {args.data}")
        return 1
    merged = report / "merged.dat"
    print(f"coverage: merging {len(inputs)} data files", flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, inputs)], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(report / "annotated"), "--annotate-min", "1",
                    str(merged)], check=True, capture_output=True)
    points = parse_points(merged)
    ranges, waived = read_exclusions()

    # Count lines and branches of the shipped RTL per unit
    design = {path.name for path in (ROOT / "rtl").glob("anf_*.sv")}
    lines, branches = {}, {}
    for (file, first, column, kind, comment), entry in points.items():
        name = Path(file).name
        if name not in design or "/rtl/" not in f"/{file}":
            continue
        if kind == "v_line":
            for line in covered_lines(first, entry["lines"]):
                if not excluded(ranges, name, line):
                    lines[(name, line)] = lines.get((name, line), 0) + entry["count"]
        elif kind == "v_branch" and not excluded(ranges, name, first):
            branches[(name, first, column, comment)] = entry["count"]
    if not lines or not branches:
        print("coverage: no line or branch points of rtl/ in the data")
        return 1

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

    # Missed lines and branches, for the annotated sources
    missed = sorted(f"{name}:{line} line" for (name, line), count in lines.items() if count == 0)
    missed += sorted(f"{key[0]}:{key[1]} {key[3]}" for key, count in branches.items() if count == 0)
    (report / "missed.txt").write_text("\n".join(missed) + "\n")

    # Cover points of the verification plan, from the user points of every testbench
    hits = {}
    for (file, _, _, kind, comment), entry in points.items():
        if kind == "v_user":
            label = comment.split(".")[-1]
            hits[label] = hits.get(label, 0) + entry["count"]
    failures, shortfalls = [], []
    cover_rows = []
    for name in plan_cover_points():
        count = hits.get(name)
        if name in waived:
            state = "hit, waiver not needed" if count else f"waived: {waived[name]}"
        elif count is None:
            state = "missing"
            failures.append(f"cover point {name} is not in any testbench")
        elif count == 0:
            state = "not hit"
            failures.append(f"cover point {name} was not hit")
        else:
            state = "hit"
        cover_rows.append(f"{name:<28} {count if count is not None else '-':>8}  {state}")

    # Tests that hit each cover point, for choosing which tests CI must keep
    hitting = {}
    for path in inputs:
        for label, count in user_hits(path).items():
            if count:
                hitting.setdefault(label, set()).add(test_name(path))
    (report / "cover_tests.txt").write_text("".join(
        f"{name:<28} {', '.join(sorted(hitting.get(name, ()))) or '-'}\n" for name in plan_cover_points()))

    line_hit, line_total = share(lines)
    branch_hit, branch_total = share(branches)
    for label, hit, total in (("lines", line_hit, line_total), ("branches", branch_hit, branch_total)):
        if 100 * hit / total < args.minimum:
            shortfalls.append(f"{label} {100 * hit / total:.1f}% below {args.minimum:.0f}%")

    text = (f"Line and branch coverage of rtl/ from {len(inputs)} simulations\n\n{table}\n\n"
            f"Cover points\n\n" + "\n".join(cover_rows) + "\n")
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
