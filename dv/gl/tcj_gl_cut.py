#!/usr/bin/env python3
"""Netlist reduction for the netlist tests"""

import argparse
import re
import sys

MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")
INSTANCE = re.compile(r"^  (\\\S+|\w+)\s+(\\\S+\s|\w+)\s*\($")
PORT = re.compile(r"^  (input|output|inout)\b")


def read_modules(path):
    modules = {}
    order = []
    name = None
    lines = []
    with open(path) as netlist:
        for line in netlist:
            match = MODULE.match(line)
            if match:
                name = match.group(1)
                lines = [line]
                continue
            if name is None:
                continue
            lines.append(line)
            if line.startswith("endmodule"):
                modules[name] = lines
                order.append(name)
                name = None
    if name is not None:
        sys.exit(f"cut: {path} ends inside module {name}")
    return modules, order


def children(lines):
    found = set()
    for line in lines:
        match = INSTANCE.match(line)
        if match:
            found.add(match.group(1))
    return found


def main():
    parser = argparse.ArgumentParser(description="Empty the named modules of a netlist and drop what they used")
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--top", default="tcj_top")
    parser.add_argument("--empty", nargs="*", default=[])
    parser.add_argument("--tie-low", action="store_true", help="drive the outputs of emptied modules low")
    args = parser.parse_args()

    # Read every module and check the names to empty
    modules, order = read_modules(args.netlist)
    print(f"cut: {len(modules)} modules read from {args.netlist}")
    missing = [name for name in args.empty + [args.top] if name not in modules]
    if missing:
        sys.exit(f"cut: no module {' '.join(missing)} in the netlist")

    # Keep the header and ports of each emptied module, and float its outputs or tie them low
    for name in args.empty:
        lines = modules[name]
        end = next(index for index, line in enumerate(lines) if line.rstrip().endswith(");"))
        ports = [line for line in lines[end + 1 :] if PORT.match(line)]
        ties = []
        if args.tie_low:
            for line in ports:
                if line.lstrip().startswith("output"):
                    port = line.strip().rstrip(";").split()[-1]
                    ties.append(f"  assign {port} = 0;\n")
        modules[name] = lines[: end + 1] + ports + ties + ["endmodule\n"]

    # Walk the hierarchy from the top and write the modules still used
    used = set()
    stack = [args.top]
    while stack:
        name = stack.pop()
        if name in used or name not in modules:
            continue
        used.add(name)
        stack.extend(children(modules[name]))
    cells = 0
    with open(args.output, "w") as output:
        for name in order:
            if name in used:
                output.writelines(modules[name])
                cells += sum(1 for line in modules[name] if line.startswith("  sg13g2_"))
    print(f"cut: {len(used)} modules and {cells} module-level cell instances written to {args.output}")
    outputs = "tied low" if args.tie_low else "floating"
    print(f"cut: emptied {' '.join(args.empty) if args.empty else 'nothing'}, outputs {outputs}")


if __name__ == "__main__":
    main()
