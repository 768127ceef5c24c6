"""One-step equivalence of a planted fault's copy with the original, for the proof scripts here.

The module that holds the row's line is read from both copies, flattened, with its registers
turned into inputs and outputs of equal name. The miter then compares the outputs and the next
state of both copies from every register state.

Undriven nets, such as the read of an array past its last element, become undefined in both
copies. Left undriven, each copy would read a free value of its own there, and the proof would
fail on a difference that the design cannot show. Every undefined value, the faulty copy's reads
past the end of an array included, is then taken as 0, and the copies are compared bit for bit.
The two-valued miter goes to ABC, which needs a third of the memory of Yosys's sat with undefined
values and finishes where that sat did not within half an hour.
"""

import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
import run  # noqa: E402

# Both copies are read from the simulation file list, so a split of a unit needs no edit here.
FILE_LIST = "rtl/rpf_sim.f"
MODULE = re.compile(r"^\s*module\s+(\w+)")


def row_of(ident):
    rows = [row for row in run.read_rows() if row["id"] == ident]
    if not rows:
        raise SystemExit(f"{ident}: no such row in the mutant table")
    return rows[0]


def module_of(ident):
    """File and module that hold the row's line in the original."""
    row = row_of(ident)
    path = pathlib.Path("gold") / row["file"]
    lines = path.read_text().split("\n")
    number = run.locate(lines, row)
    if number is None:
        raise SystemExit(f"{ident}: line gone from {row['file']}")
    names = [MODULE.match(text)[1] for text in lines[:number] if MODULE.match(text)]
    if not names:
        raise SystemExit(f"{ident}: no module above line {number} of {row['file']}")
    return row["file"], names[-1], number


def flatten(side, top, folder=None):
    """Commands that read one copy, from its folder or `side`, flattened as module `side`."""
    return [
        f"read_slang --ignore-assertions --top {top} -F {folder or side}/{FILE_LIST}",
        f"prep -flatten -top {top}",
        "memory_map",
        "setundef -undriven -undef",
        "setundef -zero",
        "opt_clean",
        f"rename {top} {side}",
    ]


def run_yosys(ident, script, log=None):
    command = ["yosys", "-q", "-s", script]
    if log:
        command[2:2] = ["-l", log]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stderr.write(result.stdout[-4000:] + result.stderr[-4000:])
        raise SystemExit(f"{ident}: yosys failed on {script}")


def prove(ident):
    """Run in a folder holding the original under gold/ and the faulty copy under gate/."""
    file, top, number = module_of(ident)
    print(f"{ident}: {top} of {file}, line {number}", flush=True)
    lines = flatten("gold", top) + ["design -save gold", "design -reset"] + flatten("gate", top) + [
        "design -copy-from gold -as gold gold",
        # A register that drives one field of a wider net is everted only once the net is split.
        "splitnets -driver",
        "expose -evert-dff gold/t:*ff* gate/t:*ff*",
        "opt_clean",
        "miter -equiv -flatten gold gate miter",
    ]
    prove_aig(ident, lines, "miter")


def prove_aig(ident, lines, miter):
    """Prove that output trigger of the two-valued miter can never be 1, with ABC.

    lines read the miter module into Yosys. Its logic is mapped to an and-inverter graph,
    and ABC's iprove merges the equal nodes of the two copies before it calls its SAT solver,
    which is far faster on such a miter than Yosys's own sat. The verdict goes to equiv.log.
    """
    script = lines + [
        f"hierarchy -top {miter}",
        "flatten",
        "opt -fast",
        "techmap",
        "opt -fast",
        "aigmap",
        "opt_clean",
        f"write_aiger -zinit {miter}.aig",
    ]
    pathlib.Path("aig.ys").write_text("\n".join(script) + "\n")
    run_yosys(ident, "aig.ys")
    result = subprocess.run(
        ["yosys-abc", "-c", f"read_aiger {miter}.aig; print_stats; strash; iprove"],
        capture_output=True,
        text=True,
    )
    pathlib.Path("equiv.log").write_text(result.stdout + result.stderr)
    verdicts = [line.split()[0] for line in result.stdout.splitlines() if "Time =" in line]
    if result.returncode != 0 or verdicts != ["UNSATISFIABLE"]:
        raise SystemExit(f"{ident}: not proved, ABC gave {verdicts or 'no verdict'}")
