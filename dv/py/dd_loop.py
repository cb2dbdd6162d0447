#!/usr/bin/env python3
"""Fixed-point model of the decision-directed carrier loop, with and without the delay moved out."""

import argparse

import numpy as np

DELAY = 21


def wrap(v, bits):
    v &= (1 << bits) - 1
    return v - (1 << bits) if v >> (bits - 1) else v


def run(kp, ki, rng, compensate=True, n=3000, phase0=0.05, noise=0.01):
    """Phase error of each data symbol (16-bit angle) for a constant phase plus Gaussian phase noise.

    The detector is the QPSK one, wrap14 of the residual angle, and slot q uses the loop phase
    after the updates of slots up to q - DELAY.
    """
    dd_phase = 0
    dd_freq = 0
    used = []
    errors = []
    ki_used = max(ki, 2 * kp + 1)
    for q in range(n):
        used.append(dd_phase)
        if q < DELAY:
            continue
        v = used[q - DELAY]
        true = int(round((phase0 + noise * rng.standard_normal()) * 65536))
        e = wrap(true - (v >> 8), 14)
        eps = wrap(e + (v >> 8) - (dd_phase >> 8), 16) if compensate else e
        u = eps * 256
        p = u >> kp if kp else 0
        i = u >> ki_used if (compensate and kp and ki_used <= 15 and ki) else (u >> ki if ki and not compensate else 0)
        dd_phase = (dd_phase + dd_freq + p) & 0xFFFFFF
        dd_freq = wrap(dd_freq + i, 24)
        errors.append(e)
    return np.array(errors)


def rms_degrees(errors, tail=1000):
    return float(np.sqrt(np.mean((errors[-tail:] / 65536 * 360) ** 2)))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    print("phase noise 3.6 degrees rms a symbol, start 18 degrees off, last 1,000 of 3,000 symbols")
    print("kp   compensated, worst over ki 0-15   without, ki 0   without, ki 11")
    for kp in range(1, 16):
        runs = [run(kp, ki, rng) for ki in range(16)]
        worst = max(range(16), key=lambda k: rms_degrees(runs[k]))
        mean = float(np.mean(runs[worst][-1000:]) / 65536 * 360)
        old = [rms_degrees(run(kp, ki, rng, compensate=False)) for ki in (0, 11)]
        print("%2d   rms %5.1f deg (mean %5.1f, ki %2d)     %5.1f deg       %5.1f deg"
              % (kp, rms_degrees(runs[worst]), mean, worst, old[0], old[1]))

if __name__ == "__main__":
    main()
