#!/usr/bin/env python3
"""Writes a testbench that takes a unit's netlist from X through reset and checks its control outputs."""

import json
import re
import sys

RESET_CYCLES = 16
CHECK_CYCLES = 8

# Flags and handshakes. Wider fields are payload that a flag qualifies, and may stay unknown.
CONTROL_NAME = re.compile(r"(^|_)(valid|ready|busy|done|count|irq|full|pending|block|stall|credits?|grant)$")


def netlist_ports(netlist, top):
    text = open(netlist).read()
    start = re.search(r"^module\s+%s\b" % re.escape(top), text, re.M)
    if not start:
        sys.exit(f"reset_bench: no module {top} in {netlist}")
    body = text[start.end():text.index("endmodule", start.end())]
    found = []
    for match in re.finditer(r"^\s*(input|output)\s*(?:wire\s*)?(\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*([\w$]+)\s*;",
                             body, re.M):
        width = abs(int(match.group(3)) - int(match.group(4))) + 1 if match.group(2) else 1
        found.append((match.group(1), match.group(5), width))
    if not found:
        sys.exit(f"reset_bench: no ports read from {top}")
    return found


def walk(node, visit):
    if isinstance(node, dict):
        visit(node)
        for value in node.values():
            walk(value, visit)
    elif isinstance(node, list):
        for value in node:
            walk(value, visit)


def rtl_types(ast_path, top):
    with open(ast_path) as ast_file:
        ast = json.load(ast_file)
    aliases = {}
    ports = {}
    enums = set()

    def visit(node):
        if node.get("kind") == "TypeAlias" and isinstance(node.get("target"), dict):
            aliases[node["name"]] = node["target"]
        if node.get("kind") == "EnumType" and node.get("name"):
            enums.add(node["name"])
        if node.get("kind") == "Port":
            ports.setdefault(node["name"], node["type"])

    walk(ast, visit)
    return aliases, ports, enums


def resolve(type_node, aliases):
    """Returns the struct members behind a type, or None for a plain vector."""
    if isinstance(type_node, str):
        name = type_node.split()[-1].split("::")[-1]
        type_node = aliases.get(name)
        if type_node is None:
            return None
    if type_node.get("kind") == "PackedStructType":
        return type_node["members"]
    if type_node.get("kind") == "TypeAlias":
        return resolve(type_node["target"], aliases)
    return None


def type_name(type_node):
    return type_node.split()[-1].split("::")[-1] if isinstance(type_node, str) else None


def control_mask(name, width, type_node, aliases, enums, qualified_ports):
    """Bit mask of the control bits of one output, as an integer."""
    if width == 1 or CONTROL_NAME.search(name):
        return (1 << width) - 1
    if name in qualified_ports:
        return 0
    count = 1
    element = type_node
    if isinstance(type_node, dict) and type_node.get("kind") == "PackedArrayType":
        low, high = sorted(int(bound) for bound in re.findall(r"-?\d+", type_node["range"]))
        count = high - low + 1
        element = type_node["elementType"]
    members = resolve(element, aliases)
    if members is None or width % count:
        return 0
    element_width = width // count
    # In a struct with a valid flag the other one-bit fields are payload too. A one-bit enum names
    # a value rather than a flag (the access size of an atomic), so it is payload as well.
    qualified = any(re.search(r"(^|_)valid$", member["name"]) for member in members)
    mask = 0
    upper = element_width
    for member in members:
        offset = member["bitOffset"]
        field_width = upper - offset
        flag = field_width == 1 and not qualified and type_name(member.get("type")) not in enums
        if CONTROL_NAME.search(member["name"]) or flag:
            for index in range(count):
                mask |= ((1 << field_width) - 1) << (index * element_width + offset)
        upper = offset
    return mask


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: reset_bench.py NETLIST AST.json TOP OUT.sv")
    netlist, ast_path, top, out = sys.argv[1:]
    port_list = netlist_ports(netlist, top)
    aliases, rtl_ports, enums = rtl_types(ast_path, top)
    names = [name for _, name, _ in port_list]
    for needed in ("i_clk", "i_rst_n"):
        if needed not in names:
            sys.exit(f"reset_bench: {top} has no port {needed}")
    # A port with a valid port of its own beside it is payload that the flag qualifies, and so is
    # a bus shared by several flags named after it (o_res beside o_snp_res_valid).
    qualified_ports = set()
    for kind, name, _ in port_list:
        stem = name[2:] if name.startswith("o_") else name
        flag = re.compile(r"^(%s|o_\w+_%s)_valid$" % (re.escape(name), re.escape(stem)))
        if kind == "output" and any(flag.match(other) for other in names):
            qualified_ports.add(name)
    outputs = []
    for kind, name, width in port_list:
        if kind != "output":
            continue
        if name not in rtl_ports:
            sys.exit(f"reset_bench: output {name} of the netlist is not a port of the RTL")
        outputs.append((name, width, control_mask(name, width, rtl_ports[name], aliases, enums, qualified_ports)))
    if not any(mask for _, _, mask in outputs):
        sys.exit(f"reset_bench: no control output found on {top}")

    lines = ["// Generated by dv/gates/reset_bench.py from the netlist of %s" % top,
             "`timescale 1ns / 1ps",
             "module tb_reset_%s;" % top, ""]
    for kind, name, width in port_list:
        lines.append("  logic [%d:0] %s;" % (width - 1, name))
    lines += ["", "  int unsigned unknown = 0;", "", "  %s u_dut (" % top]
    lines.append(",\n".join("      .%s(%s)" % (name, name) for name in names))
    lines += ["  );", "", "  // CLOCK", "  initial i_clk = 1'b0;", "  always #5 i_clk = ~i_clk;", ""]
    lines += ["  // RESET FROM X",
              "  // Every input but the clock is held at zero, so only the reset can make the state known.",
              "  initial begin"]
    for kind, name, width in port_list:
        if kind == "input" and name != "i_clk":
            lines.append("    %s = '0;" % name)
    lines += ["    repeat (%d) @(posedge i_clk);" % RESET_CYCLES,
              "    @(negedge i_clk);",
              "    i_rst_n = 1'b1;",
              "    repeat (%d) begin" % CHECK_CYCLES,
              "      @(negedge i_clk);"]
    for name, width, mask in outputs:
        if mask:
            lines.append("      if ($isunknown(%s & %d'h%x)) begin" % (name, width, mask))
            lines.append("        unknown++;")
            lines.append("        $display(\"control bits unknown after reset: %s = %%b\", %s);" % (name, name))
            lines.append("      end")
        if mask != (1 << width) - 1:
            lines.append("      if ($isunknown(%s)) $display(\"payload unknown after reset: %s\");" % (name, name))
    lines += ["    end",
              "    if (unknown != 0) $error(\"%0d control outputs unknown after reset\", unknown);",
              "    else $display(\"every control output of %s known for %d cycles after reset\");"
              % (top, CHECK_CYCLES),
              "    $finish;",
              "  end", "", "endmodule", ""]
    with open(out, "w") as bench:
        bench.write("\n".join(lines))


if __name__ == "__main__":
    main()
