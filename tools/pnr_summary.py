#!/usr/bin/env python3
"""Prints one line per unit of make pnr from the steps and figures each unit left behind."""

import json
import os
import sys

STEPS = ("synth", "layout", "report", "equiv", "gates")
FIGURES = ("synth_cells", "synth_area", "setup_wns_WC", "setup_tns_WC", "hold_wns_WC", "setup_wns_BC",
           "hold_wns_BC", "drc")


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
    return steps, figures, problems


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_summary.py PNR_DIR UNIT..")
    pnr_dir, units = sys.argv[1], sys.argv[2:]
    print(f"{'unit':18} {'cells':>7} {'area':>8} {'WC setup':>9} {'WC TNS':>8} {'WC hold':>8} {'BC setup':>9} "
          f"{'BC hold':>8} {'DRC':>4}  steps")
    incomplete = []
    for unit in units:
        steps, figures, problems = read_unit(pnr_dir, unit)

        def show(name, form="{:.1f}"):
            return form.format(figures[name]) if name in figures else "-"

        verdicts = " ".join(f"{step}:{steps.get(step, 'not-run')}" for step in STEPS)
        print(f"{unit:18} {show('synth_cells', '{:d}'):>7} {show('synth_area'):>8} "
              f"{show('setup_wns_WC'):>9} {show('setup_tns_WC'):>8} {show('hold_wns_WC'):>8} "
              f"{show('setup_wns_BC'):>9} {show('hold_wns_BC'):>8} {show('drc', '{:d}'):>4}  {verdicts}")
        if problems:
            incomplete.append(f"{unit}: " + ", ".join(problems))
    for line in incomplete:
        print(f"pnr summary: {line}")
    if incomplete:
        sys.exit(1)


if __name__ == "__main__":
    main()
