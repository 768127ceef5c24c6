#!/usr/bin/env python3
"""Equivalence of M24 in the recall engine with the original, by induction over a relation.

M24 makes every command to a recall entry set the held state of its granules to U. Only a
release differs from the original, and a release frees the entry, so the two copies part only in
the held states of free entries.

Relation: every register of the two copies is equal, except the held state (gst_r) of an entry
whose valid bit is low. The proof checks one step from every pair of related states. The faulty
copy reads the held states of its free entries from inputs of their own, the outputs must match,
and the next states must be related again, so the held states of entries that are free in the
next state are not compared. Both copies start related, because a reset clears every valid bit.

Every undefined value of the RTL, such as a read past the end of an array or the default of an
incomplete case, is taken as 0 in both copies, and the copies are compared bit for bit. The fault
adds no such value. Without the undefined values the proof needs about half the memory.

The module read is the lowest one that holds both the row's line and the entry registers. Its
copies are flattened with their registers turned into inputs and outputs (see step.py). Such a
register can show under several names, one for every wire that its output drives, and only
one of them drives the logic. Each bit of every such port is therefore tied to the next-state
bit that feeds it, so that every name of one register reads one value, and every name of a held
state is masked as the held state is.

Commands carry one of the seven codes the directory sends: under the unused code 7 the faulty
copy would set a live entry's granules to U. Run in a folder holding the original under gold/
and the faulty copy under gate/. The last step writes equiv.log.

Both copies are read with 4 recall entries instead of 16, from copies of their RTL under small/
with NUM_RECALL changed in the package. Every entry is the same logic, and the fault and the
relation are per entry. At 16 entries the proof took 1,131 s of CPU, at 4 about 335 s. It is
therefore a proof for 4 entries, not for 16.
"""

import pathlib
import re
import shutil
import sys

import step

IDENT = "M24"
ENTRIES = 4
GRANULES = 32
DIR_SLICES = 4
COMMAND_W = 3  # top bits of each slice's command record
PACKAGE = pathlib.Path("rtl/pkg/rpf_pkg.sv")
NUM_RECALL = re.compile(r"^(\s*localparam int unsigned NUM_RECALL = )16;", re.MULTILINE)
TAKEN = 5
HELD = re.compile(r"^(?:.*\.)?gst_r\[(\d+):(\d+)\]$")
VALID = re.compile(r"^(?:.*\.)?valid_r$")
DECLARES_HELD = re.compile(r"^\s*\w+\s+gst_r\s*\[")
WIRE = re.compile(r"^  wire (?:width (\d+) )?(?:offset (\d+) )?(?:(input|output) \d+ )?\\(\S+)$")
CONNECT = re.compile(r"^  connect \\(\S+)\.d (.+)$")
TOKEN = re.compile(r"\\(\S+)(?: \[(\d+)(?::(\d+))?\])?|(\d+)'([01xz]+)")


# MODULE TO READ
def instances_of(unit, module):
    """Modules of the unit's folder that instantiate module."""
    pattern = re.compile(rf"^\s*{module}\b(?!\s*\()")
    found = []
    for path in sorted((pathlib.Path("gold") / unit).glob("*.sv")):
        lines = path.read_text().split("\n")
        if any(pattern.match(text) for text in lines):
            found += [step.MODULE.match(text)[1] for text in lines if step.MODULE.match(text)]
    return found


def ancestors(unit, module):
    chain = [module]
    while True:
        parents = instances_of(unit, chain[-1])
        if not parents:
            return chain
        chain.append(parents[0])


def top_module():
    file, module, number = step.module_of(IDENT)
    unit = str(pathlib.Path(file).parent)
    holders = []
    for path in sorted((pathlib.Path("gold") / unit).glob("*.sv")):
        lines = path.read_text().split("\n")
        if any(DECLARES_HELD.match(text) for text in lines):
            holders += [step.MODULE.match(text)[1] for text in lines if step.MODULE.match(text)]
    if len(holders) != 1:
        raise SystemExit(f"{IDENT}: the held states are declared in {holders or 'no module'}")
    upward = ancestors(unit, holders[0])
    top = next((name for name in ancestors(unit, module) if name in upward), None)
    if top is None:
        raise SystemExit(f"{IDENT}: {module} and {holders[0]} share no module in {unit}")
    print(f"{IDENT}: {module} of {file}, line {number}, read in {top}", flush=True)
    return top


# REDUCED COPIES
def small_copies():
    for side in ("gold", "gate"):
        target = pathlib.Path("small") / side / "rtl"
        if target.exists():
            shutil.rmtree(target)
        shutil.copytree(pathlib.Path(side) / "rtl", target)
        package = target.parent / PACKAGE
        text, count = NUM_RECALL.subn(rf"\g<1>{ENTRIES};", package.read_text())
        if count != 1:
            raise SystemExit(f"{IDENT}: no NUM_RECALL of 16 in the package of {side}")
        package.write_text(text)


def flatten_script(top):
    lines = []
    for side in ("gold", "gate"):
        lines += ["design -reset"] + step.flatten(side, top, f"small/{side}") + [
            "splitnets -driver",
            "expose -evert-dff t:*ff*",
            "opt_clean",
            f"write_rtlil {side}.il",
        ]
    return "\n".join(lines) + "\n"


# REGISTER PORTS AND THE BITS THAT FEED THEM
def read_netlist(rtlil):
    """Ports as (direction, name, width), wire widths and offsets, and what drives each .d port."""
    ports, widths, sources = [], {}, {}
    for line in pathlib.Path(rtlil).read_text().splitlines():
        match = WIRE.match(line)
        if match:
            widths[match[4]] = (int(match[1] or 1), int(match[2] or 0))
            if match[3]:
                ports.append((match[3], match[4], int(match[1] or 1)))
            continue
        match = CONNECT.match(line)
        if match:
            sources[match[1]] = match[2]
    return ports, widths, sources


def bits_of(text, widths):
    """Bits of an RTLIL signal, least significant first, as (wire, index) or a constant."""
    tokens = list(TOKEN.finditer(text))
    if not tokens:
        raise SystemExit(f"{IDENT}: cannot read the signal {text[:80]}")
    bits = []
    for token in reversed(tokens):
        if token[4]:
            bits += [("const", value) for value in reversed(token[5])]
        elif token[2] is None:
            bits += [(token[1], index) for index in range(widths[token[1]][0])]
        else:
            # Slices of a wire with an offset count from the offset.
            high = int(token[2]) - widths[token[1]][1]
            low = int(token[3]) - widths[token[1]][1] if token[3] else high
            bits += [(token[1], index) for index in range(low, high + 1)]
    return bits


class Sources:
    """The next-state bit that feeds every bit of every register port."""

    def __init__(self, ports, widths, connects):
        self.widths = widths
        self.connects = connects
        self.registers = {name[:-2] for direction, name, _ in ports if name.endswith(".q")}
        self.parsed = {}

    def source(self, register, index):
        while register in self.connects:
            if register not in self.parsed:
                self.parsed[register] = bits_of(self.connects[register], self.widths)
            wire, bit = self.parsed[register][index]
            if wire == "const":
                break
            if wire.endswith(".d") and wire[:-2] in self.registers and wire[:-2] != register:
                register, index = wire[:-2], bit
                continue
            return wire, bit
        return register + ".d", index

    def groups(self, registers):
        """Register bits that one next-state bit feeds, as a set of sets."""
        found = {}
        for name, width in registers:
            for index in range(width):
                found.setdefault(self.source(name, index), set()).add((name, index))
        return {frozenset(group) for group in found.values()}

    def held_bits(self, registers):
        """Bit of the flattened held-state array that every name of a held state stands for."""
        held = {}
        for name, width in registers:
            match = HELD.match(name)
            if match:
                for index in range(width):
                    held[self.source(name, index)] = int(match[2]) + index
        if sorted(held.values()) != list(range(2 * ENTRIES * GRANULES)):
            raise SystemExit(f"{IDENT}: the held-state registers do not cover the entries' granules")
        return {(name, index): held[self.source(name, index)]
                for name, width in registers for index in range(width)
                if self.source(name, index) in held}


def entry_of(held_bit):
    """Entry of a bit of the flattened held-state array ([0][0] is at the top)."""
    return ENTRIES - 1 - held_bit // (2 * GRANULES)


# MITER
def miter(ports, sources):
    inputs = [port for port in ports if port[0] == "input"]
    outputs = [port for port in ports if port[0] == "output"]
    registers = [(name[:-2], width) for _, name, width in inputs if name.endswith(".q")]
    valid = [name for name, width in registers if VALID.match(name) and width == ENTRIES]
    valid_roots = {tuple(sources.source(name, index) for index in range(ENTRIES)) for name in valid}
    if len(valid_roots) != 1:
        raise SystemExit(f"{IDENT}: {len(valid_roots)} distinct entry valid registers, not one")

    # Every name of one register reads the bits of the first port that shows them.
    first = {}
    for name, width in registers:
        for index in range(width):
            first.setdefault(sources.source(name, index), (name, index))
    held = sources.held_bits(registers)
    state = {}
    for name, width in registers:
        state[name] = [first[sources.source(name, index)] + (held.get((name, index)),)
                       for index in range(width)]
    valid_q = state[valid[0]]

    def bit_text(owner, bit, prefix=""):
        return f"\\{prefix}{owner}.q [{bit}]"

    out = ["module m24_miter ("]
    declared = [(name, width) for _, name, width in inputs]
    declared += [(f"free.{name}.q", width) for name, width in registers
                 if any(held_bit is not None for _, _, held_bit in state[name])]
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
        raise SystemExit(f"{IDENT}: i_cmd is not one record a directory slice")
    out.append(f"  wire [{command_width - 1}:0] \\fixed.i_cmd ;")
    for slice_index in range(DIR_SLICES):
        low = slice_index * record
        code = f"\\i_cmd [{low + record - 1}:{low + record - COMMAND_W}]"
        out.append(f"  assign \\fixed.i_cmd [{low + record - COMMAND_W - 1}:{low}] = "
                   f"\\i_cmd [{low + record - COMMAND_W - 1}:{low}];")
        out.append(f"  assign \\fixed.i_cmd [{low + record - 1}:{low + record - COMMAND_W}] = "
                   f"({code} == {COMMAND_W}'d7) ? {COMMAND_W}'d{TAKEN} : {code};")

    # Register state of each copy. The faulty copy reads a held state from its free input while
    # the entry is free.
    for name, width in registers:
        for side in ("gold", "gate"):
            parts = []
            for owner, bit, held_bit in reversed(state[name]):
                part = bit_text(owner, bit)
                if side == "gate" and held_bit is not None:
                    valid_owner, valid_bit, _ = valid_q[entry_of(held_bit)]
                    part = f"({bit_text(valid_owner, valid_bit)} ? {part} : {bit_text(owner, bit, 'free.')})"
                parts.append(part)
            out.append(f"  wire [{width - 1}:0] \\{side}.state.{name} = {{" + ", ".join(parts) + "};")

    for side in ("gold", "gate"):
        connections = []
        for _, name, _ in inputs:
            source = f"\\{name} "
            if name.endswith(".q"):
                source = f"\\{side}.state.{name[:-2]} "
            elif name == "i_cmd":
                source = "\\fixed.i_cmd "
            connections.append(f"    .\\{name} ({source})")
        for _, name, _ in outputs:
            connections.append(f"    .\\{name} (\\{side}.{name} )")
        out.append(f"  {side} u_{side} (\n" + ",\n".join(connections) + "\n  );")

    # A held state counts only where its entry is in use in the next state.
    terms = []
    valid_d = valid[0] + ".d"
    for index, (_, name, width) in enumerate(outputs):
        keeps = ["1'b1"] * width
        if name.endswith(".d") and name[:-2] in state:
            for bit in range(width):
                held_bit = held.get((name[:-2], bit))
                if held_bit is not None:
                    keeps[bit] = f"\\gold.{valid_d} [{entry_of(held_bit)}]"
        out.append(f"  wire [{width - 1}:0] keep_{index} = {{" + ", ".join(reversed(keeps)) + "};")
        out.append(f"  wire [{width - 1}:0] differ_{index};")
        out.append(f"  genvar bit_{index};")
        out.append(f"  for (bit_{index} = 0; bit_{index} < {width}; bit_{index} = bit_{index} + 1) "
                   f"begin : g_{index}")
        out.append(f"    assign differ_{index}[bit_{index}] = keep_{index}[bit_{index}] && "
                   f"(\\gold.{name} [bit_{index}] != \\gate.{name} [bit_{index}]);")
        out.append("  end")
        terms.append(f"|differ_{index}")
    out.append("  assign trigger = " + " || ".join(terms) + ";")
    out.append("endmodule")
    return "\n".join(out) + "\n"


def main():
    top = top_module()
    small_copies()
    pathlib.Path("flatten.ys").write_text(flatten_script(top))
    step.run_yosys(IDENT, "flatten.ys")
    ports, widths, connects = read_netlist("gold.il")
    gate_ports, gate_widths, gate_connects = read_netlist("gate.il")
    if sorted(ports) != sorted(gate_ports):
        raise SystemExit(f"{IDENT}: the two copies have different registers or ports")
    sources = Sources(ports, widths, connects)
    registers = [(name[:-2], width) for direction, name, width in ports
                 if direction == "input" and name.endswith(".q")]
    if sources.groups(registers) != Sources(gate_ports, gate_widths, gate_connects).groups(registers):
        raise SystemExit(f"{IDENT}: the names of a register differ between the two copies")
    pathlib.Path("m24_miter.v").write_text(miter(ports, sources))
    step.prove_aig(IDENT, ["read_rtlil gold.il", "read_rtlil gate.il", "read_verilog -sv m24_miter.v"],
                   "m24_miter")


if __name__ == "__main__":
    sys.exit(main())
