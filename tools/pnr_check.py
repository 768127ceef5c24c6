#!/usr/bin/env python3
"""Reads the routed checks of one unit and fails on any miss or on anything it cannot read."""

import json
import os
import re
import sys

CORNERS = ("WC", "BC")
RULES = ("slew", "capacitance", "fanout")
JUDGED_RULES = ("slew", "capacitance")
NEEDED = ["routed_nets", "unrouted_nets", "instances", "core_area"] + [
    f"{kind}_{corner}" for corner in CORNERS
    for kind in ("setup_wns", "hold_wns", "setup_tns", "hold_tns")] + [
    f"{rule}_{part}" for rule in RULES for part in ("violators_WC", "violators_BC", "violators_all", "limit")]


def fail(message):
    print(f"pnr check: {message}")
    sys.exit(1)


def read_figures(log):
    figures = {}
    for line in log.splitlines():
        match = re.match(r"^figure (\w+) (\S+)\s*$", line)
        if match:
            try:
                figures[match.group(1)] = float(match.group(2))
            except ValueError:
                fail(f"figure {match.group(1)} is not a number: {match.group(2)}")
    missing = [name for name in NEEDED if name not in figures]
    if missing:
        fail("report lacks " + ", ".join(missing))
    return figures


def count_drc(flow, unit):
    # The report lists one block per violation, each opening with "violation type". The route log
    # gives the count after the last pass (DRT-0199). Both must be read, and the larger counts.
    path = os.path.join(flow, "reports", "asap7", unit, "base", "5_route_drc.rpt")
    if not os.path.exists(path):
        fail(f"no DRC report at {path}")
    with open(path) as drc:
        listed = sum(1 for line in drc if line.lstrip().lower().startswith("violation type"))
    log_path = os.path.join(flow, "logs", "asap7", unit, "base", "5_2_route.log")
    if not os.path.exists(log_path):
        fail(f"no route log at {log_path}")
    with open(log_path) as log:
        passes = re.findall(r"DRT-0199\]\s+Number of violations = (\d+)", log.read())
    if not passes:
        fail("route log has no violation count")
    return max(listed, int(passes[-1]))


def rule_misses(figures):
    # sta counts a pin once however many corners it fails at, so its count lies between the
    # largest corner count and their sum. A limit of 1e30 is sta's mark for none at all.
    misses = []
    for rule in RULES:
        counts = [int(figures[f"{rule}_violators_{corner}"]) for corner in CORNERS]
        if not max(counts) <= figures[f"{rule}_violators_all"] <= sum(counts):
            fail(f"max {rule} violators by corner {counts} disagree with the "
                 f"{int(figures[f'{rule}_violators_all'])} of sta")
        if rule not in JUDGED_RULES:
            continue
        if figures[f"{rule}_limit"] >= 1e29:
            fail(f"no max {rule} limit applies")
        misses += [f"{count} max {rule} violators at {corner}"
                   for corner, count in zip(CORNERS, counts) if count]
    return misses


def unconstrained(log):
    # check_setup prints a count line ahead of the list when endpoints are left untimed.
    match = re.search(r"Warning: There (?:is|are) (\d+) unconstrained endpoints?", log)
    return int(match.group(1)) if match else 0


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_check.py UNIT OUT_DIR")
    unit, out_dir = sys.argv[1:]
    log_path = os.path.join(out_dir, "report.log")
    if not os.path.exists(log_path):
        fail(f"no report at {log_path}")
    with open(log_path) as report:
        log = report.read()
    figures = read_figures(log)
    figures["drc"] = count_drc(os.path.join(out_dir, "flow"), unit)
    figures["unconstrained_endpoints"] = unconstrained(log)
    with open(os.path.join(out_dir, "synth", "summary.txt")) as summary:
        match = re.match(r"^\S+: (\d+) cells .*area ([\d.]+) um2", summary.readline())
    if not match:
        fail("synthesis summary has no cell count")
    figures["synth_cells"] = int(match.group(1))
    figures["synth_area"] = float(match.group(2))
    with open(os.path.join(out_dir, "figures.json"), "w") as out:
        json.dump(figures, out, indent=1)

    misses = []
    for corner in CORNERS:
        if figures[f"setup_wns_{corner}"] < 0:
            misses.append(f"setup at {corner} {figures[f'setup_wns_{corner}']:.1f} ps")
        if figures[f"hold_wns_{corner}"] < 0:
            misses.append(f"hold at {corner} {figures[f'hold_wns_{corner}']:.1f} ps")
    if figures["unrouted_nets"]:
        misses.append(f"{int(figures['unrouted_nets'])} nets unrouted")
    if figures["drc"]:
        misses.append(f"{figures['drc']} routing DRC violations")
    if figures["unconstrained_endpoints"]:
        misses.append(f"{figures['unconstrained_endpoints']} unconstrained endpoints")
    misses += rule_misses(figures)

    print(f"{unit}: {int(figures['instances'])} instances, core {figures['core_area']:.1f} um2, "
          f"{int(figures['routed_nets'])} nets routed, {figures['drc']} DRC")
    for corner in CORNERS:
        print(f"  {corner}: setup {figures[f'setup_wns_{corner}']:.1f} ps, "
              f"hold {figures[f'hold_wns_{corner}']:.1f} ps, max slew, capacitance and fanout violators "
              + " ".join(str(int(figures[f"{rule}_violators_{corner}"])) for rule in RULES))
    if misses:
        fail("; ".join(misses))


if __name__ == "__main__":
    main()
