#!/usr/bin/env python3
"""Timing-bias sweep of the top testbench over the notch frequency."""

import argparse
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

# 0.02 steps or finer within 0.20 to 0.30 cycle per sample of centre, 0.05 elsewhere
DEFAULT_POINTS = [0.0, 0.05, 0.1, 0.15, 0.2, 0.22, 0.23, 0.24, 0.25, 0.26, 0.27, 0.28, 0.3, 0.35, 0.4]

LINE = re.compile(r"^\s*timing point (-?[0-9.]+) bursts (\d+) mean (\S+) se (\S+) sd (\S+) slips (\d+) "
                  r"crc (\d+)\s+(met|miss)\s*$")
# the checks of a point's mean and standard error, the only errors a missed point may give
ACCURACY = re.compile(r"^ERROR: notch at -?[0-9.]+: (timing bias|standard error) ")


def field(freq):
    return "%s%03d" % ("m" if freq < 0 else "p", round(abs(freq) * 1000))


def test_names(points):
    # both sides of centre share a run, 13 carriers each
    names = []
    for f in points:
        names.append("timing_point_" + (field(0.0) if f == 0 else field(-f) + "_" + field(f)))
    return names


def run(name, build, logs):
    log = os.path.join(logs, name + ".log")
    with open(log, "w") as out:
        rc = subprocess.call(["make", "--no-print-directory", "BUILD=" + build, "run-top-" + name],
                             stdout=out, stderr=subprocess.STDOUT)
    return name, rc, log


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("points", nargs="*", type=float, help="notch frequencies from 0 to 0.5 cycle per sample")
    args = ap.parse_args()
    points = args.points or DEFAULT_POINTS
    logs = os.path.join(args.build, "logs", "sweep")
    os.makedirs(logs, exist_ok=True)

    rows = {}
    failed = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, rc, log in pool.map(lambda n: run(n, args.build, logs), test_names(points)):
            found = 0
            with open(log) as f:
                text = f.read()
            for line in text.splitlines():
                m = LINE.match(line)
                if m:
                    freq = float(m.group(1))
                    if freq in rows:
                        failed.append("%s: point %.3f printed twice" % (name, freq))
                    rows[freq] = m.groups()[1:]
                    found += 1
                elif "timing point" in line:
                    failed.append("%s: unparsed line '%s' in %s" % (name, line.strip(), log))
            expected = 1 if name.count("_") == 2 else 2
            # a run that crashed or printed fewer points than it holds fails the sweep
            if found != expected:
                failed.append("%s: %d of %d points in %s" % (name, found, expected, log))
            # a failing run may fail only the accuracy checks of its points
            others = [line for line in text.splitlines() if line.startswith("ERROR") and not ACCURACY.match(line)]
            if others:
                failed.append("%s: %s, see %s" % (name, others[0], log))
            elif "watchdog" in text or (rc != 0 and not re.search(r"^FAIL ", text, re.M)):
                failed.append("%s: exit %d without a test verdict, see %s" % (name, rc, log))

    for f in points:
        for side in ([f] if f == 0 else [-f, f]):
            if not any(abs(side - freq) < 5e-4 for freq in rows):
                failed.append("point %.3f did not run" % side)
    for freq, row in rows.items():
        if int(row[0]) < 100:
            failed.append("point %.3f: %s bursts, 100 needed" % (freq, row[0]))

    print("%8s %7s %9s %8s %8s %6s %4s  %s" % ("notch", "bursts", "mean", "se", "sd", "slips", "crc", "result"))
    misses = 0
    for freq in sorted(rows):
        n, mean, se, sd, slips, crc, verdict = rows[freq]
        misses += verdict != "met"
        print("%8.3f %7s %9s %8s %8s %6s %4s  %s" % (freq, n, mean, se, sd, slips, crc, verdict))
    print("mean and se in symbols; a point is met when |mean| < 0.01 and se < 0.01 / 3 over at least 100 bursts")
    for line in failed:
        print("FAIL", line)
    print("%d points, %d missed, %d runs incomplete" % (len(rows), misses, len(failed)))
    return 1 if misses or failed else 0


if __name__ == "__main__":
    sys.exit(main())
