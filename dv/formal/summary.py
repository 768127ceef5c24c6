#!/usr/bin/env python3
"""Verdict of every proof task and simulation run of make formal.

Each task named on the command line as SET:TASK must have left a SymbiYosys work folder
build/formal/SET_TASK whose status file reads PASS. Anything else (a missing folder, FAIL,
UNKNOWN, TIMEOUT, ERROR) fails the run, unless the task is listed in known_failures.tsv, in
which case it must still fail and is reported as known.
"""

import argparse
import pathlib
import re
import sys

HERE = pathlib.Path(__file__).resolve().parent


def sby_options(sby_file, task):
    """Mode and depth of a task, from the options section of its .sby file."""
    options = {}
    section = None
    for line in sby_file.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
            continue
        if section != "options" or not line:
            continue
        if ":" in line.split()[0]:
            prefix, _, line = line.partition(":")
            if task not in prefix.split():
                continue
        key, _, value = line.strip().partition(" ")
        options[key] = value.strip()
    mode = options.get("mode", "?")
    depth = options.get("depth", "20")
    return mode, (f"k={depth}" if mode == "prove" else f"{depth} steps")


def verdict(work):
    status = work / "status"
    if not status.exists():
        return "MISSING", ""
    words = status.read_text().split()
    result = words[0] if words else "EMPTY"
    how = ""
    log = work / "logfile.txt"
    if log.exists():
        text = log.read_text()
        if "successful proof by k-induction" in text:
            how = "k-induction"
        elif re.search(r"engine_\d+ \(abc pdr\) returned pass", text):
            how = "pdr"
        elif result == "PASS":
            how = "bounded"
        failed = re.findall(r"failed assertion (\S+)", text)
        if failed:
            how = "failed " + ", ".join(sorted(set(failed)))
    return result, how


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("tasks", nargs="+")
    args = parser.parse_args()

    known = {}
    listed = HERE / "known_failures.tsv"
    if listed.exists():
        for line in listed.read_text().splitlines():
            if line and not line.startswith("#"):
                name, reason = line.split("\t", 1)
                known[name] = reason

    failures = 0
    print(f"{'task':24} {'mode':6} {'depth':>9}  verdict")
    for name in args.tasks:
        sby_set, _, task = name.partition(":")
        mode, depth = sby_options(HERE / f"{sby_set}.sby", task)
        result, how = verdict(pathlib.Path(args.work) / f"{sby_set}_{task}")
        note = f"{result} {how}".strip()
        if name in known:
            if result in ("FAIL", "UNKNOWN"):
                note += " (known failure)"
            else:
                note += " (listed as a known failure but did not fail)"
                failures += 1
        elif result != "PASS":
            failures += 1
        print(f"{name:24} {mode:6} {depth:>9}  {note}")
    print(f"{len(args.tasks) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
