#!/usr/bin/env python3
"""Zero of the Gardner detector's mean error at the true timing on the captures of a timing point case."""

import argparse
import glob
import os
import re
import subprocess
import sys

import numpy as np
from scipy.signal import lfilter

from burst import PILOT_LEN, PILOT_PERIOD, UW_LEN
from notch_float import contraction, frequency_response
from timing_loop import farrow, load_table
import gardner
import terminal

# gain of the AGC code the captures of a rms 40 burst take (117), from input LSB to buffer LSB
AGC_GAIN = 2 * (1 + 5 / 8) * 2.0 ** (14 - 16)
# zero step of the normalized LMS for a strong tone, in rad times 2^-mu_shift, as in chirp_float.py
NOTCH_STEP = 2.2
POWER_LEAK = 1.0 / 16.0

# displacements from the true strobe at which the mean error is taken, in symbols
OFFSETS = np.linspace(-0.2, 0.2, 33)


def read_dump(path):
    """Plan index, n_symbols, notch states and fractions, and the capture entries of a model_run -D file."""
    with open(path) as f:
        text = f.read()
    plan = int(re.search(r"plan_idx (\d+)", text).group(1))
    n_symbols = int(re.search(r"n_symbols (\d+)", text).group(1))
    m = re.search(r"notch ([0-9a-f]+) ([0-9a-f]+) frac (\d+) (\d+)", text)
    states = [int(m.group(1), 16), int(m.group(2), 16)]
    fracs = [int(m.group(3)), int(m.group(4))]
    m = re.search(r"^entries (\d+)\n", text, re.M)
    n = int(m.group(1))
    rows = text[m.end():].split("\n")[:n]
    entries = np.array([[int(v) for v in row.split()] for row in rows], dtype=np.int64)
    return plan, n_symbols, states, fracs, entries


def pilot_mask(n_symbols):
    """Symbols of the pilot blocks and the symbol after each, whose detector output spans a pilot."""
    mask = np.zeros(n_symbols, dtype=bool)
    n_data = n_symbols - UW_LEN
    n_blocks = n_data // (PILOT_PERIOD + PILOT_LEN)
    for j in range(n_blocks + 1):
        start = UW_LEN + PILOT_PERIOD * (j + 1) + PILOT_LEN * j
        if start < n_symbols:
            mask[start:min(start + PILOT_LEN + 1, n_symbols)] = True
    return mask


def window(n_symbols):
    m = max(int(np.floor(np.log2(n_symbols))) - 1, 0)
    return n_symbols - (1 << m)


def cubic(a, b, c, d, mu):
    mu = mu / 4096.0
    return b + 0.5 * mu * (c - a + mu * (2 * a - 5 * b + 4 * c - d + mu * (3 * (b - c) + d - a)))


def errors(entries, n_symbols, delay, offsets, interpolate=farrow):
    """Detector error of every symbol with the strobe at 16 + 2k + 2 (delay + offset) samples, one row an offset."""
    ent = np.vstack([np.zeros((4, 2), entries.dtype), entries, np.zeros((8, 2), entries.dtype)])
    k = np.arange(n_symbols)
    out = []
    for d in offsets:
        p = np.round((16 + 2 * k + 2 * (delay + d)) * 4096).astype(np.int64)
        n = p >> 12
        mu = p - (n << 12)
        idx = n + 4
        y = [interpolate(ent[idx - 1, c], ent[idx, c], ent[idx + 1, c], ent[idx + 2, c], mu) for c in (0, 1)]
        mid = [interpolate(ent[idx - 2, c], ent[idx - 1, c], ent[idx, c], ent[idx + 1, c], mu) for c in (0, 1)]
        e = np.zeros(n_symbols)
        for c in (0, 1):
            e[1:] += (y[c][1:] - y[c][:-1]) * mid[c][1:]
        out.append(e)
    return np.array(out)


def regenerate(name):
    """Float carrier streams of a case before the 12-bit rounding, split into burst signal and the rest."""
    seed, spec = terminal.case(name)
    stash = {}
    signal_part = {}
    add_burst = terminal.Carrier.add_burst

    def recording_add_burst(car, *a, **k):
        before = car.samples.copy()
        add_burst(car, *a, **k)
        signal_part[car.index] = signal_part.get(car.index, 0) + (car.samples - before)

    def keep(case_dir, carriers, plan, *a, **k):
        stash["carriers"] = {c.index: c.samples for c in carriers}
    terminal.Carrier.add_burst = recording_add_burst
    saved = terminal.write_case, terminal.write_expect
    terminal.write_case, terminal.write_expect = keep, lambda *a, **k: None
    try:
        _, _, plan = terminal.build_case(name, "/nonexistent", seed, spec)
    finally:
        terminal.Carrier.add_burst = add_burst
        terminal.write_case, terminal.write_expect = saved
    ksel = {c["carrier"]: c["ccfg"][1] for c in spec["carriers"]}
    freq = {c["carrier"]: c["cw"][1] for c in spec["carriers"]}
    mu_shift = {c["carrier"]: c["ccfg"][2] for c in spec["carriers"]}
    return stash["carriers"], signal_part, plan, ksel, freq, mu_shift


def lms_notch(x, ksel, mu_shift, adapt=None):
    """One-pole notch whose zero follows the normalized LMS gradient of adapt (x itself without it), the
    zero of each sample being the one the previous sample left, as in the design."""
    adapt = x if adapt is None else adapt
    k = contraction(ksel)
    step = NOTCH_STEP * 2.0 ** -mu_shift
    out = np.zeros(len(x), dtype=complex)
    phase = np.angle(np.vdot(adapt[:-1], adapt[1:]))
    used = phase
    power = max(abs(adapt[0]) ** 2, 1.0)
    for n in range(1, len(x)):
        z = np.exp(1j * used)
        out[n] = x[n] - z * x[n - 1] + k * z * out[n - 1]
        used = phase
        power += POWER_LEAK * (abs(adapt[n]) ** 2 - power)
        phase -= step * (np.conj(adapt[n]) * z * adapt[n - 1]).imag / max(power, 1.0)
    return out


def chain(name, variant):
    """Captures of every burst through a floating-point front end: (plan, n_symbols, group, truth, entries, freq,
    ksel). Variants: ideal (zero fixed on the tone), lms, lms_tone (zero adapted on the stream without the
    burst), clean (no tone, ideal notch); a q suffix rounds the input to 12 bits and the output to 8."""
    streams, signal_part, plan, ksel, freq, mu_shift = regenerate(name)
    quantized = variant.endswith("q")
    base = variant[:-1] if quantized else variant
    captures = []
    for c, x in streams.items():
        if base == "clean":
            x = x - tone_of(x - signal_part[c], freq[c])
        if quantized:
            x = np.round(x.real) + 1j * np.round(x.imag)
        if base in ("ideal", "clean"):
            zero = np.exp(2j * np.pi * freq[c])
            y = lfilter([1, -zero], [1, -contraction(ksel[c]) * zero], x)
        elif base == "lms":
            y = lms_notch(x, ksel[c], mu_shift[c])
        elif base == "lms_tone":
            rest = x - signal_part[c]
            y = lms_notch(x, ksel[c], mu_shift[c], adapt=rest)
        else:
            raise ValueError(variant)
        y = y * AGC_GAIN
        if quantized:
            y = np.clip(np.round(y.real), -127, 127) + 1j * np.clip(np.round(y.imag), -127, 127)
        for idx, p in enumerate(plan):
            if p["carrier"] != c:
                continue
            n_symbols = p["length"]
            seg = y[p["start"] - 16:p["start"] - 16 + 2 * n_symbols + 32]
            captures.append((idx, n_symbols, p["expect"]["group"], p["delay"],
                             np.stack([seg.real, seg.imag], axis=1), freq[c], ksel[c]))
    return captures


def lms_shift(freq, ksel, mu_shift, n_bursts=32, n_symbols=1000, seed=1, amplitude=40.0, tone=1265.0):
    """Detector zero under the LMS notch less that under a notch fixed on the tone, noise-free, in symbols.

    The bursts are spread evenly over a symbol of delay, because the interpolator's own error depends on it."""
    rng = np.random.default_rng(seed)
    zero = np.exp(2j * np.pi * freq)
    lead = 3000
    skip = 200
    curves = [[], []]
    for b in range(n_bursts):
        delay = (b + rng.uniform()) / n_bursts - 0.5
        symbols = (rng.choice([-1, 1], n_symbols) + 1j * rng.choice([-1, 1], n_symbols)) / np.sqrt(2)
        wave = terminal.shape(symbols, delay) * amplitude
        x = np.zeros(lead + len(wave), complex)
        x[lead:] = wave
        cw = terminal.cw(len(x), tone, freq, rng.uniform(0, 2 * np.pi))
        ideal = lfilter([1, -zero], [1, -contraction(ksel) * zero], x)
        adapted = lms_notch(x + cw, ksel, mu_shift)
        # symbol 0 peaks at lead + SPAN / 2 * SPS, entry 16 of the capture
        first = lead + terminal.SPAN // 2 * terminal.SPS - 16
        for curve, y in zip(curves, (ideal, adapted)):
            seg = y[first:first + 2 * n_symbols + 32] * AGC_GAIN
            e = errors(np.stack([seg.real, seg.imag], axis=1), n_symbols, delay,
                       OFFSETS + theory_bias(freq, ksel), cubic)
            curve.append(e[:, skip:].mean(axis=1))
    fixed, adapted = (zero_of(np.mean(c, axis=0)) for c in curves)
    return adapted - fixed, fixed


def tone_of(x, f):
    """Least-squares tone at f cycles a sample in x."""
    w = np.exp(2j * np.pi * f * np.arange(len(x)))
    return w * np.vdot(w, x) / len(x)


def zero_of(curve, offsets=OFFSETS):
    """Offset where the mean error crosses zero upwards nearest the middle, linear between the points."""
    up = np.nonzero((curve[:-1] < 0) & (curve[1:] >= 0))[0]
    if len(up) == 0:
        return np.nan
    i = up[np.argmin(np.abs(offsets[up]))]
    return offsets[i] - curve[i] * (offsets[i + 1] - offsets[i]) / (curve[i + 1] - curve[i])


def theory_bias(freq, ksel, cache={}):
    if (freq, ksel) not in cache:
        cache[(freq, ksel)] = gardner.bias(lambda f: frequency_response(ksel, freq, f))
    return cache[(freq, ksel)]


def report(title, rows, freqs):
    print(title)
    print("%8s %7s %9s %9s %9s %12s" % ("notch", "bursts", "bias", "all", "data only", "pilot share"))
    for group in sorted(rows):
        g = rows[group]
        curve = np.mean(g["all"], axis=0)
        slope = np.gradient(curve, OFFSETS)[len(OFFSETS) // 2]
        share = np.mean(g["pilot"], axis=0)[len(OFFSETS) // 2] / slope
        print("%8.3f %7d %9.4f %9.4f %9.4f %12.4f" % (freqs[group], len(g["bias"]), np.mean(g["bias"]),
                                                      zero_of(curve), zero_of(np.mean(g["data"], axis=0)), -share))


def accumulate(rows, group, bias, e, n_symbols):
    first = window(n_symbols)
    pilots = pilot_mask(n_symbols)
    g = rows.setdefault(group, {"bias": [], "all": [], "data": [], "pilot": []})
    g["bias"].append(bias)
    g["all"].append(e[:, first:].mean(axis=1))
    g["data"].append(e[:, first:][:, ~pilots[first:]].mean(axis=1))
    g["pilot"].append(e[:, first:][:, pilots[first:]].sum(axis=1) / (n_symbols - first))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--model-run", default="../../build/model/model_run")
    ap.add_argument("--table", default="../tests/cases/bias_table.hex")
    ap.add_argument("--dump", help="folder for the model's burst files; the model's captures are measured with it")
    ap.add_argument("--chain", nargs="*", default=[], help="floating-point front ends: ideal, lms, lms_tone, clean, "
                                                          "each also with a q suffix for 12-bit input and 8-bit output")
    ap.add_argument("--shift", nargs="*", type=float, default=[],
                    help="notch frequencies at which the LMS zero's shift of the detector zero is taken noise-free")
    ap.add_argument("--ksel", type=int, nargs="*", default=[0])
    ap.add_argument("--mu-shift", type=int, default=7)
    ap.add_argument("case", nargs="?", help="timing point case folder")
    args = ap.parse_args()
    if args.shift:
        print("detector zero under the LMS notch less that under the fixed notch, noise-free, in symbols")
        print("%5s %8s %9s %9s" % ("ksel", "notch", "lms", "fixed"))
        for ksel in args.ksel:
            for freq in args.shift:
                shift, fixed = lms_shift(freq, ksel, args.mu_shift)
                print("%5d %8.3f %9.4f %9.4f" % (ksel, freq, shift, fixed))
        return 0
    name = os.path.basename(os.path.normpath(args.case))
    freqs = [(-1 if x[0] == "m" else 1) * int(x[1:]) / 1000 for x in name.split("_") if re.fullmatch(r"[mp]\d{3}", x)]

    if args.dump:
        if not glob.glob(os.path.join(args.dump, "*.txt")):
            os.makedirs(args.dump, exist_ok=True)
            subprocess.run([args.model_run, "-b", args.table, "-t", "3", "13", "-D", args.dump, "-c", args.case],
                           stdout=subprocess.DEVNULL)
        table = load_table(args.table)
        with open(os.path.join(args.case, "expect.txt")) as f:
            expect = [[int(v) for v in line.split()] for line in f]
        rows = {}
        for path in sorted(glob.glob(os.path.join(args.dump, "*.txt"))):
            plan, n_symbols, states, fracs, entries = read_dump(path)
            truth, group = expect[plan][4] / 4096.0, expect[plan][5]
            bias = gardner.job_bias(states, fracs, table)[0] / 4096.0
            accumulate(rows, group, bias, errors(entries, n_symbols, truth, OFFSETS + bias), n_symbols)
        report("model captures: detector zero less the job's table bias, in symbols", rows, freqs)

    for variant in args.chain:
        rows = {}
        for plan, n_symbols, group, truth, entries, freq, ksel in chain(name, variant):
            bias = theory_bias(freq, ksel)
            interpolate = farrow if variant.endswith("q") else cubic
            if variant.endswith("q"):
                entries = entries.astype(np.int64)
            accumulate(rows, group, bias, errors(entries, n_symbols, truth, OFFSETS + bias, interpolate), n_symbols)
        report("front end %s: detector zero less the S-curve bias, in symbols" % variant, rows, freqs)
    return 0


if __name__ == "__main__":
    sys.exit(main())
