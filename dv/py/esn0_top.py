#!/usr/bin/env python3
"""Header Es/N0 of the whole-block C model on cases built like top-esn0_accuracy, one case a seed."""

import argparse
import math
import os
import re
import subprocess
import sys
import tempfile
from concurrent.futures import ProcessPoolExecutor

import terminal

NAMES = ["QPSK NP 1", "8PSK NP 1", "16APSK NP 1", "16APSK NP 0"]
RECORD = re.compile(r"carrier\s+(\d+) bank (\d) plan\s+(\d+) slot \S+ mod \d code \d uw \d status (\S+) cause \d+ "
                    r"iter \d+ crc_ok \d step \d spacing \d bytes \d+ timing (-?\d+) freq (-?\d+) esn0 (-?\d+) ")


def run_seed(model_run, seed):
    """Esn0 in dB and status of every planned burst of one case, with its group."""
    with tempfile.TemporaryDirectory() as work:
        case_dir, _, plan = terminal.build_case("esn0", work, seed, terminal.esn0_spec(seed))
        run = subprocess.run([model_run, "-c", case_dir], capture_output=True, text=True, check=False)
        expect = [line.split() for line in open(os.path.join(case_dir, "expect.txt"))]
    groups = [int(fields[5]) for fields in expect]
    delays = [int(fields[4]) / 4096.0 for fields in expect]
    found = {}
    for line in run.stdout.splitlines():
        if not line.startswith("carrier"):
            continue
        m = RECORD.match(line)
        if not m:
            raise SystemExit("esn0-top: seed %d: unparsed record line: %s" % (seed, line))
        plan_idx = int(m.group(3))
        if plan_idx in found:
            raise SystemExit("esn0-top: seed %d: two records for plan entry %d" % (seed, plan_idx))
        found[plan_idx] = (m.group(4), int(m.group(7)) / 4.0)
    if len(groups) != len(plan):
        raise SystemExit("esn0-top: seed %d: %d expect lines for %d planned bursts" % (seed, len(groups), len(plan)))
    return [(groups[k], delays[k]) + found.get(k, ("missing", None)) for k in range(len(plan))]


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("model_run")
    ap.add_argument("--seeds", type=int, default=20)
    ap.add_argument("--first", type=int, default=1)
    ap.add_argument("--jobs", type=int, default=1)
    ap.add_argument("--raw", help="file for one line a burst: seed, plan index, group, start offset, status, esn0")
    args = ap.parse_args()

    seeds = list(range(args.first, args.first + args.seeds))
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_seed, [args.model_run] * len(seeds), seeds))

    if args.raw:
        with open(args.raw, "w") as f:
            for seed, bursts in zip(seeds, results):
                for k, (group, delay, status, esn0) in enumerate(bursts):
                    f.write("%d %d %d %.4f %s %s\n" % (seed, k, group, delay, status, esn0))

    points = {}
    for bursts in results:
        for group, delay, status, esn0 in bursts:
            points.setdefault(group, []).append((status, esn0, delay))

    print("esn0-top: seeds %d to %d, Es/N0 error in dB of bursts decoded or CRC failed" % (seeds[0], seeds[-1]))
    print("%-12s %5s %6s %7s %7s %6s %7s %7s %7s" % ("setting", "Es/N0", "bursts", "no res.", "mean", "rms",
                                                     "largest", "lowest", "highest"))
    for group in sorted(points):
        config, level = divmod(group, 100)
        values = [esn0 for status, esn0, _ in points[group] if status in ("decoded", "crc_fail")]
        missed = len(points[group]) - len(values)
        if not values:
            print("%-12s %5d %6d %7d %7s" % (NAMES[config], level, 0, missed, "none"))
            continue
        errors = [v - level for v in values]
        mean = sum(errors) / len(errors)
        rms = math.sqrt(sum(e * e for e in errors) / len(errors))
        print("%-12s %5d %6d %7d %+7.2f %6.2f %7.2f %7.2f %7.2f" % (
            NAMES[config], level, len(values), missed, mean, rms, max(abs(e) for e in errors), min(values),
            max(values)))

    # error against the start offset, from 10 dB up, where the estimate no longer depends on decisions
    print("from 10 dB up by start offset (symbol): bursts, mean error, rms")
    edges = [0.0, 0.125, 0.25, 0.375, 0.5]
    for config, name in enumerate(NAMES):
        cells = []
        for lo, hi in zip(edges, edges[1:]):
            errors = [esn0 - group % 100 for group, items in points.items() if group // 100 == config
                      and group % 100 >= 10 for status, esn0, delay in items
                      if status in ("decoded", "crc_fail") and lo <= abs(delay) < hi]
            if errors:
                cells.append("%.3f-%.3f: %3d %+5.2f %4.2f" % (
                    lo, hi, len(errors), sum(errors) / len(errors), math.sqrt(sum(e * e for e in errors) / len(errors))))
        print("%-12s %s" % (name, "   ".join(cells)))

    if any(status == "missing" for bursts in results for _, _, status, _ in bursts):
        print("esn0-top: a planned burst has no record")
        sys.exit(1)


if __name__ == "__main__":
    main()
