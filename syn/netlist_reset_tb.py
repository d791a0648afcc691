#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# netlist_reset_tb.py
# Reset testbench for a synthesized unit netlist
# -----------------------------------------------------------------------------
"""Write a testbench that takes a unit netlist out of reset from X."""

import argparse
import re
import sys

RESET_CYCLES = 16
SETTLE_CYCLES = 4


def read_ports(netlist, top):
    """Return (direction, width, name) for each port of the top module."""
    text = open(netlist, encoding="utf-8").read()
    start = re.search(r"^module\s+" + re.escape(top) + r"\s*\(", text, re.MULTILINE)
    if not start:
        sys.exit(f"netlist_reset_tb: no module {top} in {netlist}")
    end = text.find("endmodule", start.end())
    body = text[start.end():end]

    ports = []
    declaration = re.compile(
        r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.MULTILINE
    )
    for match in declaration.finditer(body):
        direction, high, low, name = match.groups()
        width = abs(int(high) - int(low)) + 1 if high is not None else 1
        ports.append((direction, width, name))
    if not ports:
        sys.exit(f"netlist_reset_tb: no port declarations in {top}")
    return ports


def local_name(name):
    """A plain identifier for a port, escaped or not."""
    return "p_" + re.sub(r"\W", "_", name.lstrip("\\"))


def write_testbench(ports, top, bench):
    lines = [
        "// " + "-" * 77,
        f"// {bench}.sv",
        f"// Reset from X of the {top} netlist",
        "// " + "-" * 77,
        "",
        "`timescale 1ns / 1ps",
        "",
        f"module {bench};",
        "",
    ]

    for direction, width, name in ports:
        packed = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"  logic {packed}{local_name(name)};")
    lines.append("")

    lines.append(f"  {top} u_dut (")
    # An escaped name ends at white space, so each keeps one before its bracket
    connections = [f"      .{name} ({local_name(name)})" for _, _, name in ports]
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")

    inputs = [name for direction, _, name in ports if direction == "input" and name not in ("clk", "rst_n")]
    outputs = [(width, name) for direction, width, name in ports if direction == "output"]

    lines += [
        "  initial begin",
        "    p_clk = 1'b0;",
        "    forever #5 p_clk = ~p_clk;",
        "  end",
        "",
        "  initial begin",
        "    int unknown_controls;",
        "    int unknown_outputs;",
        "    int unknown_bits;",
        "",
        "    p_rst_n = 1'b0;",
    ]
    lines += [f"    {local_name(name)} = '0;" for name in inputs]
    lines += [
        "",
        f"    repeat ({RESET_CYCLES}) @(posedge p_clk);",
        "    #1 p_rst_n = 1'b1;",
        f"    repeat ({SETTLE_CYCLES}) @(posedge p_clk);",
        "    #1;",
        "",
        "    unknown_controls = 0;",
        "    unknown_outputs = 0;",
    ]
    for width, name in outputs:
        signal = local_name(name)
        plain = name.lstrip("\\")
        if width == 1:
            lines += [
                f"    if ($isunknown({signal})) begin",
                f"      $display(\"X control output {plain}\");",
                "      unknown_controls++;",
                "    end",
            ]
        else:
            lines += [
                "    unknown_bits = 0;",
                f"    for (int bit_index = 0; bit_index < {width}; bit_index++)",
                f"      if ($isunknown({signal}[bit_index])) unknown_bits++;",
                "    if (unknown_bits > 0) begin",
                f"      $display(\"X data output {plain}: %0d of {width} bits\", unknown_bits);",
                "      unknown_outputs++;",
                "    end",
            ]
    lines += [
        "",
        f"    $display(\"outputs {len(outputs)}, control outputs {sum(1 for w, _ in outputs if w == 1)}\");",
        "    $display(\"unknown control outputs %0d, data outputs with unknown bits %0d\",",
        "             unknown_controls, unknown_outputs);",
        "    if (unknown_controls == 0) $display(\"PASS reset from X\");",
        "    else $error(\"FAIL reset from X\");",
        "    $finish;",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("output")
    arguments = parser.parse_args()

    ports = read_ports(arguments.netlist, arguments.top)
    names = [name for _, _, name in ports]
    for required in ("clk", "rst_n"):
        if required not in names:
            sys.exit(f"netlist_reset_tb: {arguments.top} has no port {required}")

    bench = arguments.top + "_reset_tb"
    with open(arguments.output, "w", encoding="utf-8") as output:
        output.write(write_testbench(ports, arguments.top, bench))


if __name__ == "__main__":
    main()
