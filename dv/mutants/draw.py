#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table.

Candidate lines are taken from the unit folders given on the command line.
shuf picks the lines, with a fixed random source, so a draw is repeatable.
Each picked line gets the first operator of the fixed list that applies to
it. Half of the draw comes from control lines and half from data lines.
Rows already in the table are kept, and a later draw only adds rows.
"""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

# Unit folder and the test that must catch a fault in it
UNIT_TESTS = {
    "rtl/common": "test-common-fifo test-common-arb test-common-ram test-common-secded",
    "rtl/dir": "test-dir-slice",
    "rtl/trk": "test-req-tracker",
    "rtl/snp": "test-snoop-engine",
    "rtl/rcl": "test-recall-engine",
    "rtl/fab": "test-fabric-port",
    "rtl/lb": "test-line-buffer",
    "rtl/xbar": "test-slice-xbar",
    "rtl/regs": "test-regs",
    "rtl/ras": "test-ras",
    "rtl/fence": "test-fence-engine",
    "rtl/atm": "test-atm-unit",
}

# Files whose faults another test catches first, before their folder's test
FILE_TESTS = {
    "rtl/atm/rpf_atm_alu.sv": "test-atm-fpu",
    "rtl/atm/rpf_atm_fpadd.sv": "test-atm-fpu",
}


def test_of(unit, rel):
    for prefix, test in FILE_TESTS.items():
        if rel == prefix or (prefix.endswith(".sv") and rel.startswith(prefix[: -len(".sv")] + "_")):
            return test
    return UNIT_TESTS[unit]


def changed_lines(since, unit_dirs):
    """Lines of the unit folders added or changed since a commit, as file and line pairs."""
    diff = subprocess.run(
        ["git", "-C", str(ROOT), "diff", "-U0", since, "--", *unit_dirs],
        capture_output=True,
        text=True,
        check=True,
    ).stdout
    lines = set()
    current = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            current = text[len("+++ b/"):] if text != "+++ /dev/null" else None
        elif text.startswith("@@") and current:
            added = text.split("+", 1)[1].split(" ", 1)[0]
            start, _, count = added.partition(",")
            for number in range(int(start), int(start) + int(count or 1)):
                lines.add((current, number))
    return lines

# Fixed operator list, tried in this order
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![->=])>(?![>=])", ">="),
    ("le-to-lt", r"(?<!<)<=(?=\s*[^\s])", "<"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![->:])", "+"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~(?![&|^])", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|grant|credit|hold|pending|done|head|"
    r"\bif\b|\bcase\b|_nxt|enable|alloc|free|lost|wait|stall|req\b"
)

# A typed declaration, whose widths are not logic to mutate
DECLARATION = re.compile(r"^\s*[A-Za-z_]\w*(_t|_e)\s*(\[|[A-Za-z_])")

# The left-hand side of a nonblocking assignment, so its <= is no compare
NONBLOCKING = re.compile(r"^\s*[A-Za-z_][\w.]*(\s*\[[^\]]*\])*(\.[\w]+)*\s*$")

SKIP_LINE = re.compile(
    r"^\s*(//|\*|/\*)|assert|assume|cover|property|\$|\|->|\|=>|"
    r"^\s*(input|output|inout|logic|localparam|parameter|typedef|import|module|"
    r"endmodule|function|endfunction|package|endpackage|genvar|`)"
)


def candidates(unit_dirs):
    rows = []
    for unit in unit_dirs:
        for path in sorted((ROOT / unit).glob("*.sv")):
            if path.name.endswith("_pkg.sv"):
                continue
            rel = path.relative_to(ROOT).as_posix()
            in_assertions = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if re.search(r"//\s*ASSERTIONS", text):
                    in_assertions = True
                if in_assertions or SKIP_LINE.search(text):
                    continue
                code = text.split("//", 1)[0]
                if DECLARATION.search(code):
                    continue
                for name, pattern, replacement in OPERATORS:
                    match = re.search(pattern, code)
                    if match and name == "le-to-lt" and NONBLOCKING.match(code[: match.start()]):
                        continue
                    if match:
                        new = code[: match.start()] + replacement + code[match.end():]
                        kind = "control" if CONTROL_WORDS.search(code) else "data"
                        rows.append((unit, rel, number, kind, name, code.strip(), new.strip()))
                        break
    return rows


def shuf_pick(lines, count, seed):
    if count <= 0 or not lines:
        return []
    source = subprocess.run(
        ["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt", "-pbkdf2"],
        input=b"\0" * 65536,
        capture_output=True,
        check=True,
    ).stdout
    source_path = ROOT / "build" / "mutants" / f"random-{seed}"
    source_path.parent.mkdir(parents=True, exist_ok=True)
    source_path.write_bytes(source)
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source_path}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    ).stdout.splitlines()
    return picked


def read_table():
    if not TABLE.exists():
        return []
    return [
        line.split("\t")
        for line in TABLE.read_text().splitlines()
        if line and not line.startswith("#") and not line.startswith("id\t")
    ]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--changed-since", default=None, help="only lines added or changed since this commit")
    parser.add_argument("units", nargs="+", help="unit folders, e.g. rtl/dir")
    args = parser.parse_args()

    existing = read_table()
    taken = {(row[1], row[2]) for row in existing}
    pool = [row for row in candidates(args.units) if (row[1], str(row[2])) not in taken]
    if args.changed_since:
        changed = changed_lines(args.changed_since, args.units)
        pool = [row for row in pool if (row[1], row[2]) in changed]
    control = [f"{row[1]}:{row[2]}" for row in pool if row[3] == "control"]
    data = [f"{row[1]}:{row[2]}" for row in pool if row[3] == "data"]
    picked = shuf_pick(control, args.count - args.count // 2, args.seed + "-control")
    picked += shuf_pick(data, args.count // 2, args.seed + "-data")
    if len(picked) < args.count:
        sys.exit(f"draw: only {len(picked)} candidate lines for {args.count} rows")

    by_key = {f"{row[1]}:{row[2]}": row for row in pool}
    # Rows that left the table keep their ids, so numbering goes on from the highest id.
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    lines = []
    if not TABLE.exists():
        lines.append("# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL.")
        lines.append("# Drawn by dv/mutants/draw.py; a row leaves only if it does not build or its line is gone.")
        lines.append("id\tfile\tline\tclass\toperator\told\tnew\ttest")
    for key in picked:
        unit, rel, number, kind, name, old, new = by_key[key]
        lines.append(f"M{next_id:02d}\t{rel}\t{number}\t{kind}\t{name}\t{old}\t{new}\t{test_of(unit, rel)}")
        next_id += 1
    with TABLE.open("a") as table:
        table.write("\n".join(lines) + "\n")
    print(f"draw: added {len(picked)} rows to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
