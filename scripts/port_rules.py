#!/usr/bin/env python3
# Unit boundary check

import argparse
import fnmatch
import json
import sys
import threading

FLOP_PREFIXES = ("$dff", "$adff", "$sdff", "$aldff", "$dffsr", "$_DFF", "$_SDFF", "$_DFFE", "$_SDFFE", "$_SDFFCE",
                 "$_ALDFF", "$_DFFSR")
BITWISE = {"$and", "$or", "$xor", "$xnor", "$not", "$pos", "$buf", "$_AND_", "$_OR_", "$_XOR_", "$_XNOR_", "$_NOT_",
           "$_BUF_", "$_NAND_", "$_NOR_", "$_ANDNOT_", "$_ORNOT_"}
WIRING = {"$pos", "$buf", "$_BUF_"}
CARRY = {"$add", "$sub", "$neg", "$mul"}
SELECTS = {"$mux", "$pmux", "$bmux", "$shiftx", "$demux", "$_MUX_"}
DECODES = {"$eq", "$ne", "$eqx", "$nex", "$not", "$logic_not", "$reduce_and", "$reduce_or", "$reduce_bool", "$or",
           "$logic_or", "$and", "$logic_and", "$_NOT_", "$_OR_", "$_AND_"}
GATES = {"$and", "$logic_and", "$or", "$logic_or", "$_AND_", "$_OR_"}
# Output classes, in the order of the summary
CLASSES = ("flop", "select", "gate", "constant", "input", "logic")
PASSING = ("flop", "select", "gate", "constant")


def plural(count, noun):
    return f"{count} {noun}{'' if count == 1 else 's'}"


def is_flop(cell_type):
    return cell_type.startswith(FLOP_PREFIXES)


def parameter(cell, name, default=0):
    value = cell["parameters"].get(name, default)
    if isinstance(value, str):
        return int(value.replace("x", "0").replace("z", "0"), 2) if value else 0
    return value


def bit_names(ports, direction):
    names = []
    bits = []
    for port, info in ports.items():
        if info["direction"] != direction:
            continue
        width = len(info["bits"])
        offset = info.get("offset", 0)
        for index, bit in enumerate(info["bits"]):
            number = offset + (width - 1 - index if info.get("upto") else index)
            names.append((port, f"{port}[{number}]" if width > 1 else port))
            bits.append(bit)
    return names, bits


class Module:
    def __init__(self, name, body, units):
        self.name = name
        self.cells = body["cells"]
        self.units = units
        self.input_names, self.input_bits = bit_names(body["ports"], "input")
        self.output_names, self.output_bits = bit_names(body["ports"], "output")
        self.input_index = {}
        for index, bit in enumerate(self.input_bits):
            self.input_index.setdefault(bit, index)
        self.driver = {}
        for cell_name, cell in self.cells.items():
            directions = cell.get("port_directions", {})
            if cell["type"] in units:
                directions = units[cell["type"]].directions
            for port, bits in cell["connections"].items():
                if directions.get(port) == "output":
                    for index, bit in enumerate(bits):
                        if not isinstance(bit, str):
                            self.driver[bit] = (cell_name, port, index)
        self.directions = {port: info["direction"] for port, info in body["ports"].items()}
        self.dep_memo = {}
        self.kind_memo = {}

    # List the bits a cell output bit depends on combinationally
    def fanin(self, cell_name, port, index):
        cell = self.cells[cell_name]
        kind = cell["type"]
        pins = cell["connections"]
        if is_flop(kind):
            return []
        if kind in self.units:
            unit = self.units[kind]
            mask = unit.output_deps[unit.output_position[(port, index)]]
            result = []
            position = 0
            while mask:
                if mask & 1:
                    in_port, in_index = unit.input_position[position]
                    result.append(pins[in_port][in_index])
                mask >>= 1
                position += 1
            return result
        if kind in BITWISE:
            result = []
            for operand in ("A", "B"):
                bits = pins.get(operand)
                if not bits:
                    continue
                if index < len(bits):
                    result.append(bits[index])
                elif parameter(cell, operand + "_SIGNED"):
                    result.append(bits[-1])
            return result
        if kind in ("$mux", "$_MUX_"):
            return [pins["A"][index], pins["B"][index]] + pins["S"]
        if kind == "$pmux":
            width = len(pins["A"])
            return [pins["A"][index]] + pins["B"][index::width] + pins["S"]
        if kind == "$bmux":
            width = len(pins["Y"])
            return pins["A"][index::width] + pins["S"]
        if kind == "$demux":
            width = len(pins["A"])
            return [pins["A"][index % width]] + pins["S"]
        if kind in CARRY:
            result = []
            for operand in ("A", "B"):
                bits = pins.get(operand, [])
                if index < len(bits) and not parameter(cell, operand + "_SIGNED"):
                    result += bits[: index + 1]
                else:
                    result += bits
            return result
        if kind == "$mem_v2":
            width = parameter(cell, "WIDTH")
            address_bits = parameter(cell, "ABITS")
            read_port = index // width
            if (parameter(cell, "RD_CLK_ENABLE") >> read_port) & 1:
                return []
            return (pins["RD_ADDR"][read_port * address_bits:(read_port + 1) * address_bits]
                    + [pins["RD_EN"][read_port]])
        # Take every input of any other cell
        directions = cell.get("port_directions", {})
        return [bit for pin, bits in pins.items() if directions.get(pin) == "input" for bit in bits]

    # Give the module input bits that reach a bit without a flop, as a bit set
    def dep(self, bit):
        if isinstance(bit, str):
            return 0
        memo = self.dep_memo.get(bit)
        if memo is not None:
            return memo
        if bit in self.input_index:
            value = 1 << self.input_index[bit]
        elif bit not in self.driver:
            value = 0
        else:
            self.dep_memo[bit] = 0
            value = 0
            for source in self.fanin(*self.driver[bit]):
                value |= self.dep(source)
        self.dep_memo[bit] = value
        return value

    # Classify a bit that no input reaches
    def kind(self, bit):
        if bit in self.input_index:
            return "input"
        if isinstance(bit, str) or bit not in self.driver:
            return "constant"
        memo = self.kind_memo.get(bit)
        if memo is not None:
            return memo
        self.kind_memo[bit] = "logic"
        cell_name, port, index = self.driver[bit]
        cell = self.cells[cell_name]
        cell_type = cell["type"]
        pins = cell["connections"]
        if is_flop(cell_type):
            value = "flop"
        elif cell_type in self.units:
            unit = self.units[cell_type]
            value = unit.output_class[unit.output_position[(port, index)]]

            # A unit output that an input of its own reaches crosses the unit combinationally
            if value == "input":
                value = "logic"
        elif cell_type in WIRING:
            value = self.kind(pins["A"][index]) if index < len(pins["A"]) else "constant"
        elif cell_type in SELECTS or cell_type == "$mem_v2":
            value = self.select_kind(cell, cell_type, pins, index)
        elif cell_type in GATES:
            value = self.gate_kind(cell_type, pins, index)
        else:
            value = "logic"
        self.kind_memo[bit] = value
        return value

    # An AND or OR of a flop with a flop, a constant or a select is a select with a constant data input
    def gate_kind(self, cell_type, pins, index):
        if cell_type.startswith("$logic"):
            if len(pins["A"]) != 1 or len(pins["B"]) != 1:
                return "logic"
            operands = [pins["A"][0], pins["B"][0]]
        else:
            if index >= len(pins["A"]) or index >= len(pins["B"]):
                return "logic"
            operands = [pins["A"][index], pins["B"][index]]
        kinds = [self.kind(bit) for bit in operands]
        if "flop" in kinds and all(kind in ("flop", "constant", "select") for kind in kinds):
            return "gate"
        return "logic"

    def select_kind(self, cell, cell_type, pins, index):
        if cell_type == "$mem_v2":
            width = parameter(cell, "WIDTH")
            read_port = index // width
            if (parameter(cell, "RD_CLK_ENABLE") >> read_port) & 1:
                return "flop"
            address_bits = parameter(cell, "ABITS")
            data = []
            selects = pins["RD_ADDR"][read_port * address_bits:(read_port + 1) * address_bits]
            selects = selects + [pins["RD_EN"][read_port]]
        else:
            select_pin = "B" if cell_type == "$shiftx" else "S"
            selects = pins[select_pin]
            data = [bit for pin in ("A", "B") if pin != select_pin for bit in pins.get(pin, [])]
            if cell_type in ("$mux", "$_MUX_"):
                data = [pins["A"][index], pins["B"][index]]
            elif cell_type == "$pmux":
                width = len(pins["A"])
                data = [pins["A"][index]] + pins["B"][index::width]
            elif cell_type == "$bmux":
                data = pins["A"][index::len(pins["Y"])]
            elif cell_type == "$demux":
                data = [pins["A"][index % len(pins["A"])]]
        if not all(self.select_grade(bit, 2) for bit in selects):
            return "logic"
        if all(self.kind(bit) in ("flop", "select", "gate", "constant") for bit in data):
            return "select"
        return "logic"

    # A select is a flop, a constant, or a compare of flops as the front end writes a case statement
    def select_grade(self, bit, depth):
        if self.kind(bit) in ("flop", "constant"):
            return True
        if depth == 0 or isinstance(bit, str) or bit not in self.driver:
            return False
        cell_name, _, _ = self.driver[bit]
        cell = self.cells[cell_name]
        if cell["type"] not in DECODES:
            return False
        directions = cell.get("port_directions", {})
        return all(self.select_grade(source, depth - 1) for pin, bits in cell["connections"].items()
                   if directions.get(pin) == "input" for source in bits)

    def describe(self, cell_name):
        cell = self.cells[cell_name]
        source = cell.get("attributes", {}).get("src", "")
        return f"{cell_name} ({cell['type']}{', ' + source if source else ''})"

    # Find the first cell below an output that is neither a flop nor a select on flops
    def culprit(self, bit, depth=0):
        if isinstance(bit, str) or bit not in self.driver or depth > 1000:
            return None
        cell_name, port, index = self.driver[bit]
        cell = self.cells[cell_name]
        cell_type = cell["type"]
        pins = cell["connections"]
        if cell_type in WIRING:
            return self.culprit(pins["A"][index], depth + 1)
        if cell_type in SELECTS:
            select_pin = "B" if cell_type == "$shiftx" else "S"
            for select in pins[select_pin]:
                if not self.select_grade(select, 2):
                    return f"the select of {self.describe(cell_name)} comes from " \
                           f"{self.describe(self.driver[select][0]) if select in self.driver else 'no driver'}"
            for pin, bits in pins.items():
                if pin in (select_pin, "Y"):
                    continue
                for source in bits:
                    if self.kind(source) not in PASSING:
                        return self.culprit(source, depth + 1)
        return self.describe(cell_name)

    # Follow one path from an input bit back from an output bit, naming its cells
    def path(self, output_bit, input_position):
        mask = 1 << input_position
        cells = []
        bit = output_bit
        for _ in range(100000):
            if bit in self.input_index and self.input_index[bit] == input_position:
                return cells
            cell_name, port, index = self.driver[bit]
            cells.append(self.describe(cell_name))
            for candidate in self.fanin(cell_name, port, index):
                if self.dep(candidate) & mask:
                    bit = candidate
                    break
            else:
                return cells
        return cells

    # Check that an allowed path passes only selects whose select is from flops, and count their levels
    def select_levels(self, bit, mask, memo):
        if bit in self.input_index and (1 << self.input_index[bit]) & mask:
            return 0
        if bit in memo:
            return memo[bit]
        memo[bit] = None
        cell_name, port, index = self.driver[bit]
        cell = self.cells[cell_name]
        cell_type = cell["type"]
        pins = cell["connections"]
        if cell_type in WIRING:
            levels = self.select_levels(pins["A"][index], mask, memo)
        elif cell_type in ("$mux", "$_MUX_", "$pmux", "$bmux"):
            select_pin = "S"
            if not all(self.select_grade(select, 2) for select in pins[select_pin]):
                levels = None
            else:
                levels = 0
                data = [pins["A"][index], pins["B"][index]] if cell_type in ("$mux", "$_MUX_") else None
                if cell_type == "$pmux":
                    data = [pins["A"][index]] + pins["B"][index::len(pins["A"])]
                elif cell_type == "$bmux":
                    data = pins["A"][index::len(pins["Y"])]
                for source in data:
                    if self.dep(source) & mask:
                        below = self.select_levels(source, mask, memo)
                        levels = None if below is None or levels is None else max(levels, below + 1)
        else:
            levels = None
        memo[bit] = levels
        return levels


class Unit:
    def __init__(self, module):
        self.directions = module.directions
        self.input_position = []
        self.output_position = {}
        counters = {}
        for port, _ in module.input_names:
            self.input_position.append((port, counters.get(port, 0)))
            counters[port] = counters.get(port, 0) + 1
        counters = {}
        for position, (port, _) in enumerate(module.output_names):
            self.output_position[(port, counters.get(port, 0))] = position
            counters[port] = counters.get(port, 0) + 1
        self.output_deps = [module.dep(bit) for bit in module.output_bits]
        self.output_class = []
        for bit, deps in zip(module.output_bits, self.output_deps):
            self.output_class.append("input" if deps else module.kind(bit))


def read_rules(path):
    rules = []
    with open(path) as table:
        for number, line in enumerate(table, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "unit":
                continue
            if len(fields) != 5 or fields[3] not in ("select", "known") or not fields[4].strip():
                raise ValueError(f"{path}:{number}: want unit, input, output, select or known, and a reason")
            rules.append({"line": number, "unit": fields[0], "inputs": fields[1].split(","),
                          "outputs": fields[2].split(","), "kind": fields[3], "reason": fields[4], "hits": 0})
    return rules


def matches(patterns, name):
    return any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns)


def rule_for(rules, unit_names, input_port, output_port):
    for rule in rules:
        if not any(fnmatch.fnmatchcase(name, rule["unit"]) for name in unit_names):
            continue
        if input_port is None and rule["kind"] != "known":
            continue
        if not matches(rule["outputs"], output_port):
            continue
        if input_port is None or matches(rule["inputs"], input_port):
            return rule
    return None


def check_module(label, unit_names, module, rules, report):
    failures = 0
    counts = dict.fromkeys(CLASSES, 0)
    groups = {}
    logic_groups = {}
    select_checks = {}
    unit = Unit(module)
    for position, (bit, deps) in enumerate(zip(module.output_bits, unit.output_deps)):
        output_port, output_name = module.output_names[position]
        kind = unit.output_class[position]
        counts[kind] += 1
        if kind == "logic":
            rule = rule_for(rules, unit_names, None, output_port)
            key = (output_port, rule["line"] if rule else None)
            logic_groups.setdefault(key, [rule, []])[1].append(output_name)
            continue
        input_position = 0
        while deps:
            if deps & 1:
                input_port, input_name = module.input_names[input_position]
                rule = rule_for(rules, unit_names, input_port, output_port)
                key = (input_port, output_port)
                group = groups.setdefault(key, {"rule": rule, "pairs": 0, "example": None, "names": []})
                group["pairs"] += 1
                group["names"].append(f"{input_name} -> {output_name}")
                if group["example"] is None:
                    group["example"] = (input_name, output_name, bit, input_position)
                if rule and rule["kind"] == "select":
                    check = select_checks.setdefault(key, {"levels": set(), "bad": None})
                    levels = module.select_levels(bit, 1 << input_position, {})
                    if levels is None and check["bad"] is None:
                        check["bad"] = (input_name, output_name, bit, input_position)
                    check["levels"].add(levels)
            deps >>= 1
            input_position += 1

    summary = ", ".join(f"{counts[kind]} {kind}" for kind in CLASSES if counts[kind])
    print(f"check-ports: {label}: {len(module.input_bits)} input and {len(module.output_bits)} output bits, "
          f"outputs {summary}")
    report.append(f"== {label}")
    report.append(f"outputs: {summary}")

    # Report every output that leaves through logic
    for (output_port, _), (rule, names) in sorted(logic_groups.items(), key=lambda item: item[0][0]):
        if rule:
            rule["hits"] += 1
            line = f"{label}: {output_port} leaves through logic ({plural(len(names), 'bit')}), " \
                   f"allowed by rule line {rule['line']}"
        else:
            failures += 1
            shown = ", ".join(names[:4]) + (", ..." if len(names) > 4 else "")
            line = f"{label}: FAIL {output_port} leaves through logic ({plural(len(names), 'bit')}: {shown})"
        print(f"check-ports: {line}")
        report.append(line)
        position = module.output_names.index((output_port, names[0]))
        report.append(f"    {names[0]} from {module.culprit(module.output_bits[position])}")
        report.append(f"    bits {', '.join(names)}")

    # Report every combinational path from an input port to an output port
    for (input_port, output_port), group in sorted(groups.items()):
        rule = group["rule"]
        input_name, output_name, bit, input_position = group["example"]
        text = f"{input_port} -> {output_port}: {plural(group['pairs'], 'bit pair')}, " \
               f"e.g. {input_name} -> {output_name}"
        if rule:
            rule["hits"] += 1
            check = select_checks.get((input_port, output_port))
            if check and check["bad"]:
                failures += 1
                input_name, output_name, bit, input_position = check["bad"]
                line = f"{label}: FAIL {text}: a path passes logic other than a select on flops " \
                       f"({input_name} -> {output_name})"
            else:
                levels = sorted(level for level in (check or {}).get("levels", ()) if level is not None)
                depth = f", {levels[0]} to {levels[-1]} select levels" if levels else ""
                line = f"{label}: {text}{depth}, allowed by rule line {rule['line']}"
                print(f"check-ports: {line}")
                report.append(line)
                report += [f"    pair {pair}" for pair in group["names"]]
                continue
        else:
            failures += 1
            line = f"{label}: FAIL {text}"
        print(f"check-ports: {line}")
        report.append(line)
        for cell in module.path(bit, input_position):
            report.append(f"    through {cell}")
        report += [f"    pair {pair}" for pair in group["names"]]
    return failures, unit


def run(arguments):
    try:
        with open(arguments.netlist) as netlist:
            design = json.load(netlist)
        rules = read_rules(arguments.rules)
    except (OSError, ValueError) as error:
        print(f"check-ports: cannot read the inputs: {error}")
        return 1
    modules = design.get("modules", {})
    top = modules.get(arguments.top)
    if not top:
        print(f"check-ports: the netlist holds no module {arguments.top}")
        return 1
    unit_types = {cell["type"] for cell in top["cells"].values() if cell["type"] in modules}
    instances = {cell["type"]: name for name, cell in top["cells"].items() if cell["type"] in modules}
    if not unit_types:
        print(f"check-ports: {arguments.top} instantiates no unit, so the hierarchy was lost")
        return 1
    for name, body in modules.items():
        if name in unit_types:
            for cell in body["cells"].values():
                if cell["type"] in modules:
                    print(f"check-ports: unit {name} still holds an instance of {cell['type']}")
                    return 1

    failures = 0
    report = []
    units = {}
    print(f"check-ports: {len(unit_types)} units below {arguments.top}")
    for module_type in sorted(unit_types, key=lambda name: instances[name]):
        source = module_type.split("$")[0]
        label = f"{instances[module_type]} ({source})"
        module = Module(module_type, modules[module_type], {})
        found, units[module_type] = check_module(label, [instances[module_type], source], module, rules, report)
        failures += found

    module = Module(arguments.top, top, units)
    found, _ = check_module(arguments.top, [arguments.top], module, rules, report)
    failures += found

    # Name the allowed cases that were not found
    for rule in rules:
        if rule["hits"] == 0:
            line = f"rule line {rule['line']} ({rule['unit']} {','.join(rule['outputs'])}, {rule['kind']}) " \
                   f"matched nothing"
            print(f"check-ports: {line}")
            report.append(line)
    if arguments.report:
        with open(arguments.report, "w") as output:
            output.write("\n".join(report) + "\n")
    known = sum(1 for rule in rules if rule["hits"] and rule["kind"] == "known")
    print(f"check-ports: {plural(failures, 'failure')}, {plural(known, 'listed known issue')} found, "
          f"report in {arguments.report or 'no file'}")
    print("PASS check-ports" if failures == 0 else "FAIL check-ports")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description="Check unit and top outputs for paths from inputs and for logic")
    parser.add_argument("netlist", help="Yosys JSON netlist with every unit kept as a module")
    parser.add_argument("--rules", required=True, help="allowed paths and outputs, tab separated")
    parser.add_argument("--top", default="tcj_top")
    parser.add_argument("--report", help="file for the full report")
    arguments = parser.parse_args()

    # Deep cones recurse far, so run on a large stack
    sys.setrecursionlimit(1000000)
    threading.stack_size(1 << 29)
    result = []
    worker = threading.Thread(target=lambda: result.append(run(arguments)))
    worker.start()
    worker.join()
    sys.exit(result[0] if result else 1)


if __name__ == "__main__":
    main()
