#!/usr/bin/env python3
"""Synthesis and timing report of a shipped build."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

CORNERS = ("slow", "fast")
PATH_COUNT = 20


class ReportError(Exception):
    pass


def progress(message):
    print(f"synth_report: {message}", file=sys.stderr, flush=True)


# Read a summary that the STA script finished
def read_summary(folder):
    path = Path(folder) / "summary.txt"
    if not path.exists():
        raise ReportError(f"missing timing summary {path}")
    values = {}
    lines = path.read_text().split("\n")
    if "complete" not in lines:
        raise ReportError(f"timing summary {path} is cut short")
    for line in lines:
        if not line or line == "complete":
            continue
        match = re.fullmatch(r"(\w+) (-?[0-9.]+)", line)
        if not match:
            raise ReportError(f"unparsed line in {path}: {line}")
        values[match.group(1)] = float(match.group(2))
    return values


# Read a path list: slack, delay, start point, end point
def read_paths(path):
    path = Path(path)
    if not path.exists():
        raise ReportError(f"missing path list {path}")
    paths = []
    ended = False
    for line in path.read_text().split("\n"):
        if line == "# end of list":
            ended = True
            continue
        if not line:
            continue
        fields = line.split("\t")
        if len(fields) != 4 or ended:
            raise ReportError(f"unparsed line in {path}: {line}")
        paths.append(
            {
                "slack": float(fields[0]),
                "delay": float(fields[1]),
                "start": fields[2],
                "end": fields[3],
            }
        )
    if not ended:
        raise ReportError(f"path list {path} is cut short")
    return paths


# Read cell areas and sequential cells from Liberty files
def read_liberty(files):
    cells = {}
    for name in files:
        current = None
        for line in Path(name).read_text(errors="replace").split("\n"):
            match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
            if match:
                current = {"area": None, "flop": False, "latch": False}
                cells[match.group(1)] = current
                continue
            if current is None:
                continue
            match = re.match(r"\s*area\s*:\s*([0-9.eE+-]+)", line)
            if match and current["area"] is None:
                current["area"] = float(match.group(1))
            elif re.match(r"\s*ff\s*\(", line):
                current["flop"] = True
            elif re.match(r"\s*latch\s*\(", line):
                current["latch"] = True
    if not cells:
        raise ReportError("no cell found in the Liberty files")
    return cells


IDENT = r"(?:\\\S+|[A-Za-z_][\w$]*)"


# Read a hierarchical netlist into modules, instances and wire widths
def read_netlist(path):
    path = Path(path)
    if not path.exists():
        raise ReportError(f"missing netlist {path}")
    modules = {}
    module = None
    instance = None
    for line in path.read_text().split("\n"):
        match = re.match(rf"module ({IDENT})\s*\(", line)
        if match:
            module = {"instances": [], "widths": {}, "ports": {}}
            modules[match.group(1).lstrip("\\")] = module
            continue
        if module is None:
            continue
        if line.startswith("endmodule"):
            module = None
            continue
        match = re.match(rf"  (input|output|inout|wire)\s+(?:\[(\d+):(\d+)\]\s+)?({IDENT})\s*;", line)
        if match:
            width = 1
            if match.group(2) is not None:
                width = abs(int(match.group(2)) - int(match.group(3))) + 1
            name = match.group(4).lstrip("\\")
            module["widths"][name] = width
            if match.group(1) != "wire":
                module["ports"][name] = (match.group(1), width)
            continue
        match = re.match(rf"  ({IDENT})\s+({IDENT})\s*\($", line)
        if match and match.group(1) not in ("assign", "wire", "reg"):
            instance = {
                "type": match.group(1).lstrip("\\"),
                "name": match.group(2).lstrip("\\"),
                "pins": {},
            }
            module["instances"].append(instance)
            continue
        match = re.match(r"\s+\.(\w+)\((.*)\),?$", line)
        if match and instance is not None:
            instance["pins"][match.group(1)] = match.group(2)
    if not modules:
        raise ReportError(f"no module found in {path}")
    return modules


# Count cells, area, flops and macros below one module
def count_module(name, modules, library, cache):
    if name in cache:
        return cache[name]
    total = {"cells": 0, "area": 0.0, "macro_area": 0.0, "flops": 0, "latches": 0,
             "macros": defaultdict(int)}
    for instance in modules[name]["instances"]:
        kind = instance["type"]
        if kind in modules:
            below = count_module(kind, modules, library, cache)
            for key in ("cells", "area", "macro_area", "flops", "latches"):
                total[key] += below[key]
            for macro, count in below["macros"].items():
                total["macros"][macro] += count
            continue
        if kind not in library:
            raise ReportError(f"cell type {kind} is neither a module nor a Liberty cell")
        cell = library[kind]
        if kind.startswith("RM_IHPSG13"):
            total["macros"][kind] += 1
            total["macro_area"] += cell["area"] or 0.0
            continue
        total["cells"] += 1
        total["area"] += cell["area"] or 0.0
        total["flops"] += cell["flop"]
        total["latches"] += cell["latch"]
    cache[name] = total
    return total


# Split a connection into single-bit references
def expand_bits(expression, widths):
    bits = []
    expression = expression.strip()
    if expression.startswith("{"):
        parts = expression.strip("{} ").split(",")
    else:
        parts = [expression]
    for part in parts:
        part = part.strip()
        if re.fullmatch(r"\d+'[bhdo][0-9a-fA-FxXzZ_]+", part) or not part:
            continue
        match = re.fullmatch(r"(\\\S+|[A-Za-z_][\w$]*)\s*(?:\[(\d+)(?::(\d+))?\])?", part)
        if not match:
            raise ReportError(f"unparsed connection: {part}")
        name = match.group(1).lstrip("\\")
        if match.group(2) is None:
            width = widths.get(name, 1)
            bits.extend(f"{name}[{i}]" if width > 1 else name for i in range(width))
        elif match.group(3) is None:
            bits.append(f"{name}[{match.group(2)}]")
        else:
            high, low = int(match.group(2)), int(match.group(3))
            step = 1 if high >= low else -1
            bits.extend(f"{name}[{i}]" for i in range(low, high + step, step))
    return bits


def is_voter(name):
    return re.fullmatch(r"tcj_tmr(_\d+)?", name) is not None


def is_copy(name):
    return re.fullmatch(r"tcj_tmr_copy(_\d+)?", name) is not None


# Count the instances of every module type below a top, with multiplicity
def instance_counts(top, children):
    counts = defaultdict(int)

    def walk(name, factor):
        for kind in children.get(name, []):
            counts[kind] += factor
            if kind in children:
                walk(kind, factor)

    walk(top, 1)
    return counts


# List every module below a top once, depth first in the order of first use,
# with its depth and its instance count over the whole design
def distinct_modules(top, modules):
    children = {name: [i["type"] for i in module["instances"] if i["type"] in modules]
                for name, module in modules.items()}
    counts = instance_counts(top, children)
    order = []
    seen = set()

    def walk(name, depth):
        for kind in children[name]:
            if kind in seen:
                continue
            seen.add(kind)
            order.append((depth, kind, counts[kind]))
            walk(kind, depth + 1)

    walk(top, 0)
    return order


# Check every triplicated register against the elaborated design. Identical
# registers share one module, so the voters are counted as instances.
def check_triplication(modules, library, elaborated, top, cache):
    lines = []
    expected = instance_counts(top, elaborated)
    voters_expected = sum(n for kind, n in expected.items() if is_voter(kind))
    if voters_expected == 0:
        lines.append("FAIL: no triplicated register (tcj_tmr) is in the elaborated design.")
        return lines, False
    children = {name: [i["type"] for i in module["instances"]] for name, module in modules.items()}
    found = instance_counts(top, children)
    voter_types = sorted(kind for kind in found if is_voter(kind))
    voters_found = sum(found[kind] for kind in voter_types)
    lines.append(f"{voters_expected} triplicated registers in the elaborated design, "
                 f"{voters_found} kept as voter instances of {len(voter_types)} modules.")
    passed = voters_found == voters_expected
    if not passed:
        lines.append("FAIL: voters flattened or removed")
    for voter in voter_types:
        module = modules[voter]
        copies = [i for i in module["instances"] if is_copy(i["type"])]
        problems = []
        if len(copies) != 3:
            problems.append(f"{len(copies)} copies instead of 3")
        read_bits = set()
        for instance in module["instances"]:
            if is_copy(instance["type"]):
                continue
            for expression in instance["pins"].values():
                read_bits.update(expand_bits(expression, module["widths"]))
        for copy in copies:
            width = modules[copy["type"]]["ports"].get("q", (None, 0))[1]
            flops = count_module(copy["type"], modules, library, cache)["flops"]
            if flops != width:
                problems.append(f"{copy['name']} holds {flops} of {width} flops")
            bits = expand_bits(copy["pins"].get("q", ""), module["widths"])
            unread = [b for b in bits if b not in read_bits]
            if len(bits) != width or unread:
                problems.append(f"voter reads {len(bits) - len(unread)} of {width} bits of {copy['name']}")
        if problems:
            passed = False
            lines.append(f"FAIL: {voter} ({found[voter]} instances): {'; '.join(problems)}")
        else:
            width = modules[copies[0]["type"]]["ports"]["q"][1]
            lines.append(f"ok: {voter} ({found[voter]} instances): 3 copies of {width} flops, "
                         f"all read by the voter")
    return lines, passed


# Name the register group of a pin: drop the pin, the flop suffix and every index
def register_group(pin):
    name = pin.rsplit("/", 1)[0] if "/" in pin else pin
    name = re.sub(r"\$_[A-Z0-9_]+$", "", name)
    name = re.sub(r"/_\d+_", "/_*_", name)
    return re.sub(r"\[\d+\]", "[*]", name)


# Fold endpoints into stages, from one register group to another
def stage_groups(paths):
    groups = {}
    for path in paths:
        key = (register_group(path["start"]), register_group(path["end"]))
        count, worst = groups.get(key, (0, 0.0))
        groups[key] = (count + 1, max(worst, path["delay"]))
    return sorted(groups.items(), key=lambda item: -item[1][1])


# Name the unit of a pin from its top-level instance
def unit_of(pin):
    parts = pin.split("/")
    return parts[0] if len(parts) > 2 else "top"


def format_table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    lines = ["  ".join(str(cell).ljust(widths[i]) if i == 0 else str(cell).rjust(widths[i])
                       for i, cell in enumerate(row)).rstrip() for row in [header] + rows]
    lines.insert(1, "  ".join("-" * w for w in widths))
    return lines


# Read elapsed times from the flow's logs
def run_time(log_folder):
    total = 0.0
    logs = sorted(Path(log_folder).glob("1_*.log"))
    if not logs:
        raise ReportError(f"no synthesis log in {log_folder}")
    for log in logs:
        matches = re.findall(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)", log.read_text(errors="replace"))
        if not matches:
            raise ReportError(f"no elapsed time in {log}")
        hours, minutes, seconds = matches[-1]
        total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    return total


def build_report(args):
    lines = [f"Build: {args.build}", ""]
    reference = read_summary(args.reference)
    limit = reference["internal_delay"]

    # Cells, area and flops per unit
    progress(f"reading {args.netlist}")
    library = read_liberty(args.liberty)
    modules = read_netlist(args.netlist)
    top = args.top
    if top not in modules:
        raise ReportError(f"top module {top} is not in the netlist")
    cache = {}
    units = []
    own = {"instances": [i for i in modules[top]["instances"] if i["type"] not in modules],
           "widths": {}, "ports": {}}
    modules["(top level)"] = own
    units.append(("top", "top level", count_module("(top level)", modules, library, cache)))
    for instance in modules[top]["instances"]:
        if instance["type"] in modules:
            label = f"{instance['name']} ({instance['type'].split('$')[0]})"
            units.append((instance["name"], label,
                          count_module(instance["type"], modules, library, cache)))
    whole = count_module(top, modules, library, cache)

    lines.append("Units")
    rows = []
    for _, name, total in units + [("total", "total", whole)]:
        macros = sum(total["macros"].values())
        rows.append([name, total["cells"], f"{total['area']:.0f}", total["flops"],
                     total["latches"], macros, f"{total['macro_area']:.0f}",
                     f"{total['area'] + total['macro_area']:.0f}"])
    lines += format_table(["unit", "cells", "cell um2", "flops", "latches", "macros",
                           "macro um2", "total um2"], rows)
    lines.append("")

    # Every distinct module below the units, once, with its instance count
    lines.append("Distinct modules (figures per instance, sub-modules included)")
    rows = []
    for depth, name, count in distinct_modules(top, modules):
        total = count_module(name, modules, library, cache)
        rows.append(["  " * depth + name, count, total["cells"], total["flops"],
                     f"{total['area']:.0f}", sum(total["macros"].values()),
                     f"{total['area'] + total['macro_area']:.0f}"])
    lines += format_table(["module", "instances", "cells", "flops", "cell um2", "macros",
                           "total um2"], rows)
    lines.append("")

    lines.append("Macros")
    if whole["macros"]:
        lines += format_table(["type", "count"], [[k, v] for k, v in sorted(whole["macros"].items())])
    else:
        lines.append("none")
    lines.append("")

    # Slack per corner
    lines.append(f"Timing at {args.period_label}")
    rows = []
    summaries = {}
    for corner in CORNERS:
        summary = read_summary(Path(args.sta) / corner)
        summaries[corner] = summary
        rows.append([corner, f"{summary['setup_wns']:.3f}", f"{summary['setup_tns']:.3f}",
                     f"{summary['hold_wns']:.3f}", f"{summary['hold_tns']:.3f}",
                     f"{summary['internal_delay']:.3f}"])
    lines += format_table(["corner", "setup worst slack", "setup TNS", "hold worst slack",
                           "hold TNS", "worst reg-to-reg delay"], rows)
    lines.append("")

    for corner in CORNERS:
        paths = read_paths(Path(args.sta) / corner / "setup_paths.tsv")
        lines.append(f"Worst {PATH_COUNT} setup paths at the {corner} corner (one per endpoint)")
        lines += format_table(["slack", "start point", "end point"],
                              [[f"{p['slack']:.3f}", p["start"], p["end"]] for p in paths])
        lines.append("")
    paths = read_paths(Path(args.sta) / "fast" / "hold_paths.tsv")
    lines.append(f"Worst {PATH_COUNT} hold paths at the fast corner")
    lines += format_table(["slack", "start point", "end point"],
                          [[f"{p['slack']:.3f}", p["start"], p["end"]] for p in paths])
    lines.append("")

    # Stage rule
    violators = read_paths(Path(args.sta) / "slow" / "stage_paths.tsv")
    if int(summaries["slow"].get("stage_violators", -1)) != len(violators):
        raise ReportError("stage rule list does not match its count")
    lines.append("Stage rule")
    lines.append(f"Reference stage (registered 16-bit add and 16-bit compare), register to "
                 f"register at the slow corner: {limit:.3f} ns")
    by_unit = defaultdict(list)
    for path in violators:
        by_unit[unit_of(path["end"])].append(path)
    unknown = set(by_unit) - {name for name, _, _ in units}
    if unknown:
        raise ReportError(f"stage rule endpoints in no unit: {', '.join(sorted(unknown))}")
    rows = []
    for name, label, _ in units:
        found = by_unit.get(name, [])
        worst = f"{max(p['delay'] for p in found):.3f}" if found else "-"
        rows.append([label, len(found), worst])
    lines += format_table(["unit", "endpoints over the reference", "worst delay"], rows)
    lines.append("")
    for name, label, _ in units:
        found = by_unit.get(name, [])
        if not found:
            continue
        groups = stage_groups(found)
        lines.append(f"{label}: {len(found)} endpoints over {limit:.3f} ns in {len(groups)} stages")
        lines += format_table(["worst delay", "endpoints", "start registers", "end registers"],
                              [[f"{worst:.3f}", count, start, end]
                               for (start, end), (count, worst) in groups])
        lines.append("")

    # Triplicated registers
    progress("checking the triplicated registers")
    elaborated = read_netlist_modules(args.elaborated)
    triplication, passed = check_triplication(modules, library, elaborated, top, cache)
    lines.append("Triplicated registers")
    lines += triplication
    lines.append("")

    if args.logs:
        lines.append(f"Synthesis run time: {run_time(args.logs) / 60:.1f} min")
    return lines, passed, len(violators)


# List the instances of every module of an elaborated RTLIL file
def read_netlist_modules(path):
    path = Path(path)
    if not path.exists():
        raise ReportError(f"missing elaborated design {path}")
    modules = {}
    current = None
    for line in path.read_text(errors="replace").split("\n"):
        match = re.fullmatch(r"module (\S+)", line)
        if match:
            current = modules.setdefault(match.group(1).lstrip("\\"), [])
            continue
        match = re.fullmatch(r"\s+cell (\S+) \S+", line)
        if match and current is not None:
            current.append(match.group(1).lstrip("\\"))
    if not modules:
        raise ReportError(f"no module found in {path}")
    return modules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reference", required=True, help="STA folder of the reference stage")
    parser.add_argument("--sta", help="STA folder of the build, with one folder per corner")
    parser.add_argument("--build", default="default", help="name of the shipped build")
    parser.add_argument("--netlist", help="synthesized netlist")
    parser.add_argument("--elaborated", help="elaborated design before synthesis (RTLIL)")
    parser.add_argument("--liberty", nargs="+", help="Liberty files of the cells and macros")
    parser.add_argument("--logs", help="folder of the flow's synthesis logs")
    parser.add_argument("--top", default="tcj_top")
    parser.add_argument("--period-label", default="12.5 ns (80 MHz)")
    parser.add_argument("--out", help="report file")
    args = parser.parse_args()

    try:
        if args.sta is None:
            print(f"{read_summary(args.reference)['internal_delay']:.4f}")
            return 0
        for name in ("netlist", "elaborated", "liberty"):
            if getattr(args, name) is None:
                raise ReportError(f"--{name} is needed for the full report")
        lines, passed, violators = build_report(args)
    except (ReportError, KeyError, OSError) as error:
        print(f"synth_report: FAIL: {error}", file=sys.stderr)
        return 1
    text = "\n".join(lines) + "\n"
    print(text, end="")
    if args.out:
        Path(args.out).write_text(text)
        progress(f"report written to {args.out}")
    progress(f"{violators} endpoints over the reference stage")
    if not passed:
        progress("FAIL: triplicated registers did not survive synthesis")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
