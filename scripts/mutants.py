#!/usr/bin/env python3
"""Planted RTL faults: draw lines once, then apply each to a copy and run its test.

draw   adds rows to dv/mutants/table.csv (never rewrites existing rows)
run    applies the rows of the given units one at a time to a copy of the tree
check  applies every row to a copy of its file and reports, without building
"""
import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile

TABLE = "dv/mutants/table.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "status", "reason"]
UNITS = ["control", "ingress", "notch", "detector", "buffer", "timing", "carrier",
         "demapper", "assembly", "decoder", "egress"]
CONTROL_WORDS = re.compile(r"\b(state\w*|\w*valid\w*|\w*ready\w*|\w*count\w*|\w*ptr\w*|\w*full\w*|"
                           r"\w*empty\w*|\w*gnt\w*|\w*req\w*|\w*done\w*|\w*last\w*|\w*first\w*|"
                           r"\w*enable\w*|\w*pending\w*|\w*busy\w*|\w*ack\w*|if|case)\b")

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("plus-to-minus", r"(?<=\w|\)) \+ (?=\S)", " - "),
    ("minus-to-plus", r"(?<=\w|\)) - (?=\S)", " + "),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[a-z_(])", ""),
]


def candidate_lines():
    """Lines of unit RTL that are logic (not declarations, comments or assertions)."""
    out = []
    for unit in UNITS:
        folder = os.path.join("rtl", unit)
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv"):
                continue
            path = os.path.join(folder, name)
            in_assert = False
            with open(path, encoding="utf-8") as f:
                for number, text in enumerate(f, 1):
                    stripped = text.strip()
                    if stripped.startswith("`ifndef SYNTHESIS"):
                        in_assert = True
                    if stripped.startswith("`endif"):
                        in_assert = False
                        continue
                    if in_assert or not stripped or stripped.startswith("//"):
                        continue
                    if re.match(r"(input|output|logic|localparam|parameter|typedef|import|module|"
                                r"endmodule|end|begin|else\s*$)", stripped):
                        continue
                    out.append((unit, path, number, text.rstrip("\n")))
    return out


def mutate(text):
    code = text.split("//")[0]
    for kind, pattern, replacement in OPERATORS:
        if kind.startswith(("lt-", "gt-")) and "<=" in code and "assign" not in code:
            continue
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return kind, new + text[len(code):]
    return None


def default_test(unit):
    tests = {
        "control": "top-shadow_switch",
        "buffer": "unit-burst_buffer",
        "decoder": "unit-tpc_decoder",
        "notch": "unit-notch_bank",
    }
    return tests.get(unit, "top-qpsk_burst")


def test_exists(test):
    """A row's test is a unit testbench or a line of dv/tb/tests.txt."""
    if test.startswith("unit-"):
        return os.path.exists(os.path.join("dv", "units", test[len("unit-"):], "tb.f"))
    if test.startswith("top-"):
        with open(os.path.join("dv", "tb", "tests.txt"), encoding="utf-8") as f:
            names = [line.strip() for line in f if line.strip() and not line.startswith("#")]
        return test[len("top-"):] in names
    return False


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="", encoding="utf-8") as f:
        return list(csv.DictReader(f))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="", encoding="utf-8") as f:
        writer = csv.DictWriter(f, fieldnames=FIELDS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(count):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    lines = [c for c in candidate_lines() if (c[1], str(c[2])) not in taken]
    listing = "\n".join(f"{i}" for i in range(len(lines)))
    order = subprocess.run(["shuf"], input=listing, capture_output=True, text=True,
                           check=True).stdout.split()
    want_control = count // 2
    picked_control = picked_data = 0
    next_id = max([int(r["id"]) for r in rows], default=0) + 1
    for index in order:
        unit, path, number, text = lines[int(index)]
        is_control = bool(CONTROL_WORDS.search(text.split("//")[0]))
        if is_control and picked_control >= want_control:
            continue
        if not is_control and picked_data >= count - want_control:
            continue
        result = mutate(text)
        if result is None:
            continue
        kind, new = result
        rows.append({"id": str(next_id), "unit": unit, "kind": ("control " if is_control else "data ") + kind,
                     "file": path, "line": str(number), "old": text.strip(), "new": new.strip(),
                     "test": default_test(unit), "status": "", "reason": ""})
        next_id += 1
        if is_control:
            picked_control += 1
        else:
            picked_data += 1
        if picked_control + picked_data == count:
            break
    write_table(rows)
    print(f"table has {len(rows)} rows")


def apply_row(row, target):
    """Plants one row in target, a copy of its file; returns an error message or None."""
    with open(target, encoding="utf-8") as f:
        text = f.readlines()
    # the row is applied at its recorded line only, because the same text can
    # sit on several lines and a search could plant the fault in the wrong one
    number = int(row["line"]) - 1
    if number >= len(text) or text[number].strip() != row["old"]:
        return f"mutant {row['id']}: {row['file']}:{row['line']} does not hold the old text, not run"
    if row["new"] == row["old"]:
        return f"mutant {row['id']}: new text equals old text, not run"
    indent = text[number][:len(text[number]) - len(text[number].lstrip())]
    text[number] = indent + row["new"] + "\n"
    with open(target, "w", encoding="utf-8") as f:
        f.writelines(text)
    return None


def run_one(row, jobs_dir):
    """Applies one row to a copy of the tree and runs its test; returns (killed, message)."""
    work = os.path.join(jobs_dir, f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ["rtl", "dv", "scripts", "Makefile"]:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item), ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy(item, work)
    # an unknown test fails at once, which must not count as a kill
    if not test_exists(row["test"]):
        refused = f"mutant {row['id']}: no test named {row['test']}, not run"
    else:
        refused = apply_row(row, os.path.join(work, row["file"]))
    if refused:
        shutil.rmtree(work, ignore_errors=True)
        return None, refused
    top = row["test"].startswith("top-")
    build_target = "build-top" if top else f"build/{row['test']}/Vtb"
    # a top-level build is the long pole, so it gets more compile jobs
    build_jobs = "JOBS=4" if top else "JOBS=2"
    built = subprocess.run(["make", "--no-print-directory", "-C", work, build_target, "BUILD=build",
                            build_jobs], capture_output=True, text=True)
    if built.returncode != 0:
        shutil.rmtree(work, ignore_errors=True)
        return None, f"mutant {row['id']}: does not build"
    # the build above is the mutant's only one; the run target does not build again
    result = subprocess.run(["make", "--no-print-directory", "-C", work, "run-" + row["test"], "BUILD=build"],
                            capture_output=True, text=True)
    log = result.stdout + result.stderr
    shutil.rmtree(work, ignore_errors=True)
    if result.returncode != 0 or re.search(r"^FAIL", log, re.M):
        first = re.search(r"^FAIL.*$", log, re.M)
        reason = first.group(0) if first else f"exit status {result.returncode}"
        return True, f"mutant {row['id']}: killed by {row['test']} ({reason})"
    return False, f"mutant {row['id']}: SURVIVED {row['file']}:{row['line']} ({row['kind']})"


def check(units):
    """Applies every row of the given units to a scratch copy of its file, with no build."""
    rows = [r for r in read_table() if r["unit"] in units and r["status"] != "left"]
    refused = 0
    with tempfile.TemporaryDirectory() as scratch:
        for row in rows:
            copy = os.path.join(scratch, f"m{row['id']}.sv")
            if not os.path.exists(row["file"]):
                message = f"mutant {row['id']}: {row['file']} is missing, not run"
            elif not test_exists(row["test"]):
                message = f"mutant {row['id']}: no test named {row['test']}, not run"
            else:
                shutil.copy(row["file"], copy)
                message = apply_row(row, copy)
            if message is None:
                with open(row["file"], encoding="utf-8") as f:
                    before = f.readlines()
                with open(copy, encoding="utf-8") as f:
                    after = f.readlines()
                changed = [i + 1 for i in range(len(before)) if before[i] != after[i]]
                if len(before) != len(after) or changed != [int(row["line"])]:
                    message = f"mutant {row['id']}: copy differs on lines {changed}, expected {row['line']}"
            if message is None:
                print(f"mutant {row['id']}: applies at {row['file']}:{row['line']}")
            else:
                print(message)
                refused += 1
    left = [r["id"] for r in read_table() if r["unit"] in units and r["status"] == "left"]
    print(f"mutants: {len(rows) - refused} of {len(rows)} rows apply, left the table {left or 'none'}")
    return 1 if refused else 0


def run(units, jobs_dir, jobs, ids=None):
    rows = [r for r in read_table() if r["unit"] in units and r["status"] not in ("waived", "open", "left")]
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    rows.sort(key=lambda r: not r["test"].startswith("top-"))
    killed = survived = unbuilt = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        for outcome, message in pool.map(lambda r: run_one(r, jobs_dir), rows):
            print(message, flush=True)
            if outcome is True:
                killed += 1
            elif outcome is False:
                survived += 1
            else:
                unbuilt += 1
    waived = [r["id"] for r in read_table() if r["unit"] in units and r["status"] == "waived"]
    still_open = [r["id"] for r in read_table() if r["unit"] in units and r["status"] == "open"]
    print(f"mutants: {killed} killed, {survived} survived, {unbuilt} not run, "
          f"waived {waived or 'none'}, open survivors not run {still_open or 'none'}")
    # a row that cannot be applied, built or run is a failed check, as is an open survivor
    return 1 if survived or unbuilt or still_open else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_run = sub.add_parser("run")
    p_run.add_argument("units", nargs="+")
    p_run.add_argument("--dir", default="build/mutants")
    p_run.add_argument("--jobs", type=int, default=4)
    p_run.add_argument("--rows", nargs="+", help="only these row ids of the named units")
    p_check = sub.add_parser("check")
    p_check.add_argument("units", nargs="*", default=UNITS)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count)
        return 0
    if args.command == "check":
        return check(args.units)
    return run(args.units, args.dir, args.jobs, args.rows)


if __name__ == "__main__":
    sys.exit(main())
