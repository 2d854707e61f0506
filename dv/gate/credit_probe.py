#!/usr/bin/env python3
"""Write probes of the egress credit counter flip-flops of a gate-level netlist."""
import re
import sys

WIDTH = 16
FLOP = re.compile(r"^\s*(DFF\w+)\s+(\\u_egress\.u_out\.credit_q\[([0-9]+)\]\S*)\s")


def main():
    netlist, output = sys.argv[1], sys.argv[2]
    found = {}
    with open(netlist) as text:
        for line in text:
            match = FLOP.match(line)
            if match:
                cell, name, bit = match.group(1), match.group(2), int(match.group(3))
                if bit in found:
                    sys.exit(f"credit_probe: bit {bit} has two flip-flops ({found[bit][1]}, {name})")
                found[bit] = (cell, name)
    missing = [bit for bit in range(WIDTH) if bit not in found]
    if missing:
        sys.exit(f"credit_probe: no flip-flop for credit_q bits {missing} in {netlist}")

    # Every register cell of the flow drives an inverted output QN
    with open(output, "w") as probes:
        for bit in range(WIDTH):
            cell, name = found[bit]
            if "QN" not in cell:
                sys.exit(f"credit_probe: unexpected cell {cell} for bit {bit}")
            probes.write(f"  assign credit[{bit}] = ~dut.{name} .QN;\n")
    print(f"credit_probe: {WIDTH} credit flip-flops found")


if __name__ == "__main__":
    main()
