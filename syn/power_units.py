#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# power_units.py
# Instance power of a flat netlist summed by unit
# -----------------------------------------------------------------------------
"""Sum the power of every instance of a flat netlist by unit and by kind.

Flip-flops, clock gates and macros carry the name of their unit instance
(u_tq.decided[3]). The other cells are mostly unnamed, so each one is given
the unit of the named cells that its output reaches, found backwards from
them through the connections. Cells that reach no named cell, such as the
logic in front of the top outputs, stay with the top.
"""

import argparse
import collections
import re
import sys

UNITS = ["u_ctrl", "u_axi", "u_wcache", "u_ime", "u_fme", "u_intra", "u_md", "u_mc", "u_tq", "u_dbk",
         "u_ec", "u_rc"]
REGISTER_CELL = re.compile(r"^sg13g2_(dfrbp|dfrbpq|sdfbbp|sdfrbp|sdfrbpq|dllr|dllrq|dlhr|dlhrq|dlhq)_")
INSTANCE = re.compile(r"^\s*(sg13g2_\w+|RM_IHPSG13_\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", re.MULTILINE | re.DOTALL)
PIN = re.compile(r"\.(\w+)\s*\((.*?)\)\s*(?:,|$)", re.DOTALL)
NET = re.compile(r"\\\S+(?:\s*\[\d+\])?|[A-Za-z_][\w$]*(?:\[\d+(?::\d+)?\])?")
OUTPUT_PIN = re.compile(r"^(X|Y|Q|Q_N|GCLK|L_HI|L_LO|[AB]_DOUT)$")


def net_key(token):
    """One name for a net, with an escaped name and its index joined."""
    return re.sub(r"\s+", "", token.lstrip("\\"))


def kind(cell):
    if REGISTER_CELL.match(cell):
        return "registers"
    if cell.startswith("RM_IHPSG13_"):
        return "macros"
    if cell.startswith("sg13g2_lgcp_"):
        return "gates"
    return "logic"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("instances", help="lines of instance, cell and power in watts")
    parser.add_argument("top")
    parser.add_argument("output")
    arguments = parser.parse_args()

    # Connections
    drivers = {}
    inputs = {}
    units = {}
    text = open(arguments.netlist, encoding="utf-8").read()
    for match in INSTANCE.finditer(text):
        _, name, body = match.groups()
        name = name.lstrip("\\")
        nets_in = []
        for pin, value in PIN.findall(body):
            for token in NET.findall(value):
                key = net_key(token)
                if OUTPUT_PIN.match(pin):
                    drivers[key] = name
                    drivers.setdefault(key.split("[")[0], name)
                else:
                    nets_in.append(key)
        inputs[name] = nets_in
        prefix = name.split(".", 1)[0]
        if "." in name and prefix in UNITS:
            units[name] = prefix
    if not inputs:
        sys.exit("power_units: no instance in the netlist")

    # Units backwards from the named cells
    queue = collections.deque(units)
    while queue:
        name = queue.popleft()
        for key in inputs.get(name, ()):
            driver = drivers.get(key) or drivers.get(key.split("[")[0])
            if driver is not None and driver not in units:
                units[driver] = units[name]
                queue.append(driver)

    # Sums
    groups = ["registers", "macros", "gates", "logic"]
    rows = UNITS + [arguments.top]
    power = {row: collections.Counter() for row in rows}
    cells = collections.Counter()
    seen = 0
    with open(arguments.instances, encoding="utf-8") as lines:
        for line in lines:
            fields = line.split()
            if len(fields) != 3:
                sys.exit(f"power_units: unparsed line: {line.strip()}")
            name, cell, total = fields[0].replace("\\", ""), fields[1], float(fields[2])
            row = units.get(name, arguments.top)
            power[row][kind(cell)] += total
            power[row]["total"] += total
            cells[row] += 1
            seen += 1
    if seen == 0:
        sys.exit("power_units: no instance power")
    missing = sum(1 for name in inputs if name not in units)

    with open(arguments.output, "w", encoding="utf-8") as output:
        output.write(f"{'unit':<10} {'cells':>9}" + "".join(f" {group:>10}" for group in groups + ["total"]) +
                     "\n")
        for row in rows:
            output.write(f"{row:<10} {cells[row]:>9}" +
                         "".join(f" {1e3 * power[row][group]:>10.3f}" for group in groups + ["total"]) + "\n")
        design = sum(power[row]["total"] for row in rows)
        output.write(f"{'design':<10} {seen:>9}" + " " * 44 + f" {1e3 * design:>10.3f}\n")
    print(f"instances {seen}, given a unit {len(units)}, left with the top {missing}")


if __name__ == "__main__":
    main()
