#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A mutant is killed when its test fails at run time, the testbench's cycle
watchdog included, and the same test passes on the unchanged design. A mutant
that does not build, or whose line has changed, is reported as such and counts
as neither. A wall-clock time-out is no kill. A survivor listed in proved.tsv is
proved again by its script in dv/mutants/equiv. The run fails when any mutant
survives without a waiver or a proof that holds, or cannot be run.
"""

import argparse
import os
import pathlib
import queue
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
PROVED = ROOT / "dv" / "mutants" / "proved.tsv"
BUDGET = ROOT / "dv" / "mutants" / "budget.tsv"
WORK = ROOT / "build" / "mutants"
EQUIV = ROOT / "dv" / "mutants" / "equiv"
COPIED = ["Makefile", "rtl", "dv", "tools", ".rules.verible_lint"]
# Inputs of a test: a pass in make test stands for the unchanged design only if it is newer
BASE_INPUTS = ["Makefile", "rtl", "dv", "tools"]
BUILD_ERROR = re.compile(
    r"%Error: Exiting due to|%Error-[A-Z]|: error: |Cannot find file|Can't write file|No such file or directory"
)
# A test's build and run together, with room for a loaded two-core machine
WALL_LIMIT_S = 1800
EQUIV_LIMIT_S = 3600
PROOF_VERDICTS = [
    re.compile(r"^SAT proof finished - no model found: SUCCESS!", re.MULTILINE),
    re.compile(r"^UNSATISFIABLE +Time =", re.MULTILINE),
]

# Estimates for a job missing from budget.tsv
DEFAULT_PEAK_GIB = 4.0
DEFAULT_CPU_S = 300.0
# Memory left to the system and to this script when the budget is read from the machine
RESERVE_GIB = 1.5
SAMPLE_S = 0.5
GIB = 1 << 30


# TABLES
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


def read_budget():
    """Peak memory in GiB and CPU seconds of each job, as measured by earlier runs."""
    budget = {}
    if BUDGET.exists():
        for line in BUDGET.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("job\t"):
                job, peak, cpu = line.split("\t")[:3]
                budget[job] = (float(peak), float(cpu))
    return budget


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


# PROCESS GROUPS AND THEIR MEMORY
class Monitor(threading.Thread):
    """Samples the resident memory of every process group started here, from /proc.

    The sum over a group counts pages that its processes share more than once, so the
    figure is an upper bound.
    """

    def __init__(self):
        super().__init__(daemon=True)
        self.lock = threading.Lock()
        self.peaks = {}
        self.page = os.sysconf("SC_PAGE_SIZE")

    def watch(self, group):
        with self.lock:
            self.peaks[group] = 0

    def forget(self, group):
        with self.lock:
            return self.peaks.pop(group, 0)

    def members(self, group):
        """Live processes of a group. A zombie waits only for its parent to read its status."""
        found = []
        for entry in os.listdir("/proc"):
            if entry.isdigit():
                fields = self.stat(entry)
                if fields and int(fields[2]) == group and fields[0] != "Z":
                    found.append(int(entry))
        return found

    @staticmethod
    def stat(pid):
        try:
            text = pathlib.Path(f"/proc/{pid}/stat").read_text()
        except OSError:
            return None
        return text.rpartition(")")[2].split()

    def run(self):
        while True:
            with self.lock:
                groups = set(self.peaks)
            if groups:
                totals = dict.fromkeys(groups, 0)
                for entry in os.listdir("/proc"):
                    if entry.isdigit():
                        fields = self.stat(entry)
                        if fields and int(fields[2]) in totals:
                            totals[int(fields[2])] += int(fields[21]) * self.page
                with self.lock:
                    for group, total in totals.items():
                        if group in self.peaks:
                            self.peaks[group] = max(self.peaks[group], total)
            time.sleep(SAMPLE_S)


MONITOR = Monitor()
ACTIVE = set()
ACTIVE_LOCK = threading.Lock()


def kill_group(group):
    """End every process of a group: TERM, then KILL for those still there after 10 s."""
    for sig, grace in ((signal.SIGTERM, 10.0), (signal.SIGKILL, 5.0)):
        try:
            os.killpg(group, sig)
        except ProcessLookupError:
            return
        deadline = time.monotonic() + grace
        while time.monotonic() < deadline:
            if not MONITOR.members(group):
                return
            time.sleep(0.2)


def run_group(command, cwd, limit, log_path, **options):
    """Run command in a process group of its own, its output to log_path.

    Returns the exit status (None past limit seconds), wall seconds, CPU seconds and the
    peak resident memory of the group in bytes. Past the limit the whole group is ended,
    so no compiler, simulator or prover of the command is left running.
    """
    start = time.monotonic()
    with open(log_path, "w") as log:
        proc = subprocess.Popen(
            command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT, start_new_session=True, **options
        )
    MONITOR.watch(proc.pid)
    with ACTIVE_LOCK:
        ACTIVE.add(proc.pid)
    code = None
    cpu = 0.0
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid:
            code = os.waitstatus_to_exitcode(status)
            proc.returncode = code
            cpu = usage.ru_utime + usage.ru_stime
            break
        if time.monotonic() - start > limit:
            kill_group(proc.pid)
            _, status, usage = os.wait4(proc.pid, 0)
            proc.returncode = os.waitstatus_to_exitcode(status)
            cpu = usage.ru_utime + usage.ru_stime
            break
        time.sleep(SAMPLE_S)
    # Anything the command left behind in its group goes too.
    kill_group(proc.pid)
    with ACTIVE_LOCK:
        ACTIVE.discard(proc.pid)
    return code, time.monotonic() - start, cpu, MONITOR.forget(proc.pid)


def end_groups():
    with ACTIVE_LOCK:
        groups = list(ACTIVE)
    for group in groups:
        kill_group(group)


def end_all(signum, frame):
    end_groups()
    sys.exit(128 + signum)


# SCHEDULER
class Job:
    def __init__(self, label, peak, cpu, action, done):
        self.label = label
        self.peak = peak  # GiB
        self.cpu = cpu  # s, for the order of start only
        self.action = action
        self.done = done


class Pool:
    """Runs jobs on at most `slots` at once, within `memory` GiB of estimated peaks.

    The longest job that fits starts first. A job larger than the budget runs alone.
    A job's done callback may add more jobs.
    """

    def __init__(self, slots, memory):
        self.slots = slots
        self.memory = memory
        self.pending = []
        self.running = {}
        self.finished = queue.Queue()

    def add(self, job):
        self.pending.append(job)

    def fits(self, job):
        """Room for the job's peak in the budget, and on the machine as it is now.

        The second test matters where other work shares the machine.
        """
        if not self.running:
            return True
        used = sum(other.peak for other in self.running.values())
        if len(self.running) >= self.slots or used + job.peak > self.memory:
            return False
        return job.peak <= memory_available() - RESERVE_GIB

    def start(self, job):
        def work():
            try:
                result = job.action()
            except Exception as error:  # raised again in the main thread
                result = error
            self.finished.put((job, result))

        thread = threading.Thread(target=work, daemon=True)
        self.running[job.label] = job
        thread.start()

    def run(self):
        try:
            self.dispatch()
        finally:
            # A job that crashed leaves the others' groups behind otherwise.
            end_groups()

    def dispatch(self):
        while self.pending or self.running:
            self.pending.sort(key=lambda job: -job.cpu)
            for job in list(self.pending):
                if self.fits(job):
                    self.pending.remove(job)
                    self.start(job)
            try:
                job, result = self.finished.get(timeout=10)
            except queue.Empty:
                continue
            del self.running[job.label]
            if isinstance(result, Exception):
                raise result
            job.done(result)


# JOB LOG
LOG_LOCK = threading.Lock()
MEASURED = {}


def note(label, seconds, cpu, peak, outcome, key=None):
    with LOG_LOCK:
        if key:
            old_peak, old_cpu = MEASURED.get(key, (0.0, 0.0))
            MEASURED[key] = (max(old_peak, peak / GIB), max(old_cpu, cpu))
        path = WORK / "jobs.tsv"
        new = not path.exists()
        with open(path, "a") as log:
            if new:
                log.write("job\twall_s\tcpu_s\tpeak_gib\toutcome\n")
            log.write(f"{label}\t{seconds:.0f}\t{cpu:.0f}\t{peak / GIB:.2f}\t{outcome}\n")
    print(f"{label}\t{seconds:.0f} s, {cpu:.0f} s CPU, {peak / GIB:.2f} GiB\t{outcome}", file=sys.stderr, flush=True)


# COPIES AND RUNS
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


def prepare(row, folder=None):
    copy = copy_tree(folder or row["id"])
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


def run_test(copy, test, label):
    """Exit status and output of one test in a copy, or None past the wall-clock limit."""
    log_path = copy / f"{test}.log"
    # Planted faults need no coverage counts, and the builds are quicker without them.
    command = ["make", "--no-print-directory", "-C", str(copy), test, "COV_VFLAGS="]
    code, seconds, cpu, peak = run_group(command, copy, WALL_LIMIT_S, log_path)
    outcome = "wall-timeout" if code is None else f"exit {code}"
    note(f"{label} {test}", seconds, cpu, peak, outcome, test)
    if code is None:
        return None
    return code, log_path.read_text(errors="replace")


def newest_input():
    newest = 0.0
    for name in BASE_INPUTS:
        source = ROOT / name
        paths = source.rglob("*") if source.is_dir() else [source]
        for path in paths:
            if path.is_file() and "__pycache__" not in path.parts:
                newest = max(newest, path.stat().st_mtime)
    return newest


def passed_in_make_test(test, results):
    """True if make test passed the test in this tree after the last change to its inputs."""
    if results is None:
        return False
    status = results / f"{test}.status"
    if not status.exists() or status.read_text().strip() != "pass":
        return False
    return status.stat().st_mtime > newest_input()


def run_base(test):
    """The test on an unchanged copy."""
    copy = copy_tree("base-" + test)
    outcome = run_test(copy, test, "base")
    if outcome is None:
        return "wall-timeout"
    code, log = outcome
    if code != 0:
        (WORK / f"base-{test}.log").write_text(log)
        return "no-build" if BUILD_ERROR.search(log) else "fails"
    shutil.rmtree(copy)
    return "passes"


def run_one(row):
    copy = prepare(row)
    if copy is None:
        return "line-gone", ""
    try:
        for test in row["tests"]:
            outcome = run_test(copy, test, row["id"])
            if outcome is None:
                return "wall-timeout", test
            code, log = outcome
            if code != 0:
                return ("no-build" if BUILD_ERROR.search(log) else "killed"), test
        return "survived", ""
    finally:
        # The builds of all copies together would fill a small disk; the test logs stay
        shutil.rmtree(copy / "build", ignore_errors=True)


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
    copy = prepare(row, f"{row['id']}-proof")
    if copy is None:
        return "line-gone", script.name, 0.0
    work = copy / "equiv"
    work.mkdir()
    (work / "gold").symlink_to(ROOT)
    (work / "gate").symlink_to(copy)
    command = ["yosys", "-q", "-l", "equiv.log", "-s", str(script)]
    if script.suffix == ".py":
        command = [sys.executable, str(script)]
    # Yosys's abc hangs where TMPDIR is long.
    environment = dict(os.environ, TMPDIR="/tmp")
    code, seconds, cpu, peak = run_group(command, work, EQUIV_LIMIT_S, work / "run.log", env=environment)
    log = (work / "equiv.log").read_text() if (work / "equiv.log").exists() else ""
    if code is None:
        outcome = "proof-timeout"
    elif code == 0 and any(verdict.search(log) for verdict in PROOF_VERDICTS):
        outcome = "proved"
    else:
        outcome = "not-proved"
    note(f"{row['id']} proof", seconds, cpu, peak, outcome, row["id"])
    return outcome, script.name, seconds


def memory_available():
    for line in pathlib.Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) * 1024 / GIB
    raise SystemExit("mutants: no MemAvailable in /proc/meminfo")


def write_budget():
    """The largest peak and CPU time of every test and proof of this run, as budget.tsv reads them."""
    lines = ["# Written by dv/mutants/run.py from the jobs of one run", "job\tpeak_gib\tcpu_s"]
    lines += [f"{key}\t{peak:.2f}\t{cpu:.0f}" for key, (peak, cpu) in sorted(MEASURED.items())]
    (WORK / "budget.tsv").write_text("\n".join(lines) + "\n")


# MAIN
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", default=None, help="only rows in these unit folders")
    parser.add_argument("--ids", nargs="*", default=None, help="only these rows")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--memory", type=float, default=0.0,
                        help="GiB for the jobs together, by default what the machine has free less a reserve")
    parser.add_argument("--base-from", default=None,
                        help="results folder of make test, whose passes stand for the unchanged copies")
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
    budget = read_budget()
    memory = args.memory or max(memory_available() - RESERVE_GIB, 1.0)
    WORK.mkdir(parents=True, exist_ok=True)
    (WORK / "jobs.tsv").unlink(missing_ok=True)
    signal.signal(signal.SIGTERM, end_all)
    signal.signal(signal.SIGINT, end_all)
    MONITOR.start()
    pool = Pool(max(args.jobs, 1), memory)
    print(f"mutants: {args.jobs} jobs within {memory:.1f} GiB", flush=True)

    def estimate(job):
        return budget.get(job, (DEFAULT_PEAK_GIB, DEFAULT_CPU_S))

    if args.equiv:
        rows = [row for row in rows if equiv_script(row["id"])]
        if args.proved:
            rows = [row for row in rows if row["id"] in proved]
        failures = []

        def proof_done(row):
            def done(result):
                outcome, script, seconds = result
                if outcome != "proved":
                    failures.append(row["id"])
                print(f"{row['id']}\t{where(row)}\t{outcome}\t{script} in {seconds:.0f} s", flush=True)
            return done

        for row in rows:
            pool.add(Job(row["id"], *estimate(row["id"]), lambda row=row: prove_one(row), proof_done(row)))
        pool.run()
        write_budget()
        print(f"{len(rows) - len(failures)} passed, {len(failures)} failed")
        return 1 if failures or not rows else 0

    # A fault counts as killed only by a test that passes on the unchanged design. A survivor listed
    # as proved counts only if its proof holds on the design as it is now. The proofs start at
    # once, beside the tests, and the result of a row waits for both.
    results = pathlib.Path(args.base_from) if args.base_from else None
    if results is not None and not results.is_absolute():
        results = ROOT / results
    tests = sorted({test for row in rows for test in row["tests"]})
    base = {}
    tally = {"failures": 0}
    test_outcome = {}
    proof_outcome = {}
    reported = set()
    to_prove = [row for row in rows if row["id"] in proved and equiv_script(row["id"])]

    def report(row):
        ident = row["id"]
        if ident in reported or ident not in test_outcome or (row in to_prove and ident not in proof_outcome):
            return
        reported.add(ident)
        outcome, test = test_outcome[ident]
        note_text = ""
        if outcome == "survived" and ident in waivers:
            note_text = f" (waived: {waivers[ident]})"
        elif outcome == "survived" and row in to_prove:
            proof, script, seconds = proof_outcome[ident]
            test = " ".join(row["tests"])
            note_text = f" ({proof} by {script} in {seconds:.0f} s"
            if proof == "proved":
                note_text += f": {proved[ident]})"
            else:
                note_text += ")"
                tally["failures"] += 1
        elif outcome != "killed":
            tally["failures"] += 1
        elif row in to_prove:
            proof, script, seconds = proof_outcome[ident]
            note_text = f" (listed as proved, {proof} by {script})"
        print(f"{ident}\t{where(row)}\t{outcome}\t{test}{note_text}", flush=True)

    def row_done(row):
        def done(result):
            test_outcome[row["id"]] = result
            report(row)
        return done

    def proof_done(row):
        def done(result):
            proof_outcome[row["id"]] = result
            report(row)
        return done

    def start_rows(test):
        for row in rows:
            if test in row["tests"] and all(base.get(other) == "passes" for other in row["tests"]):
                pool.add(Job(row["id"], *estimate(test), lambda row=row: run_one(row), row_done(row)))

    def base_done(test):
        def done(result):
            base[test] = result
            if result != "passes":
                tally["failures"] += 1
                log = "" if result == "wall-timeout" else f" (log in build/mutants/base-{test}.log)"
                print(f"base\t{test}\t{result} on the unchanged design{log}", flush=True)
                for row in rows:
                    if test in row["tests"]:
                        tally["failures"] += 1
                        test_outcome[row["id"]] = ("not-run", "its test fails on the unchanged design")
                        reported.add(row["id"])
                        print(f"{row['id']}\t{row['file']}:{row['line']}\tnot-run\t"
                              "its test fails on the unchanged design", flush=True)
            else:
                start_rows(test)
        return done

    for row in to_prove:
        pool.add(Job(f"{row['id']} proof", *estimate(row["id"]), lambda row=row: prove_one(row), proof_done(row)))
    for test in tests:
        if passed_in_make_test(test, results):
            print(f"base\t{test}\tpasses in make test on the unchanged tree", flush=True)
            base_done(test)("passes")
        else:
            pool.add(Job(f"base {test}", *estimate(test), lambda test=test: run_base(test), base_done(test)))
    pool.run()
    write_budget()
    print(f"{len(rows) + len(tests) - tally['failures']} passed, {tally['failures']} failed")
    return 1 if tally["failures"] else 0


if __name__ == "__main__":
    sys.exit(main())
