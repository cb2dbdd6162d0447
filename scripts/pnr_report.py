#!/usr/bin/env python3
"""Summary of one layout run of the OpenROAD flow: routed nets, DRC, worst slack of every path group per corner, area."""
import json
import os
import re
import sys


def fail(message):
    print(f"pnr: {message}")
    sys.exit(1)


def metrics(path, keys):
    if not os.path.exists(path):
        fail(f"{path} is missing")
    with open(path, encoding="utf-8") as f:
        data = json.load(f)
    missing = [k for k in keys if k not in data]
    if missing:
        fail(f"{path} lacks {', '.join(missing)}")
    return {k: data[k] for k in keys}


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py WORK DESIGN")
    work, design = sys.argv[1:]
    logs = os.path.join(work, "logs", "asap7", design, "base")
    route = metrics(os.path.join(logs, "5_2_route.json"),
                    ["detailedroute__route__net", "detailedroute__route__drc_errors"])
    finish = metrics(os.path.join(logs, "6_report.json"),
                     ["finish__design__instance__area", "finish__design__instance__count"])

    corners = {}
    nets = None
    listed = {}
    table = None
    path = os.path.join(logs, "7_corners.log")
    if not os.path.exists(path):
        fail(f"{path} is missing")
    with open(path, encoding="utf-8") as f:
        for line in f:
            if line.startswith("paths "):
                table = tuple(line.split()[1:]) if line.strip() != "paths end" else None
                if table is not None:
                    listed[table] = []
                continue
            if table is not None:
                words = line.split()
                if len(words) >= 3 and re.fullmatch(r"-?\d+\.\d", words[-1]):
                    listed[table].append(float(words[-1]))
                continue
            if line.startswith("nets "):
                match = re.fullmatch(r"nets connected (\d+) unrouted (\d+)", line.strip())
                if not match:
                    fail(f"unparsed line in {path}: {line.strip()}")
                nets = (int(match.group(1)), int(match.group(2)))
            if not line.startswith("corner "):
                continue
            match = re.fullmatch(r"corner (\w+) setup (-?[\d.]+) hold (-?[\d.]+) tree (-?[\d.]+) (-?[\d.]+)",
                                 line.strip())
            if not match:
                fail(f"unparsed line in {path}: {line.strip()}")
            corners[match.group(1)] = tuple(float(match.group(i)) for i in range(2, 6))
    for corner in ("WC", "BC"):
        if corner not in corners:
            fail(f"no slack for corner {corner} in {path}")
    if nets is None:
        fail(f"no net count in {path}")

    # the worst figures must be no better than any path listed under them
    for corner, (setup, hold, _, _) in corners.items():
        for delay, worst in (("max", setup), ("min", hold)):
            slacks = listed.get((corner, delay))
            if not slacks:
                fail(f"no {delay} paths listed for corner {corner} in {path}")
            if min(slacks) < worst - 0.05:
                fail(f"corner {corner} {delay} figure {worst:.1f} ps is above a listed path of {min(slacks):.1f} ps")

    print(f"design            {design}")
    print(f"routed nets       {route['detailedroute__route__net']}")
    print(f"connected nets    {nets[0]}, {nets[1]} without a wire")
    print(f"router DRC        {route['detailedroute__route__drc_errors']}")
    for corner, (setup, hold, early, late) in sorted(corners.items(), reverse=True):
        print(f"{corner} setup slack    {setup:.1f} ps")
        print(f"{corner} hold slack     {hold:.1f} ps")
        print(f"{corner} clock tree     {early:.1f} to {late:.1f} ps")
    print(f"cells             {finish['finish__design__instance__count']}")
    print(f"area              {finish['finish__design__instance__area']:.1f} um2")

    problems = []
    if nets[1] != 0:
        problems.append(f"{nets[1]} nets not routed")
    if int(route["detailedroute__route__drc_errors"]) != 0:
        problems.append("router DRC violations")
    for corner, (setup, hold, _, _) in corners.items():
        if setup < 0:
            problems.append(f"negative setup slack at {corner}")
        if hold < 0:
            problems.append(f"negative hold slack at {corner}")
    if problems:
        fail("; ".join(problems))
    print("pnr: met")


if __name__ == "__main__":
    main()
