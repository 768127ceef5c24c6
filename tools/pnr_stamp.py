#!/usr/bin/env python3
"""Prints the stamp of one unit's layout and the commit it is taken on."""

import hashlib
import re
import subprocess
import sys

VERSION_COMMANDS = (["gatesyn", "--version"], ["laypnr", "-version"], ["poppy", "--version"],
                    ["eqcheck", "--version"])
UNIT_CONDITION = re.compile(r"^if(n?)eq\s*\(\$\(PNR_UNIT\),\s*(\w+)\)\s*$")


def unit_config(path, unit):
    # Comments and the settings of other units are left out, so that a margin given to one unit
    # leaves the stamps of the others as they were. Any other conditional is kept whole.
    kept = []
    active = [True]
    with open(path) as config:
        for line in config:
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = UNIT_CONDITION.match(text)
            if match:
                applies = (match.group(2) == unit) != bool(match.group(1))
                active.append(active[-1] and applies)
                continue
            if text.startswith(("ifeq", "ifneq", "ifdef", "ifndef")):
                active.append(active[-1])
            elif text == "else" and len(active) > 1:
                active[-1] = active[-2] and not active[-1]
                continue
            elif text == "endif" and len(active) > 1:
                active.pop()
                continue
            if active[-1]:
                kept.append(text)
    return "\n".join(kept)


def tool_versions():
    lines = []
    for command in VERSION_COMMANDS:
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0 or not result.stdout.strip():
            sys.exit(f"pnr stamp: '{' '.join(command)}' gave no version")
        lines.append(result.stdout.strip())
    return "\n".join(lines)


def commit(files):
    head = subprocess.run(["git", "rev-parse", "--short=7", "HEAD"], capture_output=True, text=True)
    if head.returncode != 0:
        sys.exit("pnr stamp: no git commit")
    changed = subprocess.run(["git", "status", "--porcelain", "--"] + files, capture_output=True, text=True)
    return head.stdout.strip() + ("-modified" if changed.stdout.strip() else "")


def main():
    if len(sys.argv) < 5:
        sys.exit("usage: pnr_stamp.py UNIT LAYOUT_CONFIG FLOW_MAKEFILE FILE..")
    unit, config, flow_makefile = sys.argv[1:4]
    files = sorted(set(sys.argv[4:]))
    digest = hashlib.sha256()
    digest.update(f"unit {unit}\n".encode())
    digest.update(unit_config(config, unit).encode())
    digest.update(tool_versions().encode())
    for path in [flow_makefile] + files:
        try:
            with open(path, "rb") as source:
                content = source.read()
        except OSError as error:
            sys.exit(f"pnr stamp: cannot read {path}: {error.strerror}")
        digest.update(f"\n{path} ".encode() + hashlib.sha256(content).hexdigest().encode())
    print(digest.hexdigest()[:16], commit([config] + files))


if __name__ == "__main__":
    main()
