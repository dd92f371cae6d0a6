#!/usr/bin/env python3
# ============================================================================
# flop_taps.py : testbench taps on named registers of a netlist
# ============================================================================
"""Writes continuous assignments that read registers of a synthesized netlist
by the names of their flops, for a testbench that watches them.

usage: flop_taps.py NETLIST OUT INSTANCE REGISTER:WIDTH:SIGNAL ...

Every bit of every register must be found as one flop, or nothing is written
and the exit status is 1.
"""

import re
import sys


def main(argv):
    if len(argv) < 5:
        print(__doc__.strip(), file=sys.stderr)
        return 1
    netlist, out, instance = argv[1:4]
    taps = []
    for word in argv[4:]:
        parts = word.split(":")
        if len(parts) != 3 or not parts[1].isdigit():
            print(f"flop_taps.py: bad tap {word}", file=sys.stderr)
            return 1
        taps.append((parts[0], int(parts[1]), parts[2]))

    # cell instance: CELL NAME ( .PIN(NET), ... );
    cell_start = re.compile(r"^\s*(\w+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")
    output_pin = re.compile(r"^\s*\.(QN?)\(")
    flops = {}
    pending = None
    with open(netlist) as source:
        for line in source:
            match = cell_start.match(line)
            if match:
                pending = match.group(2)
                continue
            if pending is not None:
                pin = output_pin.match(line)
                if pin:
                    flops[pending.lstrip("\\")] = (pending, pin.group(1))
                    pending = None
                elif line.strip().startswith(");"):
                    pending = None

    lines = []
    missing = []
    for register, width, signal in taps:
        for bit in range(width):
            key = f"{register}[{bit}]" if width > 1 else register
            found = [name for name in flops if name.split("$")[0] == key]
            if len(found) != 1:
                missing.append(f"{key} ({len(found)} flops)")
                continue
            name, pin = flops[found[0]]
            reference = f"{instance}.{name} .{pin}" if name.startswith("\\") else f"{instance}.{name}.{pin}"
            value = f"!{reference}" if pin == "QN" else reference
            target = f"{signal}[{bit}]" if width > 1 else signal
            lines.append(f"  assign {target} = {value};")

    if missing:
        print(f"flop_taps.py: {netlist} lacks " + ", ".join(missing), file=sys.stderr)
        return 1
    with open(out, "w") as sink:
        sink.write("// written by dv/gl/flop_taps.py from " + netlist.split("/")[-1] + "\n")
        sink.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
