#!/usr/bin/env python3
"""Netlist cells for simulation"""

import argparse
import os
import re
import sys

INSTANCE = re.compile(r"^(\s*)(\\\S+|\w+)\s+(\\\S+\s|\w+)\s*\($")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
ONE = re.compile(r"^1'(h|b)1$")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\s*$")
DECLARATION = re.compile(r"^\s*(wire|input|output|inout)\s+(\[[^\]]*\]\s+)?(\\\S+\s|\w+)\s*;")
IDENTIFIER = re.compile(r"(?<![\w$'\\])(\\\S+\s|[A-Za-z_][\w$]*)")
NAME = re.compile(r"[A-Za-z_]\w*")
ESCAPED_PIN = re.compile(r"^(\s*)\.(\\\S+)\s\(")
TOKEN = re.compile(r"\s*([A-Za-z_]\w*|[01]|[()!'*&|+^])")


def parse_groups(text):
    """Read a Liberty file into nested (kind, name, attributes, groups) tuples"""
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S).replace("\\\n", " ")
    position = 0
    root = ("root", "", {}, [])
    stack = [root]
    pattern = re.compile(r'\s*(?:(\w+)\s*\(([^)]*)\)\s*\{|(\w+)\s*:\s*("[^"]*"|[^;]*);|(\w+)\s*\([^)]*\)\s*;|(\}))')
    while True:
        match = pattern.match(text, position)
        if not match:
            break
        position = match.end()
        if match.group(1):
            group = (match.group(1), match.group(2).strip().strip('"'), {}, [])
            stack[-1][3].append(group)
            stack.append(group)
        elif match.group(3):
            stack[-1][2][match.group(3)] = match.group(4).strip().strip('"')
        elif match.group(6):
            stack.pop()
    if text[position:].strip():
        sys.exit(f"cells: Liberty parse stopped at: {text[position:position + 80]!r}")
    return root


def to_verilog(function, pins):
    """Turn a Liberty function into a parenthesized Verilog expression over the connected nets"""
    tokens = TOKEN.findall(function)
    if "".join(tokens) != re.sub(r"\s", "", function):
        raise ValueError(f"unparsed function {function!r}")
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def operand():
        token = take()
        if token == "!":
            value = f"(~{operand()})"
        elif token == "(":
            value = disjunction()
            if take() != ")":
                raise ValueError(f"unbalanced function {function!r}")
        elif token in ("0", "1"):
            value = f"1'b{token}"
        elif token in pins:
            value = f"({pins[token]})"
        else:
            raise ValueError(f"unconnected pin {token} in {function!r}")
        while peek() == "'":
            take()
            value = f"(~{value})"
        return value

    def exclusive():
        value = operand()
        while peek() == "^":
            take()
            value = f"({value} ^ {operand()})"
        return value

    def conjunction():
        value = exclusive()
        while peek() in ("*", "&") or (peek() is not None and peek() not in ("+", "|", ")")):
            if peek() in ("*", "&"):
                take()
            value = f"({value} & {exclusive()})"
        return value

    def disjunction():
        value = conjunction()
        while peek() in ("+", "|"):
            take()
            value = f"({value} | {conjunction()})"
        return value

    result = disjunction()
    if position != len(tokens):
        raise ValueError(f"trailing tokens in {function!r}")
    return result


def read_cells(path):
    """Collect each cell's combinational outputs and its flip-flop, if any"""
    with open(path) as liberty:
        root = parse_groups(liberty.read())
    library = root[3][0]
    cells = {}
    for kind, name, attributes, groups in library[3]:
        if kind != "cell":
            continue
        outputs = {}
        flop = None
        latch = False
        for group in groups:
            if group[0] == "pin" and group[2].get("direction") == "output" and "function" in group[2]:
                outputs[group[1]] = group[2]["function"]
            elif group[0] == "ff":
                flop = (group[1].replace(" ", "").split(","), group[2])
            elif group[0] in ("latch", "statetable"):
                latch = True
        cells[name] = (outputs, flop, latch)
    return cells


def write_flop(output, indent, cell_name, pins, outputs, flop, register):
    """Write a flip-flop as a register of its own with the cell's clear and preset"""
    (state, inverse), attributes = flop
    clock = attributes.get("clocked_on", "")
    if clock not in pins:
        raise ValueError(f"{cell_name} has no clock connection")
    events = [f"posedge {pins[clock]}"]
    branches = []
    for kind, value in (("clear", "1'b0"), ("preset", "1'b1")):
        if kind not in attributes:
            continue
        names = NAME.findall(attributes[kind])
        if len(names) != 1 or names[0] not in pins:
            raise ValueError(f"{cell_name} has a {kind} that this script does not write: {attributes[kind]}")
        if ONE.match(pins[names[0]].strip()):
            continue
        active_low = "'" in attributes[kind] or "!" in attributes[kind]
        events.append(f"{'negedge' if active_low else 'posedge'} {pins[names[0]]}")
        branches.append((to_verilog(attributes[kind], pins), value))
    output.write(f"{indent}reg {register};\n")
    output.write(f"{indent}always @({' or '.join(events)})\n")
    for index, (condition, value) in enumerate(branches):
        output.write(f"{indent}  {'if' if index == 0 else 'else if'} ({condition}) {register} <= {value};\n")
    keyword = "else " if branches else ""
    output.write(f"{indent}  {keyword}{register} <= {to_verilog(attributes['next_state'], pins)};\n")
    internal = {**pins, state: register, inverse: f"~{register}"}
    for pin, function in outputs.items():
        if pin in pins:
            output.write(f"{indent}assign {pins[pin]} = {to_verilog(function, internal)};\n")


def plain_name(name):
    """Spell an escaped name as a plain identifier"""
    return "tcj_gl_" + re.sub(r"[^A-Za-z0-9_]", "_", name[1:])


def plain_ports(lines):
    """Rename the escaped ports of one module and the escaped pins of its instances, in place"""
    ports = []
    names = set()
    for line in lines:
        match = DECLARATION.match(line)
        if match:
            names.add(match.group(3).strip())
            if match.group(1) != "wire" and match.group(3).startswith("\\"):
                ports.append(match.group(3).strip())
    renamed = {f"{port} ": f"{plain_name(port)} " for port in ports}
    clashes = [name for name in renamed.values() if name.strip() in names]
    if clashes:
        raise ValueError(f"renamed ports clash with nets: {' '.join(clashes)}")
    pattern = re.compile("|".join(re.escape(port) for port in renamed)) if renamed else None
    for index, line in enumerate(lines):
        if "\\" not in line:
            continue
        line = ESCAPED_PIN.sub(lambda match: f"{match.group(1)}.{plain_name(match.group(2))}(", line)
        if pattern is not None:
            line = pattern.sub(lambda match: renamed[match.group(0)], line)
        lines[index] = line


def rewrite_module(lines, cells, output, counts, keep_cells):
    """Rewrite the cells of one module, with buffers on internal one-bit wires merged into their inputs"""
    ports = set()
    scalars = {}
    items = []
    children = set()
    pending = None
    for index, line in enumerate(lines):
        if pending is not None:
            match = CONNECTION.match(line)
            if match:
                if match.group(2).strip():
                    pending[2][match.group(1)] = match.group(2)
                continue
            if line.strip() != ");":
                raise ValueError(f"unexpected text in a cell instance: {line.strip()}")
            pending[3].append(line)
            items.append(pending)
            pending = None
            continue
        if ATTRIBUTE.match(line):
            continue
        match = INSTANCE.match(line)
        if match and match.group(2) in cells:
            pending = (match.group(1), match.group(2), {}, [line])
            continue
        if match:
            children.add(match.group(2))
        match = DECLARATION.match(line)
        if match:
            name = match.group(3).strip()
            if match.group(1) in ("input", "output", "inout"):
                ports.add(name)
            elif match.group(2) is None:
                scalars[name] = len(items)
        items.append(line)
    if pending is not None:
        raise ValueError("module ends inside a cell instance")

    # Find buffers whose output is an internal one-bit wire
    alias = {}
    for item in items:
        if isinstance(item, tuple):
            outputs, flop, latch = cells[item[1]]
            if flop is None and not latch and len(outputs) == 1:
                (pin, function), = outputs.items()
                net = item[2].get(pin, "").strip()
                if function.strip() in item[2] and net in scalars and net not in ports:
                    alias[net] = item[2][function.strip()]

    def resolve(net):
        seen = 0
        while net.strip() in alias:
            net = alias[net.strip()]
            seen += 1
            if seen > len(alias):
                raise ValueError(f"buffer loop through {net}")
        return net

    def substitute(match):
        return resolve(match.group(0)) if match.group(0).strip() in alias else match.group(0)

    # Write the module with merged buffers dropped and every other cell as assignments
    for item in items:
        if not isinstance(item, tuple):
            match = DECLARATION.match(item)
            if match and match.group(3).strip() in alias:
                continue
            if len(item) > 4000:
                item = item.replace(" , ", " ,\n")
            output.write(IDENTIFIER.sub(substitute, item) if alias else item)
            continue
        indent, cell_name, pins, text = item
        outputs, flop, latch = cells[cell_name]
        if flop is None and len(outputs) == 1 and next(iter(outputs)) in pins and pins[next(iter(outputs))].strip() in alias:
            counts["buffers merged"] += 1
            continue
        pins = {pin: resolve(net) for pin, net in pins.items()}

        # Keep the cell as an instance on the merged nets
        if keep_cells:
            output.write(text[0])
            connections = [f"{indent}  .{pin}({net})" for pin, net in pins.items()]
            output.write(",\n".join(connections) + "\n")
            output.write(text[-1])
            counts["flip-flops" if flop is not None else "combinational"] += 1
            continue
        if flop is not None:
            counts["flip-flops"] += 1
            write_flop(output, indent, cell_name, pins, outputs, flop, f"tcj_gl_ff_{counts['flip-flops']}")
            continue
        if latch:
            raise ValueError(f"{cell_name} is a latch, which this script does not write")
        for pin, function in outputs.items():
            if pin in pins:
                output.write(f"{indent}assign {pins[pin]} = {to_verilog(function, pins)};\n")
        counts["combinational"] += 1
    return children


def main():
    parser = argparse.ArgumentParser(description="Rewrite the standard cells of a netlist as assignments")
    parser.add_argument("liberty")
    parser.add_argument("netlist")
    parser.add_argument("output", help="netlist to write, or a folder for one file per module with --split")
    parser.add_argument("--keep-cells", action="store_true", help="merge the buffers only and keep the other cells")
    parser.add_argument("--split", action="store_true", help="write each module to a file of its own")
    parser.add_argument("--plain-ports", action="store_true", help="rename escaped ports to plain identifiers")
    parser.add_argument("--blocks", help="file to list the large modules that hold no other large module")
    parser.add_argument("--block-cells", type=int, default=8000, help="cells that make a module large")
    parser.add_argument("--top", default="tcj_top")
    args = parser.parse_args()

    cells = read_cells(args.liberty)
    print(f"cells: {len(cells)} cells read from {args.liberty}")
    counts = {"combinational": 0, "flip-flops": 0, "buffers merged": 0}
    sizes = {}
    children = {}
    lines = None
    if args.split:
        os.makedirs(args.output, exist_ok=True)
        output = None
    else:
        output = open(args.output, "w")
    with open(args.netlist) as netlist:
        for line in netlist:
            # Gather one module, rewrite it, pass everything else through
            if lines is None:
                if line.startswith("module "):
                    lines = [line]
                elif output is not None and not ATTRIBUTE.match(line):
                    output.write(line)
                continue
            lines.append(line)
            if not line.startswith("endmodule"):
                continue
            name = lines[0].split()[1].split("(")[0]
            before = counts["combinational"] + counts["flip-flops"]
            target = open(os.path.join(args.output, f"{name}.v"), "w") if args.split else output
            try:
                if args.plain_ports:
                    plain_ports(lines)
                children[name] = rewrite_module(lines, cells, target, counts, args.keep_cells)
            except ValueError as error:
                sys.exit(f"cells: module {name}: {error}")
            if args.split:
                target.close()
            sizes[name] = counts["combinational"] + counts["flip-flops"] - before
            print(f"cells: {name} rewritten, {counts['combinational']} cells, {counts['flip-flops']} flip-flops "
                  f"and {counts['buffers merged']} merged buffers so far", flush=True)
            lines = None
    if output is not None:
        output.close()
    if lines is not None:
        sys.exit(f"cells: {args.netlist} ends inside a module")
    print(f"cells: {len(sizes)} modules written to {args.output}")

    # List the large modules that hold no other, so that each is built once and alone
    if args.blocks:
        large = {name for name, size in sizes.items() if size >= args.block_cells and name != args.top}

        def below(name, seen):
            for child in children.get(name, ()):
                if child not in seen:
                    seen.add(child)
                    below(child, seen)
            return seen

        blocks = sorted((name for name in large if not below(name, set()) & large), key=lambda name: -sizes[name])
        with open(args.blocks, "w") as listing:
            listing.writelines(f"{name}\n" for name in blocks)
        print(f"cells: {len(blocks)} large modules listed in {args.blocks}: {' '.join(blocks)}")


if __name__ == "__main__":
    main()
