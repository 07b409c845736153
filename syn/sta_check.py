"""Check a setup report of syn/sta.tcl"""

import re
import sys
from pathlib import Path

HEADER = {
    "design": re.compile(r"^design (\S+)$"),
    "netlist": re.compile(r"^netlist (\S+)$"),
    "model": re.compile(r"^model (\S+)$"),
    "liberty": re.compile(r"^liberty (\S+)$"),
    "clock": re.compile(r"^clock (\S+) (\d+)$"),
    "wires": re.compile(r"^wires none, .+$"),
    "checks": re.compile(r"^checks setup only, .+$"),
}
REQUIRED_HEADER = ("design", "netlist", "liberty", "clock", "wires", "checks")
SECTIONS = ("summary", "unit pairs", "worst setup paths", "end")
SUMMARY = {
    "worst_setup_slack_ps": re.compile(r"^worst_setup_slack_ps (-?\d+\.\d)$"),
    "total_negative_setup_slack_ps": re.compile(r"^total_negative_setup_slack_ps (-?\d+\.\d)$"),
    "failing_endpoints": re.compile(r"^failing_endpoints (\d+)$"),
    "units": re.compile(r"^units (\d+)$"),
    "unlisted_pairs_above_ps": re.compile(r"^unlisted_pairs_above_ps (-?\d+\.\d)$"),
}
PAIR_TITLE = re.compile(r"^from\s+to\s+slack_ps\s+depth\s+startpoint -> endpoint$")
PAIR = re.compile(r"^(\S+)\s+(\S+)\s+(-?\d+\.\d)\s+(\d+)\s+(\S+) -> (\S+)$")
PATH_SLACK = re.compile(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)$")

problems = []


def problem(message):
    print(f"sta_check: {message}", flush=True)
    problems.append(message)


def split_sections(lines):
    """Header lines, then the lines of each '== name' section in order."""
    sections = {"header": []}
    order = []
    current = "header"
    for number, line in enumerate(lines, 1):
        if line.startswith("== "):
            current = line[3:].strip()
            if current in sections:
                problem(f"line {number}: section {current} repeated")
            sections[current] = []
            order.append(current)
            continue
        sections[current].append((number, line))
    return sections, order


def check_header(lines):
    found = {}
    for number, line in lines:
        if not line.strip():
            continue
        for key, pattern in HEADER.items():
            if pattern.match(line):
                found[key] = line
                break
        else:
            problem(f"line {number}: header line does not parse: {line}")
    for key in REQUIRED_HEADER:
        if key not in found:
            problem(f"header has no {key} line")
    return found


def check_summary(lines):
    values = {}
    for number, line in lines:
        if not line.strip():
            continue
        for key, pattern in SUMMARY.items():
            match = pattern.match(line)
            if match:
                values[key] = float(match.group(1))
                break
        else:
            problem(f"line {number}: summary line does not parse: {line}")
    for key in SUMMARY:
        if key not in values:
            problem(f"summary has no {key}")
    if values.get("worst_setup_slack_ps", 0.0) < 0:
        problem(f"worst setup slack {values['worst_setup_slack_ps']} ps")
    if values.get("total_negative_setup_slack_ps", 0.0) < 0:
        problem(f"total negative setup slack {values['total_negative_setup_slack_ps']} ps")
    if values.get("failing_endpoints", 0) > 0:
        problem(f"{values['failing_endpoints']:.0f} failing endpoints")
    return values


def check_pairs(lines):
    rows = 0
    titled = False
    for number, line in lines:
        if not line.strip():
            continue
        if not titled and PAIR_TITLE.match(line):
            titled = True
            continue
        match = PAIR.match(line)
        if not match:
            problem(f"line {number}: unit pair line does not parse: {line}")
            continue
        rows += 1
        source, target, slack = match.group(1), match.group(2), float(match.group(3))
        if slack < 0:
            problem(f"{source} -> {target} fails by {-slack:.1f} ps ({match.group(5)} -> {match.group(6)})")
    if not titled:
        problem("unit pairs have no title line")
    if rows == 0:
        problem("no unit pair listed")
    return rows


def check_paths(lines):
    # The path text is read only for its slack lines
    paths = 0
    for number, line in lines:
        if "slack (" not in line and "No paths" not in line:
            continue
        match = PATH_SLACK.match(line)
        if not match:
            problem(f"line {number}: path line does not parse: {line.strip()}")
            continue
        paths += 1
        if float(match.group(1)) < 0:
            problem(f"line {number}: listed path has slack {match.group(1)} ps")
    if paths == 0:
        problem("no setup path listed")
    return paths


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: sta_check.py REPORT")
    path = Path(sys.argv[1])
    if not path.is_file():
        sys.exit(f"sta_check: FAIL, missing report {path}")
    print(f"sta_check: reading {path}", flush=True)
    sections, order = split_sections(path.read_text(errors="replace").splitlines())

    # Sections in order, the end mark last
    if tuple(order) != SECTIONS:
        problem(f"sections {order}, expected {list(SECTIONS)}")
    if any(line.strip() for _, line in sections.get("end", [])):
        problem("lines after the end mark")

    header = check_header(sections["header"])
    summary = check_summary(sections.get("summary", []))
    pairs = check_pairs(sections.get("unit pairs", []))
    paths = check_paths(sections.get("worst setup paths", []))
    print(
        f"sta_check: {header.get('design', 'design ?')}, worst setup slack "
        f"{summary.get('worst_setup_slack_ps', float('nan')):.1f} ps, total negative "
        f"{summary.get('total_negative_setup_slack_ps', float('nan')):.1f} ps, "
        f"{pairs} unit pairs, {paths} paths listed",
        flush=True,
    )
    if problems:
        sys.exit(f"sta_check: FAIL, {len(problems)} problems in {path}")
    print("sta_check: pass")


if __name__ == "__main__":
    main()
