#!/usr/bin/env python3
import re
import sys
from pathlib import Path

UNTIMED = 1e29


class ReportError(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path} is missing or empty")
    return path.read_text()


def figure(text, pattern, source):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no '{pattern}' in {source}")
    return float(match.group(1))


def paths(text):
    found = []
    for block in re.split(r"^(?=Endpoint )", text, flags=re.MULTILINE):
        head = re.match(r"Endpoint (\S+), slack (\S+)\nStartpoint ([^,\s]+)", block)
        if not head:
            continue
        lines = block.splitlines()
        cells = [line for line in lines if re.search(r"\S+/\S+ -> \S+ \(", line)]
        # The launching flop or macro is the start, not a level of logic.
        depth = len(cells)
        if cells and cells[0].split()[-5] == head.group(3):
            depth -= 1
        found.append((head.group(1), float(head.group(2)), head.group(3), depth))
    return found


def estimate_paths(text, top):
    found = []
    module = None
    lines = text.splitlines()
    for index, line in enumerate(lines):
        head = re.match(r"Module (\S+):", line)
        if head:
            module = head.group(1)
            continue
        path = re.match(r"Path from (\S+) to (\S+): .*slack (\S+)$", line)
        if not path or module != top:
            continue
        # The first row is the launching register or what drives the input.
        depth = -1
        for row in lines[index + 2:]:
            if not re.match(r"\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+\d+\s+\S", row):
                break
            depth += 1
        found.append((path.group(2), float(path.group(3)), path.group(1), depth))
    return found


def main():
    if len(sys.argv) != 3:
        print("usage: synth_summary.py TOP FOLDER", file=sys.stderr)
        return 2
    top, folder = sys.argv[1], Path(sys.argv[2])
    try:
        results = read(folder, "results.rpt")
        slack_text = read(folder, "slack.rpt")
        path_text = read(folder, "paths.rpt")
        log = read(folder, "synth.log")
        read(folder, f"{top}.v")

        cells = int(figure(results, r"^cells (\d+)", "results.rpt"))
        registers = int(figure(results, r"^registers (\d+)", "results.rpt"))
        area = figure(results, r"^area ([-\d.eE+]+)", "results.rpt")
        worst = figure(slack_text, r"^worst setup slack ([-\d.eE+]+)", "slack.rpt")
        total = figure(slack_text, r"^total negative slack ([-\d.eE+]+)", "slack.rpt")
        if abs(worst) > UNTIMED:
            raise ReportError("no path is timed, so the clock or the port delays did not apply")
        worst_paths = paths(path_text)
        if not worst_paths:
            raise ReportError(f"no endpoint in {folder / 'paths.rpt'}")
        estimate = re.search(r"\[FLOW-040\] .*the clock of ([\d.]+) ps is (met with|missed by) ([\d.]+) ps", log)
        if not estimate:
            raise ReportError("no FLOW-040 note with the slack of the clock in synth.log")
        estimate_slack = float(estimate.group(3)) * (1 if estimate.group(2) == "met with" else -1)
        kinds = estimate_paths(read(folder, "estimate.rpt"), top)
        if not kinds:
            raise ReportError(f"no path of {top} in {folder / 'estimate.rpt'}")
    except ReportError as error:
        print(f"synth: {top}: {error}")
        return 1

    print(f"{top}: {cells} cells ({registers} registers), area {area:.1f} um2, "
          f"clock {float(estimate.group(1)):.0f} ps")
    print(f"  worst setup slack {estimate_slack:.0f} ps by the layout estimate, with the buffers that layout adds")
    print(f"  worst setup slack {worst:.0f} ps and total negative slack {total:.0f} ps on the netlist, unbuffered")
    if "[FLOW-042]" in log:
        print("  the clock is out of reach (FLOW-042); every slack here is at the period of the SDC")
    print("  latest path of each kind, layout estimate:")
    print(f"  {'slack':>8}  {'depth':>5}  start -> end")
    for end, slack, start, depth in kinds:
        print(f"  {slack:8.0f}  {depth:5d}  {start} -> {end}")
    print("  ten worst endpoints, netlist:")
    print(f"  {'slack':>8}  {'depth':>5}  start -> end")
    for end, slack, start, depth in worst_paths:
        print(f"  {slack:8.0f}  {depth:5d}  {start} -> {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
