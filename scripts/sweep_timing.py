#!/usr/bin/env python3
"""Timing-bias sweep over the notch frequency, on the top testbench or on the C model's case runner."""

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


# burst length in symbols and the case field that gives it; 2,560 is a 2,240-symbol burst in a plan entry of the
# longest length, and timing recovery runs the burst's own 2,240 symbols
LENGTH_FIELD = {530: "", 2240: "long_", 2560: "max_"}


def test_names(points, ksel=0, length=530):
    # both sides of centre share a run, 13 carriers each
    prefix = "timing_point_" + ("k%d_" % ksel if ksel else "") + LENGTH_FIELD[length]
    names = []
    for f in points:
        names.append(prefix + (field(0.0) if f == 0 else field(-f) + "_" + field(f)))
    return names


def setting(name):
    """ksel and burst length of a point's run"""
    fields = name.split("_")[2:]
    ksel = int(fields[0][1]) if fields[0][0] == "k" else 0
    return ksel, 2560 if "max" in fields else 2240 if "long" in fields else 530


def run_model(name, build, logs, loop2=None, table=None):
    """Writes the case, runs the C model's case runner on it and prints the points as the testbench does."""
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    cases = os.path.abspath(os.path.join(build, "top", "cases"))
    log = os.path.join(logs, name + ".log")
    with open(log, "w") as out:
        if not os.path.isfile(os.path.join(cases, name, "expect.txt")):
            rc = subprocess.call([sys.executable, "terminal.py", "--out", cases, name], cwd=os.path.join(root, "dv", "py"),
                                 stdout=out, stderr=subprocess.STDOUT)
            if rc:
                return name, rc, log
        window = ["-u"] + [str(s) for s in loop2] if loop2 else []
        table = table or os.path.join(root, "dv", "tests", "cases", "bias_table.hex")
        result = subprocess.run([os.path.join(build, "model", "model_run"), "-b", table, "-t", "3", "13"]
                                + window + ["-c", os.path.join(cases, name)], capture_output=True, text=True)
        out.write(result.stdout)
        out.write(result.stderr)
        out.write(model_points(name, os.path.join(cases, name), result.stdout))
    return name, 0, log


def model_points(name, case, text):
    """Point lines from the records' timing offsets against the true delays of expect.txt."""
    timing = {}
    for line in text.splitlines():
        m = re.match(r"^carrier\s+\d+ bank \d+ plan\s+(\d+) .* status (\w+) .* timing (-?\d+) ", line)
        if m:
            timing[int(m.group(1))] = (m.group(2), int(m.group(3)))
    with open(os.path.join(case, "expect.txt")) as f:
        expect = [[int(v) for v in line.split()] for line in f]
    fields = name[len("timing_point_"):].split("_")
    freqs = [(-1 if x[0] == "m" else 1) * int(x[1:]) / 1000 for x in fields if len(x) == 4 and x[0] in "mp"]
    lines = []
    for g, freq in enumerate(freqs):
        errs, crc = [], 0
        for k, e in enumerate(expect):
            if e[5] != g or k not in timing or timing[k][0] not in ("decoded", "crc_fail"):
                continue
            errs.append((timing[k][1] - e[4]) / 4096.0)
            crc += timing[k][0] == "crc_fail"
        n = len(errs)
        mean = sum(errs) / n if n else float("nan")
        sd = (sum((x - mean) ** 2 for x in errs) / (n - 1)) ** 0.5 if n > 1 else float("nan")
        se = sd / n ** 0.5 if n > 1 else float("nan")
        met = n >= 100 and abs(mean) < 0.01 and se < 0.01 / 3
        slips = sum(abs(x) >= 0.5 for x in errs)
        lines.append("  timing point %.3f bursts %d mean %.5f se %.5f sd %.5f slips %d crc %d %s\n"
                     % (freq, n, mean, se, sd, slips, crc, "met" if met else "miss"))
    return "".join(lines)


def run(name, build, logs, loop2=None, table=None):
    log = os.path.join(logs, name + ".log")
    plusargs = ["PLUSARGS=+tr_kp2=%d +tr_ki2=%d" % tuple(loop2)] if loop2 else []
    with open(log, "w") as out:
        rc = subprocess.call(["make", "--no-print-directory", "BUILD=" + build, "run-top-" + name] + plusargs,
                             stdout=out, stderr=subprocess.STDOUT)
    return name, rc, log


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--model", action="store_true", help="the C model's case runner instead of the testbench")
    ap.add_argument("--ksel", type=int, nargs="*", default=[0], help="contraction factors, 0 to 3")
    ap.add_argument("--length", type=int, nargs="*", default=[530], choices=sorted(LENGTH_FIELD),
                    help="burst lengths, 530, 2240 or 2560 symbols")
    ap.add_argument("--loop2", type=int, nargs=2, metavar=("KP", "KI"),
                    help="timing loop shifts of the averaging window (3 and 13, the first pair's, without)")
    ap.add_argument("--table", help="bias table of the case runner (dv/tests/cases/bias_table.hex without)")
    ap.add_argument("points", nargs="*", type=float, help="notch frequencies from 0 to 0.5 cycle per sample")
    args = ap.parse_args()
    points = args.points or DEFAULT_POINTS
    if args.loop2 and not all(0 <= s <= 15 for s in args.loop2):
        ap.error("loop shifts run from 0 to 15")
    if args.table and not args.model:
        ap.error("the testbench loads the table of dv/tests/cases, so --table needs --model")
    logs = os.path.join(args.build, "logs", ("sweep-model" if args.model else "sweep")
                        + ("-%d-%d" % tuple(args.loop2) if args.loop2 else "")
                        + ("-" + os.path.splitext(os.path.basename(args.table))[0] if args.table else ""))
    os.makedirs(logs, exist_ok=True)
    names = [n for k in args.ksel for length in args.length for n in test_names(points, k, length)]
    runner = run_model if args.model else run

    rows = {}
    failed = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, rc, log in pool.map(lambda n: runner(n, args.build, logs, args.loop2, args.table), names):
            ksel, length = setting(name)
            found = 0
            with open(log) as f:
                text = f.read()
            for line in text.splitlines():
                m = LINE.match(line)
                if m:
                    freq = float(m.group(1))
                    key = (ksel, length, freq)
                    if key in rows:
                        failed.append("%s: point %.3f printed twice" % (name, freq))
                    rows[key] = m.groups()[1:]
                    found += 1
                elif "timing point" in line:
                    failed.append("%s: unparsed line '%s' in %s" % (name, line.strip(), log))
            expected = 1 if name.endswith(field(0.0)) else 2
            # a run that crashed or printed fewer points than it holds fails the sweep
            if found != expected:
                failed.append("%s: %d of %d points in %s" % (name, found, expected, log))
            # a failing run may fail only the accuracy checks of its points
            others = [line for line in text.splitlines() if line.startswith("ERROR") and not ACCURACY.match(line)]
            if others:
                failed.append("%s: %s, see %s" % (name, others[0], log))
            elif "watchdog" in text or (rc != 0 and not re.search(r"^FAIL ", text, re.M)):
                failed.append("%s: exit %d without a test verdict, see %s" % (name, rc, log))

    for name in names:
        ksel, length = setting(name)
        for f in points:
            for side in ([f] if f == 0 else [-f, f]):
                if not any(abs(side - freq) < 5e-4 and (k, n) == (ksel, length) for k, n, freq in rows):
                    failed.append("point %.3f ksel %d length %d did not run" % (side, ksel, length))
    for (ksel, length, freq), row in rows.items():
        if int(row[0]) < 100:
            failed.append("point %.3f ksel %d length %d: %s bursts, 100 needed" % (freq, ksel, length, row[0]))

    print("timing loop shifts 3 and 13, in the averaging window %d and %d" % tuple(args.loop2 or (3, 13)))
    if args.table:
        print("bias table", args.table)
    print("%4s %6s %8s %7s %9s %8s %8s %6s %4s  %s" % ("ksel", "length", "notch", "bursts", "mean", "se", "sd", "slips",
                                                       "crc", "result"))
    misses = 0
    for key in sorted(rows):
        n, mean, se, sd, slips, crc, verdict = rows[key]
        misses += verdict != "met"
        print("%4d %6d %8.3f %7s %9s %8s %8s %6s %4s  %s" % (key + (n, mean, se, sd, slips, crc, verdict)))
    print("mean and se in symbols; a point is met when |mean| < 0.01 and se < 0.01 / 3 over at least 100 bursts")
    for line in failed:
        print("FAIL", line)
    print("%d points, %d missed, %d runs incomplete" % (len(rows), misses, len(failed)))
    return 1 if misses or failed else 0


if __name__ == "__main__":
    sys.exit(main())
