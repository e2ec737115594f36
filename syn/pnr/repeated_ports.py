#!/usr/bin/env python3
"""Output bits of a cut block that only repeat another port."""

import json
import sys


# Name one bit of a port as the netlist's port list does
def bit_name(name, width, index):
    return name if width == 1 else f"{name}[{index}]"


def main():
    netlist, block, aliases = sys.argv[1:4]
    ports = json.load(open(netlist))["modules"][block]["ports"]
    for name, port in ports.items():
        if port.get("offset", 0) or port.get("upto", 0):
            sys.exit(f"repeated_ports: port {name} of {block} does not count from bit 0 up")

    # Note every net that an input brings in
    owner = {}
    for name, port in ports.items():
        if port["direction"] == "input":
            for index, bit in enumerate(port["bits"]):
                owner.setdefault(bit, bit_name(name, len(port["bits"]), index))

    # Keep the bits of each output that bring a new net out, in order, and
    # list every bit that moves or goes with the bit that now stands for it
    plan = []
    lines = []
    for name, port in ports.items():
        if port["direction"] != "output":
            continue
        bits = port["bits"]
        kept = [index for index, bit in enumerate(bits)
                if not isinstance(bit, str) and bit not in owner]
        for index in kept:
            owner.setdefault(bits[index], bit_name(name, len(kept), kept.index(index)))
        if len(kept) == len(bits):
            continue
        for index, bit in enumerate(bits):
            if not isinstance(bit, str):
                lines.append(f"{bit_name(name, len(bits), index)}\t{owner[bit]}\n")
        plan.append(" ".join([name, *map(str, kept)]))

    with open(aliases, "w") as table:
        table.writelines(lines)
    print("\n".join(plan))


if __name__ == "__main__":
    main()
