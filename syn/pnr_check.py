"""Read the layout reports of one unit and fail on anything unrouted, unclean or late"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
CORNER_LINE = re.compile(r"^corner (\w+) (setup|hold|recovery|removal) (-?\d+(?:\.\d+)?|none)$")
RESET_PINS_LINE = re.compile(r"^reset_pins (\d+)$")
UNROUTED_LINE = re.compile(r"^unrouted_nets (\d+)$")
DRC_DETAIL = re.compile(r"^\s+(srcs:|bbox\s*=|congestion information:|type:|layer:)")
SLACK_LINE = re.compile(r"^worst slack (max|min) (-?\d+(?:\.\d+)?)$")
TNS_LINE = re.compile(r"^tns (max|min) (-?\d+(?:\.\d+)?)$")

failures = []


def fail(message):
    print(f"pnr_check: FAIL {message}", flush=True)
    failures.append(message)


def report(path):
    if not path.is_file():
        fail(f"missing report {path}")
        return None
    return path.read_text().splitlines()


def sections(lines):
    """Split a flow report into the sections titled between a line of = and a line of -."""
    found = {}
    title = None
    index = 0
    while index < len(lines):
        line = lines[index].strip()
        if (line.startswith("=" * 20) and index + 2 < len(lines)
                and lines[index + 2].strip().startswith("-" * 20)):
            title = lines[index + 1].strip()
            found[title] = []
            index += 3
            continue
        if title is not None and line:
            found[title].append(line)
        index += 1
    return found


def check_corners(path):
    lines = report(path)
    if lines is None:
        return
    slack = {}
    unrouted = None
    reset_pins = None
    for line in lines:
        if not line.strip():
            continue
        corner = CORNER_LINE.match(line.strip())
        count = UNROUTED_LINE.match(line.strip())
        pins = RESET_PINS_LINE.match(line.strip())
        if corner:
            slack[(corner.group(1), corner.group(2))] = corner.group(3)
        elif count:
            unrouted = int(count.group(1))
        elif pins:
            reset_pins = int(pins.group(1))
        else:
            fail(f"unparsed line in {path.name}: {line}")
    if reset_pins is None:
        fail(f"no reset pin count in {path.name}")
    else:
        print(f"pnr_check: asynchronous reset pins {reset_pins}", flush=True)

    # Recovery and removal must be timed, so a corner without them fails
    for corner in CORNERS:
        for kind in CHECKS:
            if (corner, kind) not in slack:
                fail(f"no {kind} slack for corner {corner} in {path.name}")
                continue
            if slack[(corner, kind)] == "none":
                fail(f"no {kind} path timed at {corner}")
                continue
            value = float(slack[(corner, kind)])
            print(f"pnr_check: {corner} {kind} worst slack {value:.1f} ps", flush=True)
            if value < 0:
                fail(f"negative {kind} slack {value:.1f} ps at {corner}")
    if unrouted is None:
        fail(f"no unrouted net count in {path.name}")
    else:
        print(f"pnr_check: unrouted nets {unrouted}", flush=True)
        if unrouted:
            fail(f"{unrouted} nets without a routed wire")


def check_drc(path):
    lines = report(path)
    if lines is None:
        return
    violations = 0
    for line in lines:
        if not line.strip():
            continue
        if line.startswith("violation type:"):
            violations += 1
        elif not DRC_DETAIL.match(line):
            fail(f"unparsed line in {path.name}: {line}")
    print(f"pnr_check: router DRC violations {violations}", flush=True)
    if violations:
        fail(f"{violations} DRC violations after detailed routing")


def check_route_metrics(path):
    if not path.is_file():
        fail(f"missing report {path}")
        return
    metrics = json.loads(path.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        fail(f"no {key} in {path.name}")
        return
    print(f"pnr_check: {key} {metrics[key]}", flush=True)
    if metrics[key] != 0:
        fail(f"{key} is {metrics[key]}")


def note_size(path):
    if not path.is_file():
        print(f"pnr_check: no {path.name}, instance count unknown", flush=True)
        return
    metrics = json.loads(path.read_text())
    count = metrics.get("finish__design__instance__count")
    macros = metrics.get("finish__design__instance__count__macros")
    print(f"pnr_check: instances {count} without fill cells, {macros} macros", flush=True)


def check_finish(path):
    lines = report(path)
    if lines is None:
        return
    found = sections(lines)
    for title, pattern, expected in (("finish report_worst_slack", SLACK_LINE, {"max"}),
                                     ("finish report_tns", TNS_LINE, {"max"})):
        if title not in found:
            fail(f"no section '{title}' in {path.name}")
            continue
        seen = set()
        for line in found[title]:
            match = pattern.match(line)
            if not match:
                fail(f"unparsed line in '{title}': {line}")
                continue
            seen.add(match.group(1))
            value = float(match.group(2))
            print(f"pnr_check: {title.split()[1]} {match.group(1)} {value:.1f} ps", flush=True)
            if value < 0:
                fail(f"{title} {match.group(1)} is {value:.1f} ps")
        if seen != expected:
            fail(f"section '{title}' gives {sorted(seen)}, expected {sorted(expected)}")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_check.py WORK_DIR UNIT")
    work, unit = Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"
    print(f"pnr_check: {unit} in {work}", flush=True)
    note_size(logs / "6_report.json")
    check_corners(reports / "6_corners.rpt")
    check_drc(reports / "5_route_drc.rpt")
    check_route_metrics(logs / "5_2_route.json")
    check_finish(reports / "6_finish.rpt")
    if failures:
        sys.exit(f"pnr_check: {unit} fails with {len(failures)} findings")
    print(f"pnr_check: {unit} PASS", flush=True)


if __name__ == "__main__":
    main()
