#!/usr/bin/env python3
"""Copy RTL files for the proofs without their concurrent assertions.

The front end takes a clocked assertion of one expression only, and refuses some of those too (an
array compared inside one), so every assert property is dropped from the copy. The properties of
dv/formal restate what the proofs need, and the dropped assertions still run in simulation.
The front end has no $isunknown, $onehot or $onehot0 either. A proof has two states only, so
$isunknown becomes 0, and the other two are spelled out with the same meaning. Every other line
is copied unchanged.
"""

import pathlib
import re
import sys

START = re.compile(r"^\s*(\w+\s*:\s*)?assert\s+property\b")
LABEL = re.compile(r"^\s*\w+\s*:\s*$")
ISUNKNOWN = re.compile(r"\$isunknown\([^()]*\)")
ONEHOT0 = re.compile(r"\$onehot0\(([^()]*)\)")
ONEHOT = re.compile(r"\$onehot\(([^()]*)\)")


def statement_end(lines, first):
    """Index of the line that closes the assertion starting at line first."""
    depth = 0
    for number in range(first, len(lines)):
        code = lines[number].partition("//")[0]
        for char in code:
            if char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
            elif char == ";" and depth == 0:
                return number
    raise SystemExit(f"strip_sva: unterminated assertion at line {first + 1}")


def strip(text):
    lines = text.split("\n")
    kept = []
    dropped = 0
    number = 0
    while number < len(lines):
        line = lines[number]
        label_only = LABEL.match(line) and number + 1 < len(lines) and START.match(lines[number + 1])
        first = number + 1 if label_only else number
        if START.match(lines[first]):
            last = statement_end(lines, first)
            dropped += 1
            kept.extend([""] * (last + 1 - number))
            number = last + 1
            continue
        kept.append(line)
        number += 1
    text = "\n".join(kept)
    text = ISUNKNOWN.sub("1'b0", text)
    text = ONEHOT0.sub(lambda match: f"((({match[1]}) & (({match[1]}) - 1'b1)) == '0)", text)
    text = ONEHOT.sub(
        lambda match: f"((({match[1]}) != '0) && ((({match[1]}) & (({match[1]}) - 1'b1)) == '0))", text
    )
    return text, dropped


def main():
    if len(sys.argv) < 3:
        raise SystemExit("usage: strip_sva.py OUT_DIR FILE...")
    out_dir = pathlib.Path(sys.argv[1])
    for name in sys.argv[2:]:
        source = pathlib.Path(name)
        text, dropped = strip(source.read_text())
        target = out_dir / source
        target.parent.mkdir(parents=True, exist_ok=True)
        target.write_text(text)
        if dropped:
            print(f"strip_sva: {source}: {dropped} concurrent assertions left to simulation")


if __name__ == "__main__":
    main()
