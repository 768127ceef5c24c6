#!/usr/bin/env python3
"""Prints one line per unit of make pnr from the steps, figures and stamp each unit left behind."""

import json
import os
import sys

STEPS = ("synth", "layout", "report", "equiv", "gates")
FIGURES = ("synth_cells", "synth_area", "setup_wns_WC", "setup_tns_WC", "hold_wns_WC", "setup_wns_BC",
           "hold_wns_BC", "slew_violators_WC", "capacitance_violators_WC", "slew_violators_BC",
           "capacitance_violators_BC", "fanout_violators_all", "drc")


def read_unit(pnr_dir, unit):
    # A unit counts as complete only with every step recorded and every figure present.
    problems = []
    steps = {}
    steps_path = os.path.join(pnr_dir, unit, "steps.txt")
    if os.path.exists(steps_path):
        with open(steps_path) as record:
            for line in record:
                name, _, verdict = line.strip().partition(" ")
                if name not in STEPS or not verdict:
                    problems.append(f"unreadable step line '{line.strip()}'")
                steps[name] = verdict
    else:
        problems.append("no steps.txt")
    problems += [f"step {step} not recorded" for step in STEPS if step not in steps]
    figures = {}
    figures_path = os.path.join(pnr_dir, unit, "figures.json")
    if os.path.exists(figures_path):
        with open(figures_path) as record:
            figures = json.load(record)
        problems += [f"figure {name} missing" for name in FIGURES if name not in figures]
    else:
        problems.append("no figures.json")
    stamp = read_word(os.path.join(pnr_dir, unit, "stamp.txt"), 1)
    wall = read_word(os.path.join(pnr_dir, unit, "wall.txt"), 0)
    if stamp is None:
        problems.append("no stamp")
    if wall is None or not wall.isdigit():
        problems.append("no wall time")
    reused = os.path.exists(os.path.join(pnr_dir, unit, "reused"))
    return steps, figures, stamp, wall, reused, problems


def read_word(path, index):
    if not os.path.exists(path):
        return None
    with open(path) as record:
        words = record.read().split()
    return words[index] if len(words) > index else None


def main():
    # With --passed, only the exit code counts: 0 when the unit is complete and every step passed.
    passed_only = len(sys.argv) > 1 and sys.argv[1] == "--passed"
    arguments = sys.argv[2:] if passed_only else sys.argv[1:]
    if len(arguments) < 2:
        sys.exit("usage: pnr_summary.py [--passed] PNR_DIR UNIT..")
    pnr_dir, units = arguments[0], arguments[1:]
    print(f"{'unit':18} {'cells':>7} {'area':>8} {'WC setup':>9} {'WC TNS':>8} {'WC hold':>8} {'BC setup':>9} "
          f"{'BC hold':>8} {'slew WC/BC':>10} {'cap WC/BC':>10} {'fanout':>6} {'DRC':>4} {'wall':>6}  result")
    incomplete = []
    for unit in units:
        steps, figures, stamp, wall, reused, problems = read_unit(pnr_dir, unit)
        failed = [step for step in STEPS if step in steps and steps[step] != "pass"]

        def show(name, form="{:.1f}"):
            return form.format(figures[name]) if name in figures else "-"

        def both(rule):
            return "/".join(show(f"{rule}_violators_{corner}", "{:.0f}") for corner in ("WC", "BC"))

        result = f"failed {', '.join(failed)}" if failed else "passed"
        if stamp:
            result += f", reused, stamp of {stamp}" if reused else f", stamp of {stamp}"
        minutes = f"{int(wall) / 60:.1f}m" if wall and wall.isdigit() else "-"
        print(f"{unit:18} {show('synth_cells', '{:d}'):>7} {show('synth_area'):>8} "
              f"{show('setup_wns_WC'):>9} {show('setup_tns_WC'):>8} {show('hold_wns_WC'):>8} "
              f"{show('setup_wns_BC'):>9} {show('hold_wns_BC'):>8} {both('slew'):>10} {both('capacitance'):>10} "
              f"{show('fanout_violators_all', '{:.0f}'):>6} {show('drc', '{:d}'):>4} {minutes:>6}  {result}")
        if failed:
            problems.append("failed " + ", ".join(f"{step} ({steps[step]})" for step in failed))
        if problems:
            incomplete.append(f"{unit}: " + ", ".join(problems))
    for line in incomplete:
        print(f"pnr summary: {line}")
    if incomplete:
        sys.exit(1)


if __name__ == "__main__":
    main()
