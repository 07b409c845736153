"""Per-run figures of a whole-design synthesis build"""

import re
import sys
from pathlib import Path

ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$")
CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
CELL_LINE = re.compile(r"^\s*(\d+)\s+(\S+)\s+(\S+)$")
CHIP_AREA = re.compile(r"^\s*Chip area for module '\\?(\S+)': (\d+(?:\.\d+)?)$")
SLACK = re.compile(r"^worst_setup_slack_ps (-?\d+\.\d)$")
STEPS = ("1_1_yosys_canonicalize.log", "1_2_yosys.log", "1_synth.log")

problems = []


def problem(message):
    print(f"synth_report: {message}", flush=True)
    problems.append(message)


def run_time(logs, steps):
    """Wall time and peak memory over the synthesis steps of one run."""
    seconds = 0.0
    peak = 0
    for step in steps:
        path = logs / step
        if not path.is_file():
            problem(f"missing log {path}")
            return None
        found = None
        for line in path.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line.strip())
            if match:
                found = match
        if found is None:
            problem(f"no elapsed time in {path}")
            return None
        hours, minutes, secs, kilobytes = found.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak = max(peak, int(kilobytes))
    return seconds, peak / 1024


def cell_count(report, top):
    """Cells, area, flops and RAM tiles from the Yosys statistics."""
    if not report.is_file():
        problem(f"missing report {report}")
        return None
    cells = None
    area = None
    flops = 0
    macros = {}
    for line in report.read_text(errors="replace").splitlines():
        total = CELLS.match(line)
        if total:
            cells = int(total.group(1))
            continue
        chip = CHIP_AREA.match(line)
        if chip and chip.group(1) == top:
            area = float(chip.group(2))
            continue
        cell = CELL_LINE.match(line)
        if not cell:
            continue
        count, name = int(cell.group(1)), cell.group(3)
        if name.startswith("fake"):
            macros[name] = macros.get(name, 0) + count
        elif name.startswith(("DFF", "DHL", "DLL", "SDF", "ICG")):
            flops += count
    if cells is None or area is None:
        problem(f"no cell count or chip area in {report}")
        return None
    return cells, area, flops, macros


def unit_slack(summary):
    """Worst setup slack of a unit on its own, from its timing summary."""
    if not summary.is_file():
        problem(f"missing report {summary}")
        return None
    for line in summary.read_text(errors="replace").splitlines():
        match = SLACK.match(line)
        if match:
            return match.group(1)
    problem(f"no worst setup slack in {summary}")
    return None


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: synth_report.py BUILD_DIR")
    build = Path(sys.argv[1])
    runs = [("glue", build / "glue", "anf_top")]
    for work in sorted((build / "units").glob("*")):
        if work.is_dir():
            name = work.name
            top = re.sub(r"_ch\d+$", "", name)
            runs.append((name, work, top))

    # One line per synthesis run
    print(
        f"{'run':<20} {'cells':>9} {'area_um2':>11} {'flops':>7} {'slack_ps':>9} "
        f"{'time_s':>8} {'peak_MB':>8}  macros"
    )
    for name, work, top in runs:
        logs = work / "logs" / "asap7" / top / "base"
        stat = work / "reports" / "asap7" / top / "base" / "synth_stat.txt"
        if not logs.is_dir():
            problem(f"{name} has no logs")
            continue
        # The glue and anf_recov (with anf_ms as a blackbox) end at the Yosys netlist
        timing = run_time(logs, STEPS[:2] if name in ("glue", "anf_recov") else STEPS)
        count = cell_count(stat, top)
        if timing is None or count is None:
            continue
        cells, area, flops, macros = count
        slack = "-"
        if name != "glue":
            slack = unit_slack(work / "reports" / "asap7" / top / "base" / "summary.txt")
            if slack is None:
                continue
            if float(slack) < 0:
                problem(f"{name} misses the clock by {-float(slack):.1f} ps on its own")
        listed = " ".join(f"{number}x{macro}" for macro, number in sorted(macros.items()))
        print(
            f"{name:<20} {cells:>9} {area:>11.1f} {flops:>7} {slack:>9} "
            f"{timing[0]:>8.0f} {timing[1]:>8.0f}  {listed}"
        )

    # Assembled timing, when it ran
    reports = build / "reports" / "asap7" / "anf_top" / "base"
    for report in ("census.txt", "summary.txt", "sta_hier.txt", "sta_flat.txt"):
        path = reports / report
        if not path.is_file():
            problem(f"missing report {path}")
            continue
        print(f"\n{report}")
        text = path.read_text().rstrip()
        print(text.split("== worst setup paths")[0].rstrip())
    if problems:
        sys.exit(f"synth_report: FAIL, {len(problems)} problems")


if __name__ == "__main__":
    main()
