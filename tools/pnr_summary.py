#!/usr/bin/env python3
"""Prints one line per unit of make pnr from the steps and figures each unit left behind."""

import json
import os
import sys

STEPS = ("synth", "layout", "report", "equiv", "gates")


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_summary.py PNR_DIR UNIT..")
    pnr_dir, units = sys.argv[1], sys.argv[2:]
    print(f"{'unit':18} {'cells':>7} {'area':>8} {'WC setup':>9} {'WC hold':>8} {'BC setup':>9} "
          f"{'BC hold':>8} {'DRC':>4}  steps")
    for unit in units:
        steps = {}
        steps_path = os.path.join(pnr_dir, unit, "steps.txt")
        if os.path.exists(steps_path):
            with open(steps_path) as record:
                for line in record:
                    name, _, verdict = line.strip().partition(" ")
                    steps[name] = verdict
        figures = {}
        figures_path = os.path.join(pnr_dir, unit, "figures.json")
        if os.path.exists(figures_path):
            with open(figures_path) as record:
                figures = json.load(record)

        def show(name, form="{:.1f}"):
            return form.format(figures[name]) if name in figures else "-"

        verdicts = " ".join(f"{step}:{steps.get(step, 'not-run')}" for step in STEPS)
        print(f"{unit:18} {show('synth_cells', '{:d}'):>7} {show('synth_area'):>8} "
              f"{show('setup_wns_WC'):>9} {show('hold_wns_WC'):>8} {show('setup_wns_BC'):>9} "
              f"{show('hold_wns_BC'):>8} {show('drc', '{:d}'):>4}  {verdicts}")


if __name__ == "__main__":
    main()
