#!/usr/bin/env python3
"""Es/N0 estimate of the C model from 0 to 30 dB for each modulation, four start offsets a point."""

import argparse
import collections
import math
import os
import re
import subprocess
import tempfile

import numpy as np

import demod_vectors
from burst import BurstFormat

DELAYS = [0.0, 0.2, -0.3, 0.45]
NAMES = ["QPSK", "8PSK", "16APSK"]


def write_vectors(path, seed):
    rng = np.random.default_rng(seed)
    fmt = BurstFormat()
    with open(path, "w") as f:
        for mod in range(3):
            for esn0 in range(0, 31, 3):
                for k, delay in enumerate(DELAYS):
                    spec = ("m%d_e%d_k%d" % (mod, esn0, k), mod, 0, k % 4, 0, delay, 0.0002, 0, float(esn0), None)
                    demod_vectors.write_burst(f, fmt, spec, rng)
        demod_vectors.write_scurve(f, rng)
        f.write("done\n")


def read_results(text):
    found = collections.defaultdict(list)
    for line in text.splitlines():
        m = re.match(r"m(\d)_e(\d+)_k\d\s+llr zeros.*esn0 (-?\d+)", line)
        if m:
            found[(int(m.group(1)), int(m.group(2)))].append(int(m.group(3)) / 4.0)
    return found


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("test_demod")
    ap.add_argument("--seed", type=int, default=7)
    args = ap.parse_args()

    with tempfile.TemporaryDirectory() as work:
        path = os.path.join(work, "esn0_vectors.txt")
        write_vectors(path, args.seed)
        run = subprocess.run([args.test_demod, path], capture_output=True, text=True, check=False)
    found = read_results(run.stdout)
    expected = 3 * 11 * len(DELAYS)
    got = sum(len(v) for v in found.values())
    if got != expected:
        raise SystemExit("esn0-sweep: %d of %d bursts reported an estimate" % (got, expected))

    print("esn0 reported (dB), one column a start offset of %s symbol" % DELAYS)
    for key in sorted(found):
        print("%-7s %2d dB  %s" % (NAMES[key[0]], key[1], "  ".join("%7.2f" % e for e in found[key])))

    print("summary per modulation")
    for mod in range(3):
        mid = [e - k[1] for k, v in found.items() if k[0] == mod and 6 <= k[1] <= 18 for e in v]
        top = [e for k, v in found.items() if k[0] == mod and k[1] >= 21 for e in v]
        mean = sum(mid) / len(mid)
        rms = math.sqrt(sum((x - mean) ** 2 for x in mid) / len(mid))
        print("%-7s 6 to 18 dB: mean error %+.2f dB, spread %.2f dB rms, largest %.2f dB; 21 to 30 dB: lowest %.2f dB"
              % (NAMES[mod], mean, rms, max(abs(x) for x in mid), min(top)))


if __name__ == "__main__":
    main()
