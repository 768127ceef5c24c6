#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A mutant is killed when its test fails at run time, the testbench's cycle
watchdog included, and the same test passes on an unchanged copy, which runs
first. A mutant that does not build, or whose line has changed,
is reported as such and counts as neither. A wall-clock time-out is no kill.
A survivor listed in proved.tsv is proved again by its script in dv/mutants/equiv.
The run fails when any mutant survives without a waiver or a proof that holds,
or cannot be run.
"""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
PROVED = ROOT / "dv" / "mutants" / "proved.tsv"
WORK = ROOT / "build" / "mutants"
EQUIV = ROOT / "dv" / "mutants" / "equiv"
COPIED = ["Makefile", "rtl", "dv", "tools", ".rules.verible_lint"]
BUILD_ERROR = re.compile(
    r"%Error: Exiting due to|%Error-[A-Z]|: error: |Cannot find file|Can't write file|No such file or directory"
)
# A test's build and run together. The directory slice's test took over 600 s on two
# loaded cores.
WALL_LIMIT_S = 1800
EQUIV_LIMIT_S = 3600
PROOF_VERDICTS = [
    re.compile(r"^SAT proof finished - no model found: SUCCESS!", re.MULTILINE),
    re.compile(r"^UNSATISFIABLE +Time =", re.MULTILINE),
]


def where(row):
    """File and line of a row, and the line its code was found at if edits moved it."""
    moved = row.get("at", row["line"])
    return f"{row['file']}:{row['line']}" + (f" (now line {moved})" if moved != row["line"] else "")


def read_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        ident, rel, number, kind, operator, old, new, tests = line.split("\t")
        rows.append(
            dict(id=ident, file=rel, line=int(number), kind=kind, old=old, new=new, tests=tests.split())
        )
    return rows


def read_waivers(table=WAIVERS):
    if not table.exists():
        return {}
    waivers = {}
    for line in table.read_text().splitlines():
        if line and not line.startswith("#"):
            ident, reason = line.split("\t", 1)
            waivers[ident] = reason
    return waivers


def locate(lines, row):
    """The line of the row, or the nearest line with the same code if edits moved it."""
    def code_of(text):
        return text.partition("//")[0].strip()

    if row["line"] <= len(lines) and code_of(lines[row["line"] - 1]) == row["old"]:
        return row["line"]
    matches = [number for number, text in enumerate(lines, start=1) if code_of(text) == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda number: abs(number - row["line"]))


def copy_tree(folder):
    copy = WORK / folder
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    # The unit test recipes expect the build folder that the top Makefile creates.
    (copy / "build").mkdir()
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, copy / name)
        elif source.exists():
            shutil.copy2(source, copy / name)
    return copy


def prepare(row):
    copy = copy_tree(row["id"])
    target = copy / row["file"]
    lines = target.read_text().split("\n")
    number = locate(lines, row)
    if number is None:
        return None
    row["at"] = number
    text = lines[number - 1]
    code, sep, comment = text.partition("//")
    indent = code[: len(code) - len(code.lstrip())]
    lines[number - 1] = indent + row["new"] + (" " + sep + comment if sep else "")
    target.write_text("\n".join(lines))
    return copy


def run_test(copy, test):
    """Exit status and output of one test in a copy, or None past the wall-clock limit."""
    start = time.monotonic()
    try:
        result = subprocess.run(
            # Planted faults need no coverage counts, and the builds are quicker without them.
            ["make", "--no-print-directory", "-C", str(copy), test, "COV_VFLAGS="],
            capture_output=True,
            text=True,
            timeout=WALL_LIMIT_S,
        )
    except subprocess.TimeoutExpired:
        return None
    seconds = time.monotonic() - start
    print(f"{copy.name}\t{test}\t{seconds:.0f} s", file=sys.stderr, flush=True)
    return result.returncode, result.stdout + result.stderr


def run_base(test):
    """The test on an unchanged copy. Its build also fills the compiler cache for the faults."""
    copy = copy_tree("base-" + test)
    outcome = run_test(copy, test)
    if outcome is None:
        return test, "wall-timeout"
    code, log = outcome
    if code != 0:
        (WORK / f"base-{test}.log").write_text(log)
        return test, "no-build" if BUILD_ERROR.search(log) else "fails"
    shutil.rmtree(copy)
    return test, "passes"


def run_one(row):
    copy = prepare(row)
    if copy is None:
        return row, "line-gone", ""
    for test in row["tests"]:
        outcome = run_test(copy, test)
        if outcome is None:
            return row, "wall-timeout", test
        code, log = outcome
        if code != 0:
            return row, "no-build" if BUILD_ERROR.search(log) else "killed", test
    return row, "survived", ""


def equiv_script(ident):
    """The row's proof script, a Yosys script or a Python script that runs Yosys, if any."""
    for suffix in (".ys", ".py"):
        if (EQUIV / f"{ident}{suffix}").exists():
            return EQUIV / f"{ident}{suffix}"
    return None


def prove_one(row):
    """Equivalence of the original and the faulty copy by the row's script.

    The script reads the original under gold/ and the faulty copy under gate/ of its work folder,
    and its last step, Yosys's sat or ABC's iprove, writes equiv.log there. Only a script that runs
    to its end counts: its last command fails unless the proof holds.
    """
    script = equiv_script(row["id"])
    copy = prepare(row)
    if copy is None:
        return row, "line-gone", ""
    work = copy / "equiv"
    work.mkdir()
    (work / "gold").symlink_to(ROOT)
    (work / "gate").symlink_to(copy)
    try:
        command = ["yosys", "-q", "-l", "equiv.log", "-s", str(script)]
        if script.suffix == ".py":
            command = [sys.executable, str(script)]
        result = subprocess.run(
            command,
            cwd=work,
            capture_output=True,
            text=True,
            timeout=EQUIV_LIMIT_S,
        )
    except subprocess.TimeoutExpired:
        return row, "proof-timeout", script.name
    log = (work / "equiv.log").read_text() if (work / "equiv.log").exists() else ""
    proved = result.returncode == 0 and any(verdict.search(log) for verdict in PROOF_VERDICTS)
    return row, "proved" if proved else "not-proved", script.name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", default=None, help="only rows in these unit folders")
    parser.add_argument("--ids", nargs="*", default=None, help="only these rows")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--equiv", action="store_true", help="run the equivalence proofs of dv/mutants/equiv")
    parser.add_argument("--proved", action="store_true", help="with --equiv, only the rows of proved.tsv")
    args = parser.parse_args()

    rows = read_rows()
    if args.units:
        rows = [row for row in rows if any(row["file"].startswith(unit + "/") for unit in args.units)]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("mutants: no rows selected")
        return 1
    waivers = read_waivers()
    proved = read_waivers(PROVED)

    if args.equiv:
        rows = [row for row in rows if equiv_script(row["id"])]
        if args.proved:
            rows = [row for row in rows if row["id"] in proved]
        failures = 0
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for row, outcome, script in pool.map(prove_one, rows):
                failures += outcome != "proved"
                print(f"{row['id']}\t{where(row)}\t{outcome}\t{script}")
        print(f"{len(rows) - failures} passed, {failures} failed")
        return 1 if failures or not rows else 0

    # A fault counts as killed only by a test that passes on the unchanged design.
    failures = 0
    tests = sorted({test for row in rows for test in row["tests"]})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        base = dict(pool.map(run_base, tests))
    for test in tests:
        if base[test] != "passes":
            failures += 1
            log = "" if base[test] == "wall-timeout" else f" (log in build/mutants/base-{test}.log)"
            print(f"base\t{test}\t{base[test]} on the unchanged design{log}")
    rows_run = [row for row in rows if all(base[test] == "passes" for test in row["tests"])]
    for row in rows:
        if row not in rows_run:
            failures += 1
            print(f"{row['id']}\t{row['file']}:{row['line']}\tnot-run\tits test fails on the unchanged design")

    to_prove = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, test in pool.map(run_one, rows_run):
            note = ""
            if outcome == "survived" and row["id"] in waivers:
                note = f" (waived: {waivers[row['id']]})"
            elif outcome == "survived" and row["id"] in proved and equiv_script(row["id"]):
                to_prove.append((row, " ".join(row["tests"])))
                continue
            elif outcome != "killed":
                failures += 1
            print(f"{row['id']}\t{where(row)}\t{outcome}\t{test}{note}", flush=True)

    # A survivor listed as proved counts only if its proof holds on the design as it is now. The
    # proofs run one at a time, because each takes several gigabytes.
    for row, test in to_prove:
        start = time.monotonic()
        _, proof, script = prove_one(row)
        seconds = time.monotonic() - start
        note = f"{proof} by {script} in {seconds:.0f} s"
        if proof == "proved":
            note += f": {proved[row['id']]}"
        else:
            failures += 1
        print(f"{row['id']}\t{where(row)}\tsurvived\t{test} ({note})", flush=True)
    print(f"{len(rows) + len(tests) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
