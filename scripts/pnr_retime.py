#!/usr/bin/env python3
"""Routed block slacks on the current cut-port budgets."""

import argparse
import filecmp
import hashlib
import os
import re
import sys
from datetime import datetime, timezone
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from pnr_budget import BudgetError, TOP, block_module, read_hierarchy, read_parts, read_ports  # noqa: E402

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")


class RetimeError(Exception):
    pass


def progress(message):
    print(f"pnr_retime: {message}", file=sys.stderr, flush=True)


# List the blocks that must have a fragment, by the rule of make pnr-budget
def fragment_blocks(netlist, cut, parts):
    if not Path(netlist).exists():
        raise RetimeError(f"no netlist at {netlist} to tell the whole units from the cut blocks")
    children = read_hierarchy(netlist)
    units = {child for child, _ in children[TOP]}
    needed = set()
    for block in cut:
        module, rest = block_module(block, children, parts)
        if rest or module not in units:
            needed.add(block)
    return needed


# Read the routed block's slacks and the fragment it was timed with
def read_report(path, block):
    if not path.exists():
        raise RetimeError(f"no report {path}, log in {path.with_suffix('.log')}")
    fields = {}
    slack = {}
    paths = {}
    complete = False
    patterns = {
        "design": r"design (\S+)",
        "database": r"database (.+)",
        "fragment": r"fragment (.+)",
    }
    for line in path.read_text().split("\n"):
        line = line.strip()
        if not line:
            continue
        if complete:
            raise RetimeError(f"unparsed line in {path} after its end: {line}")
        if line == "complete":
            complete = True
            continue
        match = re.fullmatch(r"fragment ports (\d+) missing (\d+)", line)
        if match and "ports" not in fields:
            fields["ports"] = (int(match.group(1)), int(match.group(2)))
            continue
        match = re.fullmatch(r"corner (\w+) (setup|hold) worst slack (-?[0-9]+\.[0-9]+)", line)
        if match and match.group(1) in CORNERS and (match.group(1), match.group(2)) not in slack:
            slack[(match.group(1), match.group(2))] = float(match.group(3))
            continue
        match = re.fullmatch(r"corner (\w+) (setup|hold) worst path (.+)", line)
        if match and (match.group(1), match.group(2)) in slack and (match.group(1), match.group(2)) not in paths:
            paths[(match.group(1), match.group(2))] = match.group(3)
            continue
        for name, pattern in patterns.items():
            match = re.fullmatch(pattern, line)
            if match and name not in fields:
                fields[name] = match.group(1)
                break
        else:
            raise RetimeError(f"unparsed line in {path}: {line}")
    if not complete:
        raise RetimeError(f"report {path} is cut short")
    for name in ("design", "database", "fragment", "ports"):
        if name not in fields:
            raise RetimeError(f"no {name} line in {path}")
    if fields["design"] != block:
        raise RetimeError(f"{path} times {fields['design']}, not {block}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise RetimeError(f"no {check} slack at the {corner} corner in {path}")
            if (corner, check) not in paths:
                raise RetimeError(f"no worst {check} path at the {corner} corner in {path}")
    return fields, slack, paths


# Name a fragment by its file, date and checksum
def describe(fragment):
    if fragment is None:
        return "unit budgets", "", ""
    stamp = datetime.fromtimestamp(fragment.stat().st_mtime, timezone.utc)
    digest = hashlib.sha256(fragment.read_bytes()).hexdigest()[:12]
    return fragment.name, stamp.strftime("%Y-%m-%d %H:%M"), digest


# Compare the ports of the routed block with those of its current netlist
def compare_ports(listing, netlist, block):
    if not listing.exists():
        raise RetimeError(f"no port list {listing}")
    if not netlist.exists():
        raise RetimeError(f"no current netlist {netlist} to compare the routed ports with")
    routed = {}
    for line in listing.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2 or fields[1] not in ("input", "output"):
            raise RetimeError(f"unparsed line in {listing}: {line}")
        routed[fields[0]] = fields[1]
    current = read_ports(netlist, block)
    if routed == current:
        return None
    only_routed = sorted(set(routed) - set(current))
    only_current = sorted(set(current) - set(routed))
    turned = sorted(port for port in set(routed) & set(current) if routed[port] != current[port])
    parts = []
    for ports, text in ((only_routed, "only in the routed block"), (only_current, "only in the current netlist"),
                        (turned, "with another direction")):
        if ports:
            parts.append(f"{len(ports)} ports {text} ({', '.join(ports[:3])}{', ...' if len(ports) > 3 else ''})")
    return "the routed block's ports differ from the current netlist: " + "; ".join(parts)


# Check one block, and collect the targets it misses and the faults that keep
# its figures from standing for the current budgets
def read_block(folder, budget_dir, netlist_dir, needed):
    block = folder.name
    database = folder / "results" / PLATFORM / block / "base" / "6_final.odb"
    if not database.exists():
        raise RetimeError(f"no routed database {database}")
    fragment = budget_dir / f"{block}.sdc"
    if not fragment.exists():
        if block in needed:
            raise RetimeError(f"cut block without a fragment {fragment}")
        fragment = None
    fields, slack, paths = read_report(folder / "retime.rpt", block)
    if fragment is None:
        if fields["fragment"] != "none":
            raise RetimeError(f"timed with {fields['fragment']}, but {budget_dir} has no fragment")
    elif fields["fragment"] == "none" or not os.path.exists(fields["fragment"]) or \
            not os.path.samefile(fields["fragment"], fragment):
        raise RetimeError(f"timed with {fields['fragment']}, not {fragment}")
    if not os.path.samefile(fields["database"], database):
        raise RetimeError(f"timed {fields['database']}, not {database}")
    faults = []
    ports, missing = fields["ports"]
    if missing:
        faults.append(f"{missing} of the {ports} ports of {fragment.name} are not in the routed block "
                      f"(names in {folder / 'retime.log'})")
    current = netlist_dir / f"{block}.v"
    difference = compare_ports(folder / "retime.ports", current, block)
    if difference:
        faults.append(difference)
    laid_out = folder / "results" / PLATFORM / block / "base" / "1_2_yosys.v"
    if not laid_out.exists():
        raise RetimeError(f"no netlist {laid_out} of the routed block")
    same = filecmp.cmp(laid_out, current, shallow=False)
    if not same:
        faults.append(f"laid out from another netlist than the current cut {current}")
    misses = [f"{check} slack {slack[(corner, check)]:.3f} ns at the {corner} corner "
              f"({paths[(corner, check)]})" for corner in CORNERS for check in CHECKS if slack[(corner, check)] < 0]
    return fragment, same, slack, misses, faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--budget-dir", required=True, help="folder of the final fragments")
    parser.add_argument("--netlist", required=True, help="netlist the blocks were cut from")
    parser.add_argument("--netlist-dir", required=True, help="folder of the current block netlists")
    parser.add_argument("--cut", default="", help="blocks cut from the netlist")
    parser.add_argument("--parts", default="", help="blocks that leave out named sub-modules")
    parser.add_argument("blocks", nargs="+", help="flow work folder of each block")
    args = parser.parse_args()
    budget_dir = Path(args.budget_dir)

    failures = []
    cut = args.cut.split()
    try:
        needed = fragment_blocks(args.netlist, cut, read_parts(args.parts)) if cut else set()
    except (RetimeError, BudgetError) as error:
        failures.append(f"all blocks: {error}")
        needed = set(cut)

    # Check every block
    rows = []
    for folder in map(Path, args.blocks):
        block = folder.name
        progress(f"reading {block}")
        try:
            fragment, same, slack, misses, faults = read_block(folder, budget_dir, Path(args.netlist_dir), needed)
        except (RetimeError, BudgetError, OSError) as error:
            failures.append(f"{block}: {error}")
            rows.append([block, "", "", "", ""] + ["-"] * 4 + ["fails"])
            continue
        failures += [f"{block}: {fault}" for fault in faults]
        failures += [f"{block}: {miss}" for miss in misses]
        result = "fails" if faults else "misses" if misses else "passes"
        rows.append([block, "current" if same else "other", *describe(fragment)]
                    + [f"{slack[(corner, check)]:.3f}" for corner in CORNERS for check in CHECKS]
                    + [result])

    # Print the table
    header = ["Block", "Netlist", "Fragment", "Fragment date (UTC)", "SHA-256"]
    header += [f"{check} {corner} (ns)" for corner in CORNERS for check in CHECKS]
    header += ["Result"]
    print(f"Routed blocks timed on the fragments of {budget_dir}")
    print()
    print("| " + " | ".join(header) + " |")
    print("|" + " --- |" * len(header))
    for row in rows:
        print("| " + " | ".join(row) + " |")

    for failure in failures:
        print(f"pnr-retime: FAIL {failure}")
    if failures:
        print(f"pnr-retime: {len(failures)} failures in {len(args.blocks)} blocks")
        return 1
    print(f"pnr-retime: {len(rows)} blocks pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
