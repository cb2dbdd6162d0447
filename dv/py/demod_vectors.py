#!/usr/bin/env python3
"""Bursts from the terminal model, captured as 8-bit entries, for the demodulator model's self-check."""

import argparse

import numpy as np

from burst import MOD_BITS, RING_RATIO, Burst, BurstFormat
from gardner import s_curve
from terminal import SPS, awgn, shape

AGC_RMS = 32.0

# name, modulation, code, uw, capture shift (samples), delay (symbols), frequency (cycles a sample),
# coarse frequency error (2^-16 cycle a symbol), Es/N0 (dB), step (entry offset, gain, phase in degrees)
BURSTS = [
    ("qpsk_long", 0, 0, 0, 3, 0.20, 0.0004, 40, 30.0, None),
    ("qpsk_short_partial", 0, 4, 3, -5, -0.15, -0.0003, -30, 30.0, None),
    ("psk8_partial", 1, 2, 1, 0, 0.25, 0.0004, 25, 30.0, None),
    ("psk8_short", 1, 5, 1, -2, 0.0, 0.0005, 0, 30.0, None),
    ("apsk16_long", 2, 0, 2, 1, -0.2, -0.0003, -20, 30.0, None),
    ("apsk16_partial", 2, 7, 0, 7, 0.4, 0.0, 10, 30.0, None),
    ("apsk16_step", 2, 0, 1, 0, 0.1, 0.0002, 0, 30.0, (900, 1.3, 35.0)),
    ("qpsk_esn0_20", 0, 0, 2, 0, 0.05, 0.0001, 0, 20.0, None),
    ("qpsk_esn0_12", 0, 0, 3, 0, -0.05, 0.0001, 0, 12.0, None),
    ("qpsk_esn0_6", 0, 0, 0, 0, 0.0, 0.0, 0, 6.0, None),
    ("qpsk_dd_5db", 0, 0, 1, 0, 0.0, 0.001, 0, 5.0, None),
]

SCURVE_OFFSETS = [-0.4, -0.25, -0.1, -0.05, 0.05, 0.1, 0.25, 0.4]


def capture(fmt, burst, shift, delay, freq, esn0, step, rng):
    """Capture entries from 16 before the planned start, rms scaled to the AGC target."""
    n_entries = 2 * burst.n_symbols + 32
    wave = shape(burst.symbols, delay)
    lead = 8 * SPS
    planned = 64
    total = planned + n_entries + 64
    x = np.zeros(total, dtype=complex)
    first = planned + shift - lead
    lo = max(first, 0)
    hi = min(first + len(wave), total)
    x[lo:hi] = wave[lo - first:hi - first]
    x *= np.exp(1j * (2 * np.pi * freq * np.arange(total) + rng.uniform(0, 2 * np.pi)))
    x += awgn(total // SPS + 1, esn0, 1.0, rng)[:total]
    cap = x[planned - 16:planned - 16 + n_entries].copy()
    if step is not None:
        at, gain, phase = step
        cap[16 + at:] *= gain * np.exp(1j * np.deg2rad(phase))
    body = cap[16:16 + 2 * burst.n_symbols]
    cap *= AGC_RMS / np.sqrt(np.mean(np.abs(body) ** 2))
    i = np.clip(np.round(cap.real), -128, 127).astype(int)
    q = np.clip(np.round(cap.imag), -128, 127).astype(int)
    return i, q


def uw_words(uw):
    word = 0
    for n, s in enumerate(uw):
        word |= int(s) << (2 * n)
    return word & ((1 << 64) - 1), word >> 64


def write_burst(f, fmt, spec, rng):
    name, mod, code, uw, shift, delay, freq, coarse_err, esn0, step = spec
    burst = Burst(fmt, mod, code, uw, rng)
    nb = MOD_BITS[mod]
    n_data = -(-len(burst.bits) // nb)
    bits = np.concatenate([burst.bits, np.zeros(n_data * nb - len(burst.bits), dtype=np.uint8)])
    i, q = capture(fmt, burst, shift, delay, freq, esn0, step, rng)

    true_offset = shift + SPS * delay
    freq_symbol = int(round(freq * SPS * 65536))
    lo, hi = uw_words(fmt.uws[uw])
    step_flag, step_entry = (1, step[0]) if step else (0, 0)
    f.write("burst %s\n" % name)
    f.write("plan %d %d %d\n" % (mod, n_data, burst.n_symbols))
    f.write("det %d %d\n" % (int(round(true_offset)), freq_symbol + coarse_err))
    f.write("set %d %d %d %d %d\n" % (RING_RATIO, 2, 7, 8, 0))
    f.write("uw %016x %016x\n" % (lo, hi))
    f.write("step %d %d\n" % (step_flag, step_entry))
    f.write("code %d %d %d %d\n" % ((code,) + fmt.codes[code]))
    f.write("expect %d %d %.2f\n" % (int(round(true_offset / SPS * 4096)), freq_symbol, esn0))
    f.write("entries %d\n" % len(i))
    for a, b in zip(i, q):
        f.write("%d %d\n" % (a, b))
    f.write("bits %d\n" % len(bits))
    f.write("".join(str(int(b)) for b in bits) + "\n")


def write_scurve(f, rng, amplitude=60.0, n_symbols=3000):
    """Noise-free QPSK on time, and the clean S-curve at strobe offsets in symbols."""
    symbols = (rng.choice([-1, 1], n_symbols) + 1j * rng.choice([-1, 1], n_symbols)) / np.sqrt(2)
    x = shape(symbols) * amplitude
    i = np.clip(np.round(x.real), -128, 127).astype(int)
    q = np.clip(np.round(x.imag), -128, 127).astype(int)
    ref = s_curve(SCURVE_OFFSETS)
    f.write("scurve %d %d\n" % (len(SCURVE_OFFSETS), len(i)))
    f.write(" ".join("%.4f %.6f" % (t, s) for t, s in zip(SCURVE_OFFSETS, ref)) + "\n")
    for a, b in zip(i, q):
        f.write("%d %d\n" % (a, b))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("out")
    ap.add_argument("--seed", type=int, default=41)
    args = ap.parse_args()
    rng = np.random.default_rng(args.seed)
    fmt = BurstFormat()
    with open(args.out, "w") as f:
        for spec in BURSTS:
            write_burst(f, fmt, spec, rng)
        write_scurve(f, rng)
        f.write("done\n")


if __name__ == "__main__":
    main()
