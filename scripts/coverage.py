#!/usr/bin/env python3
"""Line, branch and cover-point totals of the RTL from the data files of make test COVERAGE=1."""
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# files under rtl/ that are not design, with the reason given in doc/verification.rst
EXCLUDED = ["rtl/macros/"]

# cover points that no test of make test reaches yet, each with its reason (doc/known_issues.rst)
NO_TEST = "no test plants an error in the "
OTHER_QUEUES = "top-queue_sbe plants single-bit errors in other queues only"
WRITE_KEY = "only unit-burst_buffer plants errors in the symbol write key queue, outside tnd_cover"
UNCHECKED = {
    "c_sbe_bias": NO_TEST + "timing bias table",
    "c_dbe_bias": NO_TEST + "timing bias table",
    "c_sbe_uw_spill": NO_TEST + "spill requests of the UW correlator",
    "c_dbe_uw_spill": NO_TEST + "spill requests of the UW correlator",
    "c_sbe_prefetch": NO_TEST + "prefetch FIFO",
    "c_dbe_prefetch": NO_TEST + "prefetch FIFO",
    "c_sbe_free_job": NO_TEST + "free-job FIFO",
    "c_dbe_free_job": NO_TEST + "free-job FIFO",
    "c_sbe_order_link": NO_TEST + "order queue links",
    "c_dbe_order_link": NO_TEST + "order queue links",
    "c_sbe_burst_id": NO_TEST + "burst identities of the order queue",
    "c_dbe_burst_id": NO_TEST + "burst identities of the order queue",
    "c_sbe_drop_run": NO_TEST + "drop run records",
    "c_dbe_drop_run": NO_TEST + "drop run records",
    "c_sbe_write_key": WRITE_KEY,
    "c_dbe_write_key": WRITE_KEY,
    "c_sbe_job_event_key": "no test plants a single-bit error in a key word of the job table events",
    "c_sbe_job_event": OTHER_QUEUES,
    "c_sbe_link_write": OTHER_QUEUES,
    "c_sbe_free_queue": OTHER_QUEUES,
}


def excluded_lines():
    """Lines of assertion blocks and of functions that run only at elaboration, by file."""
    sources = {}
    for path in sorted(glob.glob("rtl/**/*.sv", recursive=True)):
        with open(path, encoding="utf-8") as f:
            sources[path] = f.read().split("\n")
    excluded = collections.defaultdict(set)

    # assertion and proof blocks
    for path, lines in sources.items():
        depth = 0
        for number, text in enumerate(lines, 1):
            stripped = text.strip()
            if depth:
                excluded[path].add(number)
                if stripped.startswith(("`ifdef", "`ifndef")):
                    depth += 1
                elif stripped.startswith("`endif"):
                    depth -= 1
            elif re.match(r"`ifndef\s+SYNTHESIS\b|`ifdef\s+FORMAL\b", stripped):
                excluded[path].add(number)
                depth = 1

    # function bodies, and the function each line belongs to
    bodies = collections.defaultdict(list)
    owner = {}
    for path, lines in sources.items():
        start = None
        for number, text in enumerate(lines, 1):
            match = re.match(r"\s*function\b.*?(\w+)\s*\(", text)
            if match:
                start, name = number, match.group(1)
            elif start and re.match(r"\s*endfunction\b", text):
                bodies[name].append((path, start, number))
                for line in range(start, number + 1):
                    owner[(path, line)] = name
                start = None

    # a function is constant when every call is in a parameter value or in a constant function
    callers = collections.defaultdict(list)
    for path, lines in sources.items():
        for number, text in enumerate(lines, 1):
            code = text.split("//")[0]
            if re.match(r"\s*function\b", code):
                continue
            for name in bodies:
                if re.search(r"\b" + name + r"\s*\(", code):
                    parameter = re.match(r"\s*(localparam|parameter)\b", code) is not None
                    callers[name].append("parameter" if parameter else owner.get((path, number), "logic"))
    constant = set()
    changed = True
    while changed:
        changed = False
        for name in bodies:
            if name not in constant and callers[name] and \
                    all(c == "parameter" or c in constant for c in callers[name]):
                constant.add(name)
                changed = True
    for name in constant:
        for path, first, last in bodies[name]:
            excluded[path].update(range(first, last + 1))
    return excluded


def parse_key(key):
    fields = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        fields[name] = value
    return fields


def line_set(text, fallback):
    lines = set()
    for piece in (text or fallback).split(","):
        if "-" in piece:
            low, high = piece.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif piece:
            lines.add(int(piece))
    return lines


def read_points(merged):
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    points = []
    with open(merged, encoding="utf-8", errors="replace") as f:
        for number, text in enumerate(f, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = pattern.match(text)
            if not match:
                raise SystemExit(f"coverage: line {number} of {merged} not understood")
            points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def expected_tests(root):
    """Names of the tests make test runs, without those listed as known failures."""
    names = [f"unit-{os.path.basename(os.path.dirname(p))}" for p in glob.glob(os.path.join(root, "dv/units/*/tb.f"))]
    with open(os.path.join(root, "dv/tb/tests.txt"), encoding="utf-8") as f:
        names += [f"top-{t.strip()}" for t in f if t.strip() and not t.startswith("#")]
    known = set()
    path = os.path.join(root, "dv/known_failures.txt")
    if os.path.exists(path):
        with open(path, encoding="utf-8") as f:
            known = {t.split()[0] for t in f if t.strip() and not t.startswith("#")}
    return [n for n in names if n not in known]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--partial", action="store_true",
                        help="report a subset of the tests; the check then fails")
    args = parser.parse_args()
    folder = os.path.join(args.build, "coverage")
    status = 0

    data = sorted(glob.glob(os.path.join(folder, "*.dat")))
    data = [d for d in data if os.path.basename(d) != "merged.dat"]
    if not data:
        print(f"coverage: no data files in {folder}; run make test COVERAGE=1 first")
        return 1
    have = {os.path.basename(d)[:-4] for d in data}
    missing = [t for t in expected_tests(".") if t not in have]
    if missing:
        print(f"coverage: {len(missing)} tests left no data: {' '.join(missing)}")
        status = 1

    merged = os.path.join(folder, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(folder, "merged.info"), merged], check=True)

    # counts of one source point are summed over its instances
    excluded = excluded_lines()
    per_source = collections.defaultdict(int)
    spans = {}
    user = collections.defaultdict(int)
    for fields, count in read_points(merged):
        name = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user":
            user[(fields.get("h", ""), fields.get("o", ""))] += count
            continue
        if not name.startswith("rtl/") or any(name.startswith(e) for e in EXCLUDED):
            continue
        if int(fields.get("l", "0")) in excluded.get(name, ()):
            continue
        key = (name, fields.get("l"), fields.get("n"), kind, fields.get("o", ""))
        per_source[key] += count
        spans[key] = line_set(fields.get("S", ""), fields.get("l", ""))

    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(lambda: [0, 0])
    for key, count in per_source.items():
        name, _, _, kind, comment = key
        if kind == "line" and comment != "case":
            for line in spans[key]:
                lines[name][line] = lines[name].get(line, 0) or count
        if kind == "branch" or (kind == "line" and comment == "case"):
            branches[name][0] += 1
            branches[name][1] += count > 0
            for line in spans[key]:
                lines[name][line] = lines[name].get(line, 0) or count

    print(f"{'file':60s} {'lines':>15s} {'branches':>15s}")
    total = [0, 0, 0, 0]
    rows = []
    for name in sorted(set(lines) | set(branches)):
        line_total = len(lines[name])
        line_hit = sum(1 for c in lines[name].values() if c > 0)
        branch_total, branch_hit = branches[name]
        total = [total[0] + line_hit, total[1] + line_total, total[2] + branch_hit, total[3] + branch_total]
        rows.append((line_hit / line_total if line_total else 1.0, name, line_hit, line_total, branch_hit,
                     branch_total))
    for _, name, line_hit, line_total, branch_hit, branch_total in sorted(rows):
        line_pct = 100.0 * line_hit / line_total if line_total else 100.0
        branch_pct = 100.0 * branch_hit / branch_total if branch_total else 100.0
        print(f"{name:60s} {line_hit:5d}/{line_total:<5d}{line_pct:5.1f} {branch_hit:5d}/{branch_total:<5d}"
              f"{branch_pct:5.1f}")
    line_pct = 100.0 * total[0] / total[1] if total[1] else 0.0
    branch_pct = 100.0 * total[2] / total[3] if total[3] else 0.0
    print(f"{'rtl total':60s} {total[0]:5d}/{total[1]:<5d}{line_pct:5.1f} {total[2]:5d}/{total[3]:<5d}"
          f"{branch_pct:5.1f}")
    if not total[1] or not total[3]:
        print("coverage: no rtl line or branch points found")
        status = 1
    if line_pct < LINE_TARGET:
        print(f"coverage: lines {line_pct:.1f} % below {LINE_TARGET} %")
        status = 1
    if branch_pct < BRANCH_TARGET:
        print(f"coverage: branches {branch_pct:.1f} % below {BRANCH_TARGET} %")
        status = 1

    # cover properties of the testbench and the rtl
    never = sorted(k for k, c in user.items() if c == 0 and k[1] not in UNCHECKED)
    unchecked = sorted(k for k in user if k[1] in UNCHECKED)
    print(f"cover points: {len(user) - len(never) - len(unchecked)} of {len(user) - len(unchecked)} hit, "
          f"{len(unchecked)} not checked")
    for hierarchy, comment in never:
        print(f"never hit: {hierarchy} {comment}")
    for hierarchy, comment in unchecked:
        print(f"not checked, {'hit' if user[(hierarchy, comment)] else 'not hit'}: {comment}, "
              f"{UNCHECKED[comment]}")
    if not user:
        print("coverage: no cover points found")
        status = 1
    if never:
        status = 1
    if args.partial:
        print("coverage: partial run, not a sign-off figure")
        status = 1
    print("coverage: " + ("PASS" if status == 0 else "FAIL"))
    return status


if __name__ == "__main__":
    sys.exit(main())
