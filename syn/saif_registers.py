#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# saif_registers.py
# Register activity of the RTL placed on netlist flip-flops
# -----------------------------------------------------------------------------
"""Write a SAIF file for a flat netlist from the SAIF of an RTL simulation.

The netlist names each flip-flop after its register bit, so the toggles of
that bit in the RTL run are given to the output pin of the flip-flop. Each
clock gate cell gets the activity of the gated clock of its wrapper, and the
top ports keep their names. Every other net is left to the power tool, which
propagates activity from these pins and ports.
"""

import argparse
import re
import sys

CLOCK_GATE_CELL = re.compile(r"^sg13g2_lgcp_")
REGISTER_CELL = re.compile(r"^sg13g2_(dfrbp|dfrbpq|sdfbbp|sdfrbp|sdfrbpq|dllr|dllrq|dlhr|dlhrq|dlhq)_")
INSTANCE = re.compile(r"^\s*(sg13g2_\w+)\s+(\\\S+|\w+)\s*\(", re.MULTILINE)
OUTPUT_PIN = re.compile(r"\.(Q|Q_N)\(\s*(\\\S+\s*(?:\[\d+\])?|[\w\[\]]+)\s*\)")
NET_LINE = re.compile(r"^\((\S+) \(T0 (\d+)\) \(T1 (\d+)\).*\(TC (\d+)\)\)$")
INSTANCE_LINE = re.compile(r"^\(INSTANCE (\S+)$")
HEADER_LINE = re.compile(r"^\((DURATION) ([^)]*)\)$")


def unescape(name):
    return re.sub(r"\\(.)", r"\1", name)


def read_saif(path, scope):
    """Duration and the nets below scope (a/b/c), keyed by dotted path.

    The file is read line by line, as the simulator writes one net or one
    instance a line, so that a large file is never held whole.
    """
    wanted = scope.split("/")
    path_names = []
    openings = []
    depth = 0
    duration = None
    table = {}
    with open(path, encoding="utf-8") as lines:
        for line in lines:
            text = line.strip()
            if not text or text.startswith("//"):
                continue
            header = HEADER_LINE.match(text)
            if header and header.group(1) == "DURATION":
                duration = int(header.group(2))
            instance = INSTANCE_LINE.match(text)
            if instance:
                path_names.append(unescape(instance.group(1)))
                openings.append(depth)
            elif path_names[:len(wanted)] == wanted:
                net = NET_LINE.match(text)
                if net:
                    name = ".".join(path_names[len(wanted):] + [unescape(net.group(1))])
                    table[name] = {"T0": int(net.group(2)), "T1": int(net.group(3)), "TC": int(net.group(4))}
            depth += text.count("(") - text.count(")")
            while openings and depth <= openings[-1]:
                openings.pop()
                path_names.pop()
    if duration is None:
        sys.exit(f"saif_registers: no DURATION in {path}")
    if not table:
        sys.exit(f"saif_registers: no net below {scope} in {path}")
    return duration, table


INDEXED = re.compile(r"^(.*?)((?:\[\d+\])+)$")


def split_indices(name):
    """Base name and indices of a bit, as out[3][5] gives (out, [3, 5])."""
    match = INDEXED.match(name)
    if not match:
        return name, []
    return match.group(1), [int(index) for index in re.findall(r"\d+", match.group(2))]


def shapes(table):
    """Size of each index of every array, by base name and index count."""
    sizes = {}
    for name in table:
        base, indices = split_indices(name)
        if len(indices) < 2:
            continue
        known = sizes.setdefault(base, {}).setdefault(len(indices), [0] * len(indices))
        for position, index in enumerate(indices):
            known[position] = max(known[position], index + 1)
    return sizes


def flattened(name, table, sizes):
    """The entry of a netlist bit whose array the netlist flattened.

    The netlist numbers the bits of the inner dimensions of a packed array
    in one index, element 0 lowest, where the simulation keeps an index per
    dimension.
    """
    base, indices = split_indices(name)
    if not indices or base not in sizes:
        return None
    for count, dims in sizes[base].items():
        if count <= len(indices):
            continue
        inner = dims[len(indices) - 1:]
        flat = indices[-1]
        digits = []
        for size in reversed(inner):
            flat, digit = divmod(flat, size)
            digits.append(digit)
        if flat:
            continue
        key = base + "".join(f"[{index}]" for index in indices[:-1] + list(reversed(digits)))
        if key in table:
            return table[key]
    return None


def saif_name(name):
    """Brackets are escaped. The power tool takes the other characters of a
    flat netlist name (dots, dollar signs) as they are and finds no instance
    when they are escaped."""
    return re.sub(r"([\[\]])", r"\\\1", name)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("top", help="top module of the netlist")
    parser.add_argument("saif")
    parser.add_argument("scope", help="instance of the design in the SAIF file, as TOP/pav_top")
    parser.add_argument("output")
    parser.add_argument("--cycle", type=float, default=10.0,
                        help="clock cycle of the simulation in SAIF time units")
    parser.add_argument("--period", type=float, default=10417.0, help="clock period of the design in ps")
    arguments = parser.parse_args()

    duration, table = read_saif(arguments.saif, arguments.scope)

    # Durations are rescaled from simulation time to the clock period
    scale = arguments.period / arguments.cycle

    sizes = shapes(table)
    netlist = open(arguments.netlist, encoding="utf-8").read()
    registers = 0
    gates = 0
    placed = []
    missing = 0
    for match in INSTANCE.finditer(netlist):
        cell, instance = match.groups()
        end = netlist.find(");", match.end())
        if CLOCK_GATE_CELL.match(cell):
            # The gated clock is the output of the clock gate wrapper
            wrapper = instance.lstrip("\\").rsplit(".", 1)[0]
            entry = table.get(wrapper + ".clk_gated")
            if entry is None:
                missing += 1
            else:
                gates += 1
                placed.append((instance.lstrip("\\"), "GCLK", entry))
            continue
        if not REGISTER_CELL.match(cell):
            continue
        registers += 1
        pins = OUTPUT_PIN.findall(netlist[match.end():end])
        # The instance keeps the name of its register bit, the output net
        # may carry a port name instead
        register = instance.lstrip("\\").split("$")[0]
        for pin, net in pins:
            net = re.sub(r"\s+\[", "[", net.strip().lstrip("\\"))
            entry = table.get(register, table.get(net))
            if entry is None:
                entry = flattened(register, table, sizes)
            if entry is None:
                missing += 1
                continue
            if pin == "Q_N":
                entry = {"T0": entry["T1"], "T1": entry["T0"], "TC": entry["TC"]}
            placed.append((instance.lstrip("\\"), pin, entry))

    ports = [(name, entry) for name, entry in table.items() if "." not in name]

    lines = [
        "(SAIFILE",
        '(SAIFVERSION "2.0")',
        '(DIRECTION "backward")',
        '(DESIGN "")',
        "(DIVIDER / )",
        "(TIMESCALE 1 ps)",
        f"(DURATION {round(duration * scale)})",
        f"(INSTANCE {saif_name(arguments.top)}",
        "  (NET",
    ]
    def states(entry):
        return (f"(T0 {round(entry.get('T0', 0) * scale)}) (T1 {round(entry.get('T1', 0) * scale)}) "
                f"(TC {entry.get('TC', 0)})")

    for name, entry in ports:
        lines.append(f"    ({saif_name(name)} {states(entry)})")
    lines.append("  )")
    for instance, pin, entry in placed:
        lines.append(f"  (INSTANCE {saif_name(instance)} (NET ({pin} {states(entry)})))")
    lines += [")", ")"]
    with open(arguments.output, "w", encoding="utf-8") as output:
        output.write("\n".join(lines) + "\n")

    print(f"registers {registers}, clock gates {gates}, outputs placed {len(placed)}, outputs without an RTL net {missing}, "
          f"ports {len(ports)}, {duration / arguments.cycle:.0f} cycles")
    if registers == 0 or not placed:
        sys.exit("saif_registers: no register activity placed")


if __name__ == "__main__":
    main()
