#!/usr/bin/env python3
# RTL coverage report

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
FORMAT_HEADER = "# SystemC::Coverage-3"
CHECKER_PATTERNS = ("*_chk.sv", "*_bind.sv", "*_cov.sv")
UNIT_OF_MODULE = {"cordic": "sum", "lut": "banks"}
REPO = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


class ReportError(Exception):
    pass


def log(text=""):
    print(text, flush=True)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    if total == 0:
        return f"{'-':>13}"
    return f"{hit:>5}/{total:<5} {percent(hit, total):5.1f}%"


def repo_path(path):
    if os.path.isabs(path):
        path = os.path.relpath(path, REPO)
    return os.path.normpath(path)


# Coverage data


def read_points(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    points = []
    record = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="strict") as data:
        lines = data.read().splitlines()
    if not lines or lines[0].strip() != FORMAT_HEADER:
        raise ReportError(f"{path} does not start with '{FORMAT_HEADER}'")
    for number, text in enumerate(lines[1:], start=2):
        if text.startswith("#"):
            continue
        match = record.match(text)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse the record")

        # Split the key into its fields
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            if "\x02" not in item:
                raise ReportError(f"{path}:{number}: field without a value")
            key, value = item.split("\x02", 1)
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise ReportError(f"{path}:{number}: no '{key}' field")
        if not fields["l"].isdigit():
            raise ReportError(f"{path}:{number}: line '{fields['l']}' is not a number")

        # Take the source lines of the point, its own line when none are given
        spans = []
        for part in fields.get("S", fields["l"]).split(","):
            bounds = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
            if not bounds:
                raise ReportError(f"{path}:{number}: cannot parse the line span '{fields['S']}'")
            spans.append((int(bounds.group(1)), int(bounds.group(2) or bounds.group(1))))

        points.append({
            "file": repo_path(fields["f"]),
            "line": int(fields["l"]),
            "spans": spans,
            "type": fields["t"],
            "comment": fields.get("o", ""),
            "hier": fields.get("h", ""),
            "count": int(match.group(2)),
        })
    if not points:
        raise ReportError(f"{path} holds no coverage point")
    return points


def tool_summary(path):
    tool = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
    try:
        result = subprocess.run([tool, "--report", "summary", path], capture_output=True, text=True, check=False)
    except OSError as error:
        raise ReportError(f"cannot run {tool}: {error}") from error
    if result.returncode != 0:
        raise ReportError(f"{tool} --report summary failed: {result.stderr.strip()}")
    summary = {}
    for text in result.stdout.splitlines():
        match = re.match(r"^\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", text)
        if match:
            summary[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for kind in ("line", "branch", "user"):
        if kind not in summary:
            raise ReportError(f"{tool} summary has no '{kind}' figure")
    return summary


# Exclusions


def read_exclusions(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    exclusions = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table.read().splitlines(), start=1):
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if columns[:3] == ["file", "lines", "reason"]:
                continue
            if len(columns) != 3:
                raise ReportError(f"{path}:{number}: expected three tab-separated columns")
            file, lines, reason = (column.strip() for column in columns)
            bounds = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
            if not bounds:
                raise ReportError(f"{path}:{number}: cannot parse the line range '{lines}'")
            if len(reason.split()) < 3:
                raise ReportError(f"{path}:{number}: the exclusion has no written reason")
            if not os.path.isfile(os.path.join(REPO, file)):
                raise ReportError(f"{path}:{number}: {file} does not exist")
            first = int(bounds.group(1))
            last = int(bounds.group(2) or first)
            if last < first:
                raise ReportError(f"{path}:{number}: the range '{lines}' is reversed")
            exclusions.append({"where": f"{path}:{number}", "file": repo_path(file), "first": first,
                               "last": last, "reason": reason, "matched": 0})
    return exclusions


# A point is excluded when every source line it covers lies in the range, so
# that an if and its else, which share a line number, can be told apart.
def excluded_by(point, exclusions):
    for exclusion in exclusions:
        if exclusion["file"] != point["file"]:
            continue
        if all(exclusion["first"] <= first and last <= exclusion["last"] for first, last in point["spans"]):
            return exclusion
    return None


# Source cover statements


def source_covers(files):
    covers = []
    for file in files:
        with open(os.path.join(REPO, file), encoding="utf-8") as source:
            text = source.read()
        text = re.sub(r"/\*.*?\*/", lambda match: "\n" * match.group(0).count("\n"), text, flags=re.S)
        text = re.sub(r"//[^\n]*", "", text)

        # Drop the text that only a formal build reads
        kept = []
        stack = []
        for line in text.splitlines():
            directive = re.match(r"\s*`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", line)
            if directive:
                word, macro = directive.groups()
                if word in ("ifdef", "ifndef"):
                    stack.append([macro == "FORMAL", word == "ifdef"])
                elif word in ("else", "elsif") and stack:
                    stack[-1][1] = not stack[-1][1] if word == "else" else False
                elif word == "endif" and stack:
                    stack.pop()
                kept.append("")
                continue
            formal_only = any(formal and inside for formal, inside in stack)
            kept.append("" if formal_only else line)
        text = "\n".join(kept)

        for match in re.finditer(r"\bcover\s+property\b", text):
            line = text.count("\n", 0, match.start()) + 1
            label = re.search(r"(\w+)\s*:\s*$", text[:match.start()])
            if not label:
                raise ReportError(f"{file}:{line}: cover property without a label")
            covers.append((file, label.group(1), line))
    return covers


# Report


def unit_of(file):
    if os.path.dirname(file) != "rtl/units":
        return "top"
    module = os.path.basename(file)[len("tcj_"):-len(".sv")].split("_")[0]
    return UNIT_OF_MODULE.get(module, module)


def is_checker(file):
    return any(fnmatch.fnmatch(os.path.basename(file), pattern) for pattern in CHECKER_PATTERNS)


def uncovered_areas(points):
    spans = defaultdict(list)
    for point in points:
        if point["count"] == 0:
            spans[point["file"]].extend(point["spans"])
    areas = []
    for file, ranges in spans.items():
        ranges.sort()
        first, last = ranges[0]
        count = 0
        for start, end in ranges:
            if start > last + 2:
                areas.append((count, file, first, last))
                first, last, count = start, end, 0
            last = max(last, end)
            count += 1
        areas.append((count, file, first, last))
    areas.sort(key=lambda area: (-area[0], area[1], area[2]))
    return areas


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover point report of merged coverage data")
    parser.add_argument("data", help="merged coverage data from verilator_coverage --write")
    parser.add_argument("exclusions", help="exclusion table (file, lines, reason)")
    parser.add_argument("--areas", type=int, default=15, help="uncovered areas to list")
    args = parser.parse_args()

    # Read the data and check it against the tool's own summary
    log(f"cov: reading {args.data}")
    points = read_points(args.data)
    summary = tool_summary(args.data)
    for kind in ("line", "branch", "user"):
        mine = [point for point in points if point["type"] == kind]
        figures = (sum(1 for point in mine if point["count"] > 0), len(mine))
        if figures != summary[kind]:
            raise ReportError(f"{kind} points read {figures[0]}/{figures[1]}, verilator_coverage reports "
                              f"{summary[kind][0]}/{summary[kind][1]}")
    log(f"cov: {len(points)} points agree with the verilator_coverage summary")
    others = sorted({point["type"] for point in points} - {"line", "branch", "user"})
    if others:
        log(f"cov: point types not counted: {', '.join(others)}")

    # Keep the RTL, without testbench and checker files
    exclusions = read_exclusions(args.exclusions)
    measured = []
    skipped = set()
    raw = {"line": [0, 0], "branch": [0, 0]}
    for point in points:
        if point["type"] not in ("line", "branch"):
            continue
        if not point["file"].startswith("rtl/") or is_checker(point["file"]):
            skipped.add(point["file"])
            continue
        raw[point["type"]][1] += 1
        raw[point["type"]][0] += point["count"] > 0
        exclusion = excluded_by(point, exclusions)
        if exclusion:
            exclusion["matched"] += 1
            if point["count"] > 0:
                log(f"cov: note: excluded point {point['file']}:{point['line']} ({point['comment']}) "
                    f"was hit {point['count']} times")
            continue
        measured.append(point)
    log(f"cov: not measured (testbench, checkers, binds and cover modules): {', '.join(sorted(skipped)) or 'none'}")
    failures = []
    for exclusion in exclusions:
        if exclusion["matched"] == 0:
            failures.append(f"exclusion {exclusion['where']} ({exclusion['file']} "
                            f"{exclusion['first']}-{exclusion['last']}) matches no coverage point")
    if not measured:
        raise ReportError("no RTL line or branch point in the data")

    # Count per file
    files = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    for point in measured:
        figures = files[point["file"]][point["type"]]
        figures[1] += 1
        if point["count"] > 0:
            figures[0] += 1
    for exclusion in exclusions:
        files[exclusion["file"]]["excluded"] += exclusion["matched"]

    # Print the table per unit, each unit above its files
    units = defaultdict(list)
    for file in files:
        units[unit_of(file)].append(file)
    total = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    rows = []
    for unit in sorted(units):
        unit_total = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
        file_rows = []
        for file in sorted(units[unit]):
            entry = files[file]
            file_rows.append(("  " + file, entry))
            for kind in ("line", "branch"):
                for index in (0, 1):
                    unit_total[kind][index] += entry[kind][index]
                    total[kind][index] += entry[kind][index]
            unit_total["excluded"] += entry["excluded"]
            total["excluded"] += entry["excluded"]
        rows.append((unit, unit_total))
        rows.extend(file_rows)
    rows.append(("total", total))
    log()
    log(f"{'unit and file':<38} {'lines':>19} {'branches':>19} {'excluded':>9}")
    for name, entry in rows:
        if name == "total":
            log()
        log(f"{name:<38} {figure(*entry['line']):>19} {figure(*entry['branch']):>19} {entry['excluded']:>9}")

    for kind in ("line", "branch"):
        if total[kind][1] == 0:
            failures.append(f"no {kind} point is measured")
    line_figure = percent(*total["line"])
    branch_figure = percent(*total["branch"])
    if line_figure < LINE_TARGET:
        failures.append(f"line coverage {line_figure:.1f}% is below {LINE_TARGET:.0f}%")
    if branch_figure < BRANCH_TARGET:
        failures.append(f"branch coverage {branch_figure:.1f}% is below {BRANCH_TARGET:.0f}%")

    # List the largest uncovered areas
    log()
    log("largest uncovered areas (points, file, lines):")
    for count, file, first, last in uncovered_areas(measured)[:args.areas]:
        lines = f"{first}" if first == last else f"{first}-{last}"
        log(f"  {count:>4}  {file}:{lines}")

    # Report every cover point, and every labelled cover statement of the checkers
    log()
    log("cover points:")
    users = [point for point in points if point["type"] == "user"]
    checker_files = sorted(os.path.relpath(os.path.join(root, name), REPO)
                           for root, _, names in os.walk(os.path.join(REPO, "rtl"))
                           for name in names if is_checker(name))
    checker_files += sorted(os.path.join("cov", name) for name in os.listdir(os.path.join(REPO, "cov"))
                            if name.endswith(".sv"))
    declared = source_covers(checker_files)
    if not declared and not users:
        raise ReportError("no cover point in the checkers or the data")
    for file, label, line in declared:
        if not any(point["file"] == file and point["comment"] == label for point in users):
            failures.append(f"cover point {label} ({file}:{line}) is not in the coverage data")
            log(f"  ABSENT  {label:<28} {file}:{line}")
    for point in sorted(users, key=lambda point: (point["file"], point["line"], point["hier"])):
        state = "hit" if point["count"] > 0 else "MISSED"
        log(f"  {state:<6}  {point['comment']:<28} {point['file']}:{point['line']}  "
            f"{point['count']:>8}  {point['hier']}")
        if point["count"] == 0:
            failures.append(f"cover point {point['comment']} ({point['hier']}) is missed")

    # Give the verdict
    log()
    log(f"cov: before exclusions line {percent(*raw['line']):.1f}%, branch {percent(*raw['branch']):.1f}%")
    log(f"cov: line {line_figure:.1f}%, branch {branch_figure:.1f}% (target {LINE_TARGET:.0f}% each), "
        f"{sum(1 for point in users if point['count'] > 0)} of {len(users)} cover points hit")
    for failure in failures:
        log(f"cov: FAIL {failure}")
    log("cov: PASS" if not failures else f"cov: FAIL ({len(failures)} problem{'s' if len(failures) > 1 else ''})")
    return 0 if not failures else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"cov: FAIL {error}", flush=True)
        sys.exit(1)
