#!/usr/bin/env python3
"""Planted RTL faults: draw lines into the table, and run one fault on a copy."""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile

TABLE = "mutants/mutants.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "status", "reason"]
SEED_TEXT = "tisdale-cjt mutant draw\n"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(\w*(state|valid|first|last|lock|fail|pending|active|start|tag|bank|rst|"
    r"done|req|ack|count|cnt|word|phase|enable|en|arm|swap|refill|sync|marker|flag)\w*)\b"
)
SKIP_LINE = re.compile(r"^\s*(//|import|module|endmodule|input|output|logic|localparam|parameter|"
                       r"typedef|assert|assume|cover|a_|c_|`|function|endfunction|return|for\s*\(|"
                       r"if\s*\(.*\)\s*begin\s*:\s*g_|\$(error|fatal|warning|info|display))")


NONBLOCKING = re.compile(r"^\s*[\w\[\]\.:+\-\s'()]+?<=")


def expression(code):
    """Right-hand side of a nonblocking assignment, or the whole line."""
    match = NONBLOCKING.match(code)
    return code[match.end():] if match else code


def mutate(code):
    """Apply the first operator of the list that fits the expression part."""
    match = NONBLOCKING.match(code)
    head, tail = (code[:match.end()], code[match.end():]) if match else ("", code)
    for old, new in OPERATORS:
        if old in tail:
            return head + tail.replace(old, new, 1)
    return None


# Units whose files are tested by another unit's bench or at the top
TEST_OF = {"lut": "test-cal", "cordic": "test-sum", "tx": "test-top", "tmr": "test-csr"}

# Tests whose rows take longest, longest first: the default top, then the unit
# tests that build several configurations
LONGEST_FIRST = ["test-top", "test-spy", "test-jet", "test-egc", "test-sum"]


def unit_of(path):
    name = os.path.basename(path)
    match = re.match(r"tcj_([a-z]+)", name)
    return match.group(1) if match else "misc"


def test_of(unit):
    return TEST_OF.get(unit, f"test-{unit}")


def unit_files():
    files = []
    for name in sorted(os.listdir("rtl/units")):
        if name.endswith(".sv") and not re.search(r"_(chk|bind)\.sv$", name):
            files.append(os.path.join("rtl/units", name))
    return files


def candidates():
    rows = []
    for path in unit_files():
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(handle, start=1):
                code = text.split("//")[0]
                if not code.strip() or SKIP_LINE.match(code):
                    continue
                if not any(old in expression(code) for old, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "datapath"
                rows.append((path, number, kind))
    return rows


def shuffled(items):
    """Order items with shuf and a fixed random source, so the draw repeats."""
    with tempfile.NamedTemporaryFile("w", delete=False) as seed:
        seed.write(SEED_TEXT * 4096)
    try:
        lines = "\n".join(f"{index}" for index in range(len(items))) + "\n"
        result = subprocess.run(["shuf", "--random-source", seed.name], input=lines,
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(seed.name)
    return [items[int(index)] for index in result.stdout.split()]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, encoding="utf-8") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", encoding="utf-8", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
        handle.write("# Written by scripts/mutants.py draw; status and reason are filled by hand after a run.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def draw(args):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = [c for c in candidates() if (c[0], c[1]) not in taken
            and (not args.unit or unit_of(c[0]) in args.unit)]
    want = {"control": args.count // 2, "datapath": args.count - args.count // 2}
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1
    print(f"draw: {len(pool)} candidate lines in {len(unit_files())} files")
    for path, number, kind in shuffled(pool):
        if want[kind] == 0:
            continue
        with open(path, encoding="utf-8") as handle:
            text = handle.read().splitlines()[number - 1]
        code = text.split("//")[0]
        mutated = mutate(code) + text[len(code):]
        unit = unit_of(path)
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "kind": kind, "file": path,
            "line": str(number), "old": text.strip(), "new": mutated.strip(),
            "test": test_of(unit), "status": "", "reason": "",
        })
        print(f"draw: M{next_id:02d} {kind} {path}:{number}")
        next_id += 1
        want[kind] -= 1
        if not any(want.values()):
            break
    write_table(rows)
    print(f"draw: table has {len(rows)} rows")


def run(args):
    rows = {row["id"]: row for row in read_table()}
    row = rows.get(args.id)
    if row is None:
        print(f"mutant {args.id}: not in the table")
        return 2
    work = os.path.join(args.build, "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    tracked = subprocess.run(["git", "ls-files"], capture_output=True, text=True, check=True).stdout.split()
    for path in tracked:
        if os.path.isfile(path):
            target = os.path.join(work, path)
            os.makedirs(os.path.dirname(target), exist_ok=True)
            shutil.copy2(path, target)

    # Apply the fault to the copy, checking that the drawn line is still there
    target = os.path.join(work, row["file"])
    with open(target, encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    # Follow the drawn line if later edits moved it, as long as it is unique
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            print(f"mutant {row['id']}: line {row['file']}:{row['line']} is gone, not run")
            return 3
        number = matches[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(target, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    if getattr(args, "apply_only", False):
        return 0

    # Share one compiler cache between rows, because the copy's build folder is dropped.
    # A top-level suite stops at its first failing case, which is already a kill.
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(args.build, "ccache")))
    environment["TB_STOP_AT_FAIL"] = "1"

    print(f"mutant {row['id']}: {row['file']}:{row['line']} running {row['test']}")
    log = os.path.join(work, "run.log")
    # Stop the whole process group at the time-out, so no case runs on into the cleanup
    with open(log, "w", encoding="utf-8") as handle:
        process = subprocess.Popen(["make", "--no-print-directory", "BUILD=build", row["test"]],
                                   cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        try:
            code = process.wait(timeout=args.timeout or None)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            print(f"mutant {row['id']}: TIMEOUT after {args.timeout} s, not a kill")
            code = None

    # Drop the copy's testbench build and keep its log
    if not getattr(args, "keep", False):
        shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
    if code is None:
        return 1
    with open(log, encoding="utf-8") as handle:
        text = handle.read()
    if "Exiting due to" in text and "Assertion failed" not in text:
        print(f"mutant {row['id']}: BUILD ERROR, not a kill (log {log})")
        return 1
    if code != 0:
        print(f"mutant {row['id']}: KILLED by {row['test']}")
        return 0
    print(f"mutant {row['id']}: SURVIVED {row['test']}")
    return 1


def prove(args):
    """Prove a surviving row equivalent with eqy on the module that holds its line."""
    rows = {row["id"]: row for row in read_table()}
    row = rows[args.id]
    status = run(argparse.Namespace(id=args.id, build=args.build, timeout=0, apply_only=True))
    if status != 0:
        return status
    work = os.path.abspath(os.path.join(args.build, "mutants", row["id"]))
    gold_root = os.path.abspath(".")
    top = args.top or os.path.splitext(os.path.basename(row["file"]))[0]
    wrapper = f" {gold_root}/{args.wrapper}" if args.wrapper else ""
    script = "\n".join([
        "[gold]",
        f"read_slang --allow-toplevel-iface-ports -f {gold_root}/rtl/tcj_rtl.f{wrapper} --top {top}",
        f"prep -top {top}",
        "memory_map",
        "[gate]",
        f"read_slang --allow-toplevel-iface-ports -f {work}/rtl/tcj_rtl.f{wrapper} --top {top}",
        f"prep -top {top}",
        "memory_map",
        "[strategy sby]",
        "use sby",
        "depth 2",
        "engine smtbmc bitwuzla",
        "",
    ])
    config = os.path.join(work, "equiv.eqy")
    with open(config, "w", encoding="utf-8") as handle:
        handle.write(script.replace(f"-f {work}/rtl/tcj_rtl.f", f"-f rtl/tcj_rtl.f"))
    print(f"mutant {row['id']}: proving {top} equivalent with eqy")
    result = subprocess.run(["eqy", "-f", "equiv.eqy", "-d", "eqy", "--force"], cwd=work,
                            capture_output=True, text=True, timeout=args.timeout)
    tail = (result.stdout + result.stderr).strip().splitlines()[-3:]
    print("\n".join(tail))
    verdict = "EQUIVALENT" if result.returncode == 0 else "NOT PROVED"
    print(f"mutant {row['id']}: {verdict}")
    return 0 if result.returncode == 0 else 1


def start_order(row):
    """Rank of a row's test in LONGEST_FIRST, then its place in the table."""
    test = row["test"]
    return LONGEST_FIRST.index(test) if test in LONGEST_FIRST else len(LONGEST_FIRST)


def run_all(args):
    import concurrent.futures
    rows = read_table()
    print(f"mutants: running {len(rows)} rows, {args.jobs} at a time")

    # Start the rows of the longest tests first, so that none is left running alone at the end
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {row["id"]: pool.submit(subprocess.run,
                                       [sys.executable, __file__, "run", row["id"],
                                        "--build", args.build, "--timeout", str(args.timeout)],
                                       capture_output=True, text=True)
                for row in sorted(rows, key=start_order)}
        results = {}
        for row in rows:
            done = jobs[row["id"]].result()
            print(done.stdout.strip().splitlines()[-1] if done.stdout.strip() else f"mutant {row['id']}: no output")
            results[row["id"]] = done.returncode
    killed = [key for key, code in results.items() if code == 0]
    accepted = ("waived", "equivalent")
    waived = [row["id"] for row in rows if results[row["id"]] != 0 and row["status"] in accepted]
    open_rows = [row["id"] for row in rows if results[row["id"]] != 0 and row["status"] not in accepted]
    print(f"mutants: {len(killed)} killed, {len(waived)} survivors waived or proved equivalent, "
          f"{len(open_rows)} not killed{': ' + ' '.join(open_rows) if open_rows else ''}")
    return 1 if open_rows else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw", help="add drawn lines to the table")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--unit", action="append", default=[], help="draw only from this unit's files")
    p_draw.set_defaults(func=draw)
    p_run = sub.add_parser("run", help="run one mutant against its test")
    p_run.add_argument("id")
    p_run.add_argument("--build", default="build")
    p_run.add_argument("--timeout", type=int, default=900)
    p_run.add_argument("--keep", action="store_true", help="keep the copy's build folder")
    p_run.set_defaults(func=run)
    p_prove = sub.add_parser("prove", help="prove a row equivalent with eqy")
    p_prove.add_argument("id")
    p_prove.add_argument("--top", default="")
    p_prove.add_argument("--wrapper", default="", help="extra source holding the top")
    p_prove.add_argument("--build", default="build")
    p_prove.add_argument("--timeout", type=int, default=1800)
    p_prove.set_defaults(func=prove)
    p_all = sub.add_parser("run-all", help="run every row and summarise")
    p_all.add_argument("--jobs", type=int, default=4)
    p_all.add_argument("--build", default="build")
    p_all.add_argument("--timeout", type=int, default=1200)
    p_all.set_defaults(func=run_all)
    args = parser.parse_args()
    sys.exit(args.func(args))


if __name__ == "__main__":
    main()
