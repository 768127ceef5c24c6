#!/usr/bin/env python3
"""Equivalence of M24 in the recall engine with the original, by induction over a relation.

M24 makes every command to a recall entry set the held state of its granules to U. Only a
release differs from the original, and a release frees the entry, so the two copies part only in
the held states of free entries. The relation is equality of every register except the held
states (gst_r) of free entries. The proof reads both copies flattened with their registers turned
into inputs and outputs, as the scripts beside this one do, and checks one step from every pair of
related states: the faulty copy reads its free entries' held states from inputs of their own, the
outputs must match, and the next states must match except the held states of entries that are
free in the next state. An undefined bit of the original matches anything. Commands carry one of
the seven codes the directory sends: under the unused code 7 the faulty copy would set a live
entry's granules to U. Run in a folder holding the original under gold/ and the faulty copy under gate/; the
last step writes equiv.log.
"""

import pathlib
import re
import subprocess
import sys

SOURCES = [
    "rtl/pkg/rpf_pkg.sv",
    "rtl/pkg/rpf_core_pkg.sv",
    "rtl/common/rpf_pick_first.sv",
    "rtl/common/rpf_rr_arb.sv",
    "rtl/common/rpf_fifo.sv",
    "rtl/rcl/rpf_rcl_pkg.sv",
    "rtl/rcl/rpf_rcl_lines.sv",
    "rtl/rcl/rpf_rcl_issue.sv",
    "rtl/rcl/rpf_rcl_slots.sv",
    "rtl/rcl/rpf_rcl_cam.sv",
    "rtl/rcl/rpf_rcl_timers.sv",
    "rtl/rcl/rpf_recall_engine.sv",
]
TOP = "rpf_recall_engine"
ENTRIES = 16
GRANULES = 32
DIR_SLICES = 4
COMMAND_W = 3  # top bits of each slice's command record
TAKEN = 5
HELD = re.compile(r"^gst_r\[(\d+):(\d+)\]\.([qd])$")
# Synthesis keeps a second register for the copy the lookups read, packed with entry 0 at the bottom.
COPY = re.compile(r"^held_cells\.([qd])$")
PORT = re.compile(r"^\s*wire (?:width (\d+) )?(input|output) \d+ \\(\S+)$")


def run_yosys(script, log=None):
    command = ["yosys", "-q", "-s", script]
    if log:
        command[2:2] = ["-l", log]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.stderr.write(result.stdout + result.stderr)
        raise SystemExit(f"M24: yosys failed on {script}")


def flatten_script():
    """Both copies flattened, registers everted, written as RTLIL."""
    lines = []
    for side in ("gold", "gate"):
        files = " ".join(f"{side}/{name}" for name in SOURCES)
        lines += [
            "design -reset",
            f"read_slang --ignore-assertions --top {TOP} {files}",
            f"prep -flatten -top {TOP}",
            "memory_map",
            "opt_clean",
            "splitnets -driver",
            "expose -evert-dff t:*ff*",
            "opt_clean",
            f"rename {TOP} {side}",
            f"write_rtlil {side}.il",
        ]
    return "\n".join(lines) + "\n"


def ports(rtlil):
    """Ports of the one module in an RTLIL file, as (direction, name, width)."""
    found = []
    for line in pathlib.Path(rtlil).read_text().splitlines():
        match = PORT.match(line)
        if match:
            found.append((match[2], match[3], int(match[1] or 1)))
    return found


def entry_of(low_bit):
    """Entry whose held states hold bit low_bit of gst_r (element [0][0] is at the top)."""
    return ENTRIES - 1 - low_bit // (2 * GRANULES)


def miter(gold_ports):
    inputs = [port for port in gold_ports if port[0] == "input"]
    outputs = [port for port in gold_ports if port[0] == "output"]
    names = {name for _, name, _ in gold_ports}
    if "valid_r.q" not in names or "valid_r.d" not in names:
        raise SystemExit("M24: valid_r is not a register of its own")
    held = [name for _, name, _ in gold_ports if HELD.match(name)]
    if len(held) < 2 * ENTRIES * GRANULES:
        raise SystemExit(f"M24: {len(held)} held-state ports, fewer than the entries hold")

    # The faulty copy reads the held states of free entries from inputs of their own.
    free = [(f"free.{name}", width) for _, name, width in inputs if HELD.match(name) or COPY.match(name)]
    out = ["module m24_miter ("]
    declared = [(name, width) for _, name, width in inputs] + free
    out.append(",\n".join(f"    input [{width - 1}:0] \\{name} " for name, width in declared) + ",")
    out.append("    output trigger\n);")
    for _, name, width in outputs:
        out.append(f"  wire [{width - 1}:0] \\gold.{name} ;")
        out.append(f"  wire [{width - 1}:0] \\gate.{name} ;")

    # Both copies see the seven command codes only, as the directory sends them. The unused
    # code 7 is given as TAKEN, which the engine ignores.
    command_width = dict((name, width) for _, name, width in inputs)["i_cmd"]
    record = command_width // DIR_SLICES
    if record * DIR_SLICES != command_width:
        raise SystemExit("M24: i_cmd is not one record a directory slice")
    out.append(f"  wire [{command_width - 1}:0] \\fixed.i_cmd ;")
    for slice_index in range(DIR_SLICES):
        low = slice_index * record
        code = f"\\i_cmd [{low + record - 1}:{low + record - COMMAND_W}]"
        out.append(f"  assign \\fixed.i_cmd [{low + record - COMMAND_W - 1}:{low}] = "
                   f"\\i_cmd [{low + record - COMMAND_W - 1}:{low}];")
        out.append(f"  assign \\fixed.i_cmd [{low + record - 1}:{low + record - COMMAND_W}] = "
                   f"({code} == {COMMAND_W}'d7) ? {COMMAND_W}'d{TAKEN} : {code};")

    for _, name, width in inputs:
        if COPY.match(name):
            span = width // ENTRIES
            parts = [f"\\valid_r.q [{entry}] ? \\{name} [{entry * span + span - 1}:{entry * span}] : "
                     f"\\free.{name} [{entry * span + span - 1}:{entry * span}]"
                     for entry in reversed(range(ENTRIES))]
            out.append(f"  wire [{width - 1}:0] \\masked.{name} = {{" + ", ".join(f"({part})" for part in parts) + "};")
        match = HELD.match(name)
        if match:
            entry = entry_of(int(match[2]))
            out.append(f"  wire [{width - 1}:0] \\masked.{name} = \\valid_r.q [{entry}] ? \\{name} "
                       f": \\free.{name} ;")

    for side in ("gold", "gate"):
        connections = []
        for _, name, _ in inputs:
            source = f"\\{name} "
            if side == "gate" and (HELD.match(name) or COPY.match(name)):
                source = f"\\masked.{name} "
            elif name == "i_cmd":
                source = "\\fixed.i_cmd "
            connections.append(f"    .\\{name} ({source})")
        for _, name, _ in outputs:
            connections.append(f"    .\\{name} (\\{side}.{name} )")
        out.append(f"  {side} u_{side} (\n" + ",\n".join(connections) + "\n  );")

    # A bit counts where the original's value is defined, and a held state only where its entry
    # is in use in the next state.
    terms = []
    for index, (_, name, width) in enumerate(outputs):
        match = HELD.match(name)
        keep = f"\\gold.valid_r.d [{entry_of(int(match[2]))}]" if match else "1'b1"
        if COPY.match(name):
            keep = f"\\gold.valid_r.d [bit_{index} / {width // ENTRIES}]"
        out.append(f"  wire [{width - 1}:0] differ_{index};")
        out.append(f"  genvar bit_{index};")
        out.append(f"  for (bit_{index} = 0; bit_{index} < {width}; bit_{index} = bit_{index} + 1) "
                   f"begin : g_{index}")
        out.append(f"    assign differ_{index}[bit_{index}] = {keep} && "
                   f"(\\gold.{name} [bit_{index}] !== 1'bx) && "
                   f"(\\gold.{name} [bit_{index}] !== \\gate.{name} [bit_{index}]);")
        out.append("  end")
        terms.append(f"|differ_{index}")
    out.append("  assign trigger = " + " || ".join(terms) + ";")
    out.append("endmodule")
    return "\n".join(out) + "\n"


def main():
    pathlib.Path("flatten.ys").write_text(flatten_script())
    run_yosys("flatten.ys")
    gold_ports = ports("gold.il")
    if sorted(gold_ports) != sorted(ports("gate.il")):
        raise SystemExit("M24: the two copies have different registers or ports")
    pathlib.Path("m24_miter.v").write_text(miter(gold_ports))
    pathlib.Path("prove.ys").write_text(
        "read_rtlil gold.il\n"
        "read_rtlil gate.il\n"
        "read_verilog -sv m24_miter.v\n"
        "hierarchy -top m24_miter\n"
        "flatten\n"
        "opt -fast\n"
        "sat -verify -enable_undef -set-def-inputs -prove trigger 0 m24_miter\n"
    )
    run_yosys("prove.ys", log="equiv.log")


if __name__ == "__main__":
    main()
