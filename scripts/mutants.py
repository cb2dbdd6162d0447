#!/usr/bin/env python3
"""Planted RTL faults: draw lines once, then apply each to a copy and run its test.

draw   adds rows to dv/mutants/table.csv (never rewrites existing rows)
run    plants every row behind a run-time select in one copy of the tree, builds each
       testbench once and runs each row's test with +mutant=ID, and each test with none;
       the copy's top testbench holds only the tests of the rows
check  applies every row to a copy of its file and reports, without building
"""
import argparse
import csv
import glob
import heapq
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import threading
import traceback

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


SELECT_PKG = """package tnd_mutant_pkg;
  function automatic int unsigned plusarg_row();
    int unsigned value;
    if (!$value$plusargs("mutant=%d", value)) value = 0;
    return value;
  endfunction
  int unsigned row = plusarg_row();
endpackage
"""


def statement_span(lines, number):
    """First and last index of the statement that holds line index number."""
    first = number
    while first > 0 and not lines[first].strip().startswith("."):
        above = lines[first - 1].split("//")[0].strip()
        if not above or above.endswith((";", "begin", "end", "else", ",", ":")) or above.startswith("`"):
            break
        first -= 1
    last = number
    while last + 1 < len(lines):
        code = lines[last].split("//")[0].strip()
        if code.endswith((";", ",")) or (lines[first].strip().startswith(".") and code.endswith(")")):
            break
        last += 1
    return first, last


def split_assign(text):
    """Splits 'assign lhs = rhs;' at its first plain '='."""
    for index, char in enumerate(text):
        if char == "=" and text[index - 1] not in "=!<>" and text[index + 1] != "=":
            return text[:index + 1], text[index + 1:].rstrip().rstrip(";")
    raise ValueError(text)


def guard_row(lines, row):
    """Replaces the row's statement by one that holds the new text only while the row is selected."""
    number = int(row["line"]) - 1
    if lines[number].strip() != row["old"]:
        return f"mutant {row['id']}: {row['file']}:{row['line']} does not hold the old text"
    first, last = statement_span(lines, number)
    indent = lines[first][:len(lines[first]) - len(lines[first].lstrip())]
    old = " ".join(lines[i].split("//")[0].strip() for i in range(first, last + 1))
    mutated = lines[:]
    mutated[number] = row["new"]
    new = " ".join(mutated[i].split("//")[0].strip() if i != number else row["new"]
                   for i in range(first, last + 1))
    select = f"(tnd_mutant_pkg::row == 32'd{row['id']})"
    if old.startswith("assign "):
        head, old_rhs = split_assign(old)
        new_head, new_rhs = split_assign(new)
        if head != new_head:
            return f"mutant {row['id']}: the fault changes the assigned name, cannot be guarded"
        text = f"{head} {select} ? ({new_rhs.strip()}) : ({old_rhs.strip()});"
    elif old.startswith("."):
        port = re.match(r"(\.\w+\s*)\((.*)\)(,?)$", old)
        new_port = re.match(r"(\.\w+\s*)\((.*)\)(,?)$", new)
        if not port or not new_port or port.group(1) != new_port.group(1):
            return f"mutant {row['id']}: port connection not understood, cannot be guarded"
        text = f"{port.group(1)}({select} ? ({new_port.group(2)}) : ({port.group(2)})){port.group(3)}"
    else:
        text = f"if {select} begin {new} end else begin {old} end"
    lines[first:last + 1] = [indent + text] + [""] * (last - first)
    return None


TEST_NAME = re.compile(r'test_name == "(\w+)"')
TEST_PREFIX = re.compile(r'test_name\.len\(\) > \d+ && test_name\.substr\(0, \d+\) == "(\w+)"')


def started_tests(block):
    """Names and name prefixes of the tests a test block starts, or None when it may start others.

    A test block waits for the start and then holds ifs whose conditions compare test_name
    with names or prefixes only; the test code inside may use test_name as it likes."""
    steps = [line for line in block[1:-1] if re.match(r"    \S", line)]
    while steps and re.match(r"    (int|bit|logic|longint|string|real)\b", steps[0]):
        steps.pop(0)
    if len(steps) < 3 or len(steps) % 2 == 0 or steps[0].strip() != "wait (test_started);":
        return None
    names = set()
    prefixes = set()
    for head, tail in zip(steps[1::2], steps[2::2]):
        if not head.startswith("    if (") or tail.strip() != "end":
            return None
        first = block.index(head)
        last = first
        while last + 1 < len(block) and not block[last].rstrip().endswith(") begin"):
            last += 1
        condition = " ".join(block[first:last + 1])
        found = TEST_NAME.findall(condition)
        found_prefixes = TEST_PREFIX.findall(condition)
        if not found + found_prefixes or condition.count("test_name") != len(found) + 2 * len(found_prefixes):
            return None
        names.update(found)
        prefixes.update(found_prefixes)
    return names, prefixes


def prune_tests(work, needed):
    """Drops from the copy's top testbench the blocks that start only tests no row runs.

    Verilator inlines every task a test calls into the initial block that starts it, so
    most of the test code goes with them."""
    dropped = 0
    for path in sorted(glob.glob(os.path.join(work, "dv", "tb", "*.svh"))):
        with open(path, encoding="utf-8") as f:
            lines = f.read().split("\n")
        kept = []
        index = 0
        while index < len(lines):
            if lines[index].rstrip() != "  initial begin":
                kept.append(lines[index])
                index += 1
                continue
            last = index + 1
            while last < len(lines) and not re.match(r"  end\b", lines[last]):
                last += 1
            started = started_tests(lines[index:last + 1])
            if started is not None and not any(name in started[0] or name.startswith(tuple(started[1]))
                                               for name in needed):
                dropped += 1
            else:
                kept.extend(lines[index:last + 1])
            index = last + 1
        with open(path, "w", encoding="utf-8") as f:
            f.write("\n".join(kept))
    return dropped


def build_copy(rows, work):
    """A copy of the tree in which every row is planted behind its run-time select."""
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ["rtl", "dv", "scripts", "Makefile"]:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item), ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy(item, work)
    with open(os.path.join(work, "rtl", "common", "tnd_mutant_pkg.sv"), "w", encoding="utf-8") as f:
        f.write(SELECT_PKG)
    common = os.path.join(work, "rtl", "common", "common.f")
    with open(common, encoding="utf-8") as f:
        listed = f.read()
    with open(common, "w", encoding="utf-8") as f:
        f.write("rtl/common/tnd_mutant_pkg.sv\n" + listed)

    # later lines first, so a guarded statement never moves another row
    refused = []
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    for name, file_rows in by_file.items():
        path = os.path.join(work, name)
        if not os.path.exists(path):
            refused += [(r, f"mutant {r['id']}: {name} is missing") for r in file_rows]
            continue
        with open(path, encoding="utf-8") as f:
            lines = f.read().split("\n")
        for row in sorted(file_rows, key=lambda r: -int(r["line"])):
            message = guard_row(lines, row)
            if message:
                refused.append((row, message))
        with open(path, "w", encoding="utf-8") as f:
            f.write("\n".join(lines))
    return refused


# A top test fails once any of these lines is printed, because each one adds to the
# error count that decides its result, and a unit test fails on any FAIL line. A run
# is stopped at the first such line; its verdict is the one the whole run would give.
FAILED_LINE = re.compile(r"^(FAIL\b|ERROR: (scoreboard|apb|switch) |ERROR: .* \(cycle \d+\)$)")


def run_test(work, test, plusargs, limit):
    """Runs one test of the copy: (True when it passed, False when it failed, None on a
    time-out), the reason, the processor seconds and whether it was stopped at a failure."""
    command = ["make", "--no-print-directory", "-C", work, "run-" + test, "BUILD=build"]
    if plusargs:
        command.append("PLUSARGS=" + plusargs)
    # the runs of one test share its stimulus case
    env = dict(os.environ, TND_CASE_CACHE=os.path.abspath(os.path.join(work, "build", "case_cache")))
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               errors="replace", env=env, start_new_session=True)
    timed_out = threading.Event()
    killed_after = [0.0]

    def stop():
        timed_out.set()
        killed_after[0] = stop_group(process.pid)

    timer = threading.Timer(limit, stop)
    timer.start()
    log = []
    stopped = None
    for text in process.stdout:
        log.append(text)
        if stopped is None and FAILED_LINE.match(text):
            stopped = text.rstrip("\n")
            killed_after[0] = stop_group(process.pid)
    process.stdout.close()
    _, status, usage = os.wait4(process.pid, 0)
    timer.cancel()
    seconds = usage.ru_utime + usage.ru_stime
    if timed_out.is_set():
        return None, "wall-clock time-out", killed_after[0], False
    if stopped:
        return False, stopped, killed_after[0], True
    log = "".join(log)
    code = os.waitstatus_to_exitcode(status)
    first = re.search(r"^FAIL.*$", log, re.M)
    passed = code == 0 and re.search(r"^PASS", log, re.M) and not first
    failed_assertion = re.search(r"Assertion failed in \S+", log)
    reason = first.group(0) if first else failed_assertion.group(0) if failed_assertion else \
        f"exit status {code}"
    return bool(passed), reason, seconds, False


def stop_group(pid):
    """Kills a run's process group and returns the processor seconds it had used."""
    seconds = group_seconds(pid)
    try:
        os.killpg(pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    return seconds


def group_seconds(group):
    # a killed parent never reaps its children, so their time is read from /proc before the kill
    ticks = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat", encoding="utf-8") as f:
                fields = f.read().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[2]) == group:
            ticks += sum(int(value) for value in fields[11:15])
    return ticks / os.sysconf("SC_CLK_TCK")


def timed_make(work, target, jobs):
    """One build of the copy: its result and processor seconds."""
    # the builds of the copy share their Verilator runtime objects, but not with the suite's builds
    env = dict(os.environ, TND_RUNTIME_CACHE=os.path.abspath(os.path.join(work, "build", "runtime_cache")))
    process = subprocess.Popen(["make", "--no-print-directory", "-C", work, target, "BUILD=build", f"JOBS={jobs}"],
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, errors="replace", env=env)
    output = process.stdout.read()
    process.stdout.close()
    _, status, usage = os.wait4(process.pid, 0)
    return os.waitstatus_to_exitcode(status) == 0, output, usage.ru_utime + usage.ru_stime


class LongestFirst:
    """A fixed number of workers that always take the longest item ready."""

    def __init__(self, workers):
        self.ready = []
        self.count = 0
        self.pending = 0
        self.condition = threading.Condition()
        self.threads = [threading.Thread(target=self.work, daemon=True) for _ in range(workers)]
        for thread in self.threads:
            thread.start()

    def add(self, seconds, action):
        with self.condition:
            heapq.heappush(self.ready, (-seconds, self.count, action))
            self.count += 1
            self.pending += 1
            self.condition.notify()

    def work(self):
        while True:
            with self.condition:
                while not self.ready:
                    self.condition.wait()
                _, _, action = heapq.heappop(self.ready)
            try:
                action()
            # a run that raises is reported below as one with no result
            except Exception:
                traceback.print_exc()
            finally:
                with self.condition:
                    self.pending -= 1
                    self.condition.notify_all()

    def wait(self):
        with self.condition:
            while self.pending:
                self.condition.wait()


def expected_seconds(test):
    """Seconds of a test from dv/tb/test_seconds.txt; an unlisted test is taken as long."""
    path = os.path.join("dv", "tb", "test_seconds.txt")
    if os.path.exists(path):
        with open(path, encoding="utf-8") as f:
            for line in f:
                fields = line.split()
                if len(fields) == 2 and fields[0] == test:
                    return float(fields[1])
    return 1000.0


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


def run(units, work, jobs, ids=None, limit=3600):
    table = read_table()
    rows = [r for r in table if r["unit"] in units and r["status"] not in ("waived", "open", "left")]
    if ids:
        rows = [r for r in rows if r["id"] in ids]
    failed = 0
    unknown = [r for r in rows if not test_exists(r["test"])]
    for row in unknown:
        print(f"mutant {row['id']}: no test named {row['test']}, not run")
    rows = [r for r in rows if r not in unknown]
    failed += len(unknown)

    # every row of the table is planted, so a select of any row is a fault of the one copy
    planted = [r for r in table if r["status"] != "left"]
    refused = build_copy(planted, work)
    for row, message in refused:
        print(message + ", not run")
    refused_ids = {r["id"] for r, _ in refused}
    needed = {r["test"][len("top-"):] for r in rows if r["test"].startswith("top-")}
    dropped = prune_tests(work, needed)
    print(f"mutants: the copy's top testbench starts {len(needed)} tests, {dropped} test blocks left out", flush=True)
    failed += len([r for r in rows if r["id"] in refused_ids])
    rows = [r for r in rows if r["id"] not in refused_ids]

    def target_of(test):
        return "build-top" if test.startswith("top-") else f"build/{test}/Vtb"

    # the cases that make test of this tree has written are taken over once, and any other case
    # is written by the run of its test with no row selected, before the rows of that test
    cache = os.path.abspath(os.path.join(work, "build", "case_cache"))
    suite_cache = os.environ.get("TND_CASE_CACHE", os.path.join("build", "case_cache"))
    os.makedirs(cache, exist_ok=True)

    def take_cases():
        try:
            names = os.listdir(suite_cache)
        except OSError:
            return
        # a folder the suite is still writing has a temporary name and is left alone
        for name in names:
            source = os.path.join(suite_cache, name)
            if name == "written" or name.startswith("tmp") or os.path.exists(os.path.join(cache, name)):
                continue
            try:
                shutil.copytree(source, os.path.join(cache, name))
            except OSError:
                shutil.rmtree(os.path.join(cache, name), ignore_errors=True)

    # Each testbench is built once, every build at the same time, the top one with every job
    # and each unit one with one job. A test runs with no row selected as soon as its
    # testbench is built, and the rows of a test after that run, longest test first.
    tests = sorted({r["test"] for r in rows})
    targets = sorted({target_of(t) for t in tests}, key=lambda t: t != "build-top")
    lock = threading.Lock()
    outcomes = []
    seconds = {"build": 0.0, "run": 0.0}
    stopped_runs = [0]
    pool = LongestFirst(jobs)

    def run_row(test, row):
        outcome, reason, used, stopped = run_test(work, test, f"+mutant={row['id']}", limit)
        with lock:
            outcomes.append(((test, row), outcome, reason, used))
            seconds["run"] += used
            stopped_runs[0] += stopped

    def run_clean(test):
        outcome, reason, used, _ = run_test(work, test, "", limit)
        with lock:
            outcomes.append(((test, None), outcome, reason, used))
            seconds["run"] += used
        for row in rows:
            if row["test"] == test:
                pool.add(expected_seconds(test), lambda row=row: run_row(test, row))

    def build(target):
        ok, output, used = timed_make(work, target, jobs if target == "build-top" else 1)
        with lock:
            seconds["build"] += used
            print(f"mutants: {target} of the copy {'built' if ok else 'does not build'}, "
                  f"{used / 60:.1f} processor minutes", flush=True)
            if not ok:
                print(output[-6000:], flush=True)
            take_cases()
        for test in tests:
            if target_of(test) != target:
                continue
            if ok:
                pool.add(expected_seconds(test), lambda test=test: run_clean(test))
            else:
                with lock:
                    outcomes.append(((test, None), None, "does not build", 0.0))
                    outcomes.extend(((test, r), None, "does not build", 0.0) for r in rows if r["test"] == test)

    builders = [threading.Thread(target=build, args=(t,)) for t in targets]
    for thread in builders:
        thread.start()
    for thread in builders:
        thread.join()
    pool.wait()

    done = {(test, row["id"] if row else None) for (test, row), _, _, _ in outcomes}
    for test in tests:
        if (test, None) not in done:
            outcomes.append(((test, None), None, "no result", 0.0))
    for row in rows:
        if (row["test"], row["id"]) not in done:
            outcomes.append(((row["test"], row), None, "no result", 0.0))

    killed = survived = unrun = 0
    for (test, row), outcome, reason, used in sorted(outcomes, key=lambda o: (o[0][1] is not None, o[0][0],
                                                                              int(o[0][1]["id"]) if o[0][1] else 0)):
        if row is None:
            if outcome is True:
                print(f"copy with no row selected: {test} passed ({used:.1f} processor seconds)")
            else:
                print(f"copy with no row selected: {test} FAILED ({reason})")
                failed += 1
        elif outcome is None:
            print(f"mutant {row['id']}: not run, {reason}")
            unrun += 1
        elif outcome is False:
            print(f"mutant {row['id']}: killed by {test} ({reason}, {used:.1f} processor seconds)")
            killed += 1
        else:
            print(f"mutant {row['id']}: SURVIVED {test}, {row['file']}:{row['line']} ({row['kind']})")
            survived += 1
    print(f"mutants: {seconds['build'] / 60:.1f} processor minutes of builds, {seconds['run'] / 60:.1f} of runs, "
          f"{stopped_runs[0]} runs stopped at their first failure")
    waived = [r["id"] for r in table if r["unit"] in units and r["status"] == "waived"]
    still_open = [r["id"] for r in table if r["unit"] in units and r["status"] == "open"]
    print(f"mutants: {killed} killed, {survived} survived, {unrun + failed} not run or failed, "
          f"waived {waived or 'none'}, open survivors not run {still_open or 'none'}")
    # a row that cannot be planted, built or run fails the check, as does an open survivor
    return 1 if survived or unrun or failed or still_open else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_run = sub.add_parser("run")
    p_run.add_argument("units", nargs="*", default=UNITS)
    p_run.add_argument("--dir", default="build/mutants")
    p_run.add_argument("--jobs", type=int, default=4)
    p_run.add_argument("--rows", nargs="+", help="only these row ids of the named units")
    p_run.add_argument("--limit", type=int, default=3600, help="wall-clock seconds a run")
    p_check = sub.add_parser("check")
    p_check.add_argument("units", nargs="*", default=UNITS)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count)
        return 0
    if args.command == "check":
        return check(args.units)
    return run(args.units, args.dir, args.jobs, args.rows, args.limit)


if __name__ == "__main__":
    sys.exit(main())
