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
        found[plan_idx] = (m.group(4), int(m.group(7)) / 4.0, int(m.group(5)) / 4096.0)
    if len(groups) != len(plan):
        raise SystemExit("esn0-top: seed %d: %d expect lines for %d planned bursts" % (seed, len(groups), len(plan)))
    return [(groups[k], delays[k]) + found.get(k, ("missing", None, None)) for k in range(len(plan))]


# unique-word estimate of doc/units/carrier.rst (Reference estimate, Noise and Es/N0), recomputed from the chain
LOG_TABLE = [0, 1, 2, 2, 3, 4, 4, 5, 5, 6, 7, 7, 8, 8, 9, 9, 10, 10, 11, 11, 11, 12, 12, 13, 13, 14, 14, 14, 15, 15,
             15, 16]
CORDIC_ITERATIONS = 16
SINE_QUARTER = [int(math.floor(8191.0 * math.sin(2 * math.pi * (i + 0.5) / 4096.0) + 0.5)) for i in range(1024)]
OFFSET_DELAYS = (-0.5, -0.375, -0.25, -0.125, 0.0, 0.125, 0.25, 0.375, 0.5)
OFFSET_LEVELS = (20, 30)
OFFSET_SEEDS = 4


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sincos(phase):
    values = []
    for h in ((phase + 1024) & 4095, phase & 4095):
        quadrant, index = h >> 10, h & 1023
        magnitude = SINE_QUARTER[1023 - index] if quadrant & 1 else SINE_QUARTER[index]
        values.append(-magnitude if quadrant >= 2 else magnitude)
    return values


def cordic_magnitude(x, y):
    x, y = wrap(x, 24), wrap(y, 24)
    if x < 0:
        x, y = wrap(-x, 24), wrap(-y, 24)
    for i in range(CORDIC_ITERATIONS):
        if y >= 0:
            x, y = wrap(x + (y >> i), 24), wrap(y - (x >> i), 24)
        else:
            x, y = wrap(x - (y >> i), 24), wrap(y + (x >> i), 24)
    return x


def log16(value):
    e = value.bit_length() - 1
    return 16 * e + LOG_TABLE[((value << 5) >> e) & 31]


def uw_esn0(chain, uw_word, f0):
    """Header esn0 in dB of a burst without pilot blocks, its unique word derotated by n x f0."""
    sums = [[0, 0], [0, 0]]
    energy = 0
    for m in range(64):
        x_i, x_q = chain[m]
        s_i = -1 if uw_word[m] & 1 else 1
        s_q = -1 if uw_word[m] & 2 else 1
        c, s = sincos(((m * f0) & 0xFFFFFF) >> 12)
        y_i = (x_i * c + x_q * s + 512) >> 10
        y_q = (x_q * c - x_i * s + 512) >> 10
        sums[m // 32][0] += y_i * s_i + y_q * s_q
        sums[m // 32][1] += y_q * s_i - y_i * s_q
        energy += x_i * x_i + x_q * x_q
    signal = 0
    for ci, cq in sums:
        mc = (cordic_magnitude(ci, cq) * 19898 + 16384) >> 15
        signal += (mc * mc + 2048) >> 12
    d = energy - signal if energy > signal else 0
    pn = max(d + (d >> 5), 1)
    ps = signal - (d >> 5) if signal > (d >> 5) else 1
    level = log16(pn) - log16(ps)
    return max(-128, min(127, -((771 * level + 512) >> 10))) / 4.0


def run_offsets(model_run, level, seed):
    """Coarse frequency and esn0 of bursts without pilot blocks at fixed start offsets, one carrier an offset."""
    mod, code = terminal.ESN0_CONFIGS[3]
    carriers = [{"carrier": c, "samples": 7600, "esn0": float(level), "amplitude": 40.0, "ccfg": terminal.ESN0_CCFG,
                 "bursts": [{"start": 400 + 1200 * k, "mod": mod, "code": code, "uw": (c + k) % 4,
                             "amplitude": 40.0, "delay": delay, "expect": {"status": 0b0111, "group": c}}
                            for k in range(5)]}
                for c, delay in enumerate(OFFSET_DELAYS)]
    uw_words = terminal.BurstFormat().uws
    bursts = []
    with tempfile.TemporaryDirectory() as work:
        case_dir, _, plan = terminal.build_case("esn0_offsets", work, seed, {"carriers": carriers})
        dump = os.path.join(work, "dump")
        subprocess.run([model_run, "-c", case_dir, "-D", dump], capture_output=True, text=True, check=False)
        for name in sorted(os.listdir(dump)):
            lines = open(os.path.join(dump, name)).read().splitlines()
            fields = {line.split()[0]: line.split() for line in lines if line[:1].isalpha()}
            if "demod" not in fields:
                continue
            carrier, uw = int(fields["plan"][2]), int(fields["plan"][-1])
            coarse = int(fields["detector"][fields["detector"].index("coarse_freq") + 1])
            start = lines.index(" ".join(fields["symbols"])) + 1
            chain = [tuple(int(v) for v in line.split()) for line in lines[start:start + 64]]
            esn0 = int(fields["demod"][-1]) / 4.0
            replica = uw_esn0(chain, uw_words[uw], (coarse * 256) & 0xFFFFFF)
            if replica != esn0:
                raise SystemExit("esn0-top: offsets seed %d: recomputed esn0 %.2f, model %.2f (%s)" %
                                 (seed, replica, esn0, name))
            bursts.append((OFFSET_DELAYS[carrier], coarse, esn0 - level, uw_esn0(chain, uw_words[uw], 0) - level))
    if len(bursts) != len(plan):
        raise SystemExit("esn0-top: offsets seed %d: %d of %d bursts demodulated" % (seed, len(bursts), len(plan)))
    return level, bursts


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("model_run")
    ap.add_argument("--seeds", type=int, default=20)
    ap.add_argument("--first", type=int, default=1)
    ap.add_argument("--jobs", type=int, default=1)
    ap.add_argument("--raw", help="file for one line a burst: seed, plan index, group, start offset, status, esn0, "
                    "timing offset (symbol)")
    args = ap.parse_args()

    seeds = list(range(args.first, args.first + args.seeds))
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_seed, [args.model_run] * len(seeds), seeds))

    if args.raw:
        with open(args.raw, "w") as f:
            for seed, bursts in zip(seeds, results):
                for k, (group, delay, status, esn0, timing) in enumerate(bursts):
                    f.write("%d %d %d %.4f %s %s %s\n" % (seed, k, group, delay, status, esn0, timing))

    points = {}
    for bursts in results:
        for group, delay, status, esn0, _ in bursts:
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

    # the sent bursts have no frequency offset, so 0 is the true frequency
    runs = [(level, seed) for level in OFFSET_LEVELS for seed in range(args.first, args.first + OFFSET_SEEDS)]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        offset_results = list(pool.map(run_offsets, [args.model_run] * len(runs), *zip(*runs)))
    print("16APSK NP 0 at fixed start offsets, seeds %d to %d: coarse frequency (2^-16 cycle per symbol) and "
          "esn0 error in dB, as sent and recomputed with the true frequency" % (args.first,
                                                                                args.first + OFFSET_SEEDS - 1))
    print("%5s %7s %6s %7s %7s %7s %7s %7s" % ("Es/N0", "offset", "bursts", "f mean", "f rms", "f worst", "error",
                                              "true f"))
    for level in OFFSET_LEVELS:
        for delay in OFFSET_DELAYS:
            cell = [b for lv, bursts in offset_results if lv == level for b in bursts if b[0] == delay]
            coarse = [b[1] for b in cell]
            print("%5d %+7.3f %6d %+7.1f %7.1f %+7d %+7.2f %+7.2f" % (
                level, delay, len(cell), sum(coarse) / len(cell), math.sqrt(sum(f * f for f in coarse) / len(cell)),
                max(coarse, key=abs), sum(b[2] for b in cell) / len(cell), sum(b[3] for b in cell) / len(cell)))

    if any(status == "missing" for bursts in results for _, _, status, _, _ in bursts):
        print("esn0-top: a planned burst has no record")
        sys.exit(1)


if __name__ == "__main__":
    main()
