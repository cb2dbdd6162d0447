"""Timing loop under a notch: QPSK bursts at 10 dB Es/N0 through the integer loop of timing recovery.

The channel, notch and matched filter are floating point (terminal.py pulse and noise, scipy.signal.lfilter
notch). The samples are rounded to 8 bits at the AGC target, and the interpolator, detector and loop follow
doc/units/timing.rst in integers, so a design can be weighed against the requirement before it is built.
The reported offset is held against the true delay plus the S-curve bias of the notch from gardner.py."""

import argparse
from multiprocessing import Pool

import numpy as np
from scipy import signal

import gardner
from notch_float import contraction
from terminal import SPAN, SPS, rrc_taps, shape

N_SYMBOLS = 530
N_BURSTS = 100
RMS = 32.0
TARGET = 0.01
# each point's seed follows its place in the list
FREQS = (-0.40, -0.31, -0.24, -0.17, 0.0, 0.10, 0.22, 0.24, 0.25, 0.40)


def farrow(a, b, c, d, mu):
    b3 = -a + 3 * b - 3 * c + d
    b2 = 2 * a - 5 * b + 4 * c - d
    b1 = c - a
    b0 = 2 * b
    h2 = 16 * b2 + ((b3 * mu) >> 8)
    h1 = 16 * b1 + ((h2 * mu) >> 12)
    y2 = 16 * b0 + ((h1 * mu) >> 12)
    return np.clip((y2 + 16) >> 5, -128, 127)


def shift_round(e, s):
    return e if s == 0 else (e + (1 << (s - 1))) >> s


def captures(freq, ksel, rng, n_bursts=N_BURSTS, n_symbols=N_SYMBOLS, esn0=10.0):
    """Capture entries from 16 before the detected start, the true delay (symbols) and the whole-sample
    offset the detector reports."""
    n_entries = 2 * n_symbols + 32
    ent_i, ent_q, delays, offsets = [], [], [], []
    for _ in range(n_bursts):
        symbols = (rng.choice([-1, 1], n_symbols) + 1j * rng.choice([-1, 1], n_symbols)) / np.sqrt(2)
        delay = rng.uniform(-0.5, 0.5)
        lead = 400
        wave = shape(symbols, delay)
        x = np.zeros(lead + len(wave) + 200, complex)
        x[lead:lead + len(wave)] = wave
        n0 = 10 ** (-esn0 / 10)
        noise = (rng.standard_normal(len(x) + 64) + 1j * rng.standard_normal(len(x) + 64)) * np.sqrt(n0 / 2)
        x += np.convolve(noise, rrc_taps(), mode="same")[:len(x)]
        if freq is not None:
            zero = np.exp(2j * np.pi * freq)
            x = signal.lfilter([1, -zero], [1, -contraction(ksel) * zero], x)
        offset = int(np.round(SPS * delay))
        first = lead + SPAN // 2 * SPS + offset - 16
        gain = RMS / np.sqrt(np.mean(np.abs(x[lead + 100:lead + len(wave) - 100]) ** 2))
        seg = x[first:first + n_entries] * gain
        ent_i.append(np.clip(np.round(seg.real), -127, 127).astype(np.int64))
        ent_q.append(np.clip(np.round(seg.imag), -127, 127).astype(np.int64))
        delays.append(delay)
        offsets.append(offset)
    return np.array(ent_i), np.array(ent_q), np.array(delays), np.array(offsets)


def run_loop(ent_i, ent_q, offsets, bias, gain, kp_shift=3, ki_shift=13, start_at_bias=True):
    """Reported timing offsets (2^-12 symbol) of every burst, per the unit page; bias B in 2^-12 symbol."""
    n_bursts, n_entries = ent_i.shape
    n_symbols = (n_entries - 32) // 2
    pad = 8
    ent_i = np.pad(ent_i, ((0, 0), (pad, pad + 2 * n_symbols)))
    ent_q = np.pad(ent_q, ((0, 0), (pad, pad + 2 * n_symbols)))
    rows = np.arange(n_bursts)[:, None]
    nominal = 16 * 4096
    start = 2 * int(np.clip(bias, -2048, 2047)) if start_at_bias else 0
    p = np.full(n_bursts, max(nominal + start, 0), np.int64)
    integrator = np.zeros(n_bursts, np.int64)
    delayed = [np.zeros(n_bursts, np.int64) for _ in range(3)]
    prev_i = np.zeros(n_bursts, np.int64)
    prev_q = np.zeros(n_bursts, np.int64)
    m = max(int(np.floor(np.log2(n_symbols))) - 1, 0)
    total = np.zeros(n_bursts, np.int64)
    for k in range(n_symbols):
        if k >= n_symbols - (1 << m):
            total += np.clip(p - nominal - 8192 * k, -131072, 131071)
        n = p >> 12
        mu = p & 4095
        window = n[:, None] + np.arange(-2, 3)[None, :] + pad
        xi = ent_i[rows, window]
        xq = ent_q[rows, window]
        yi = farrow(xi[:, 1], xi[:, 2], xi[:, 3], xi[:, 4], mu)
        yq = farrow(xq[:, 1], xq[:, 2], xq[:, 3], xq[:, 4], mu)
        mi = farrow(xi[:, 0], xi[:, 1], xi[:, 2], xi[:, 3], mu)
        mq = farrow(xq[:, 0], xq[:, 1], xq[:, 2], xq[:, 3], mu)
        e = (yi - prev_i) * mi + (yq - prev_q) * mq if k else np.zeros(n_bursts, np.int64)
        prev_i, prev_q = yi, yq
        proportional = (e * gain + (1 << (4 + kp_shift))) >> (5 + kp_shift)
        v = np.clip(proportional + integrator, -4096, 4096)
        integrator = np.clip(integrator + shift_round(e, ki_shift), -4096, 4095)
        p = p + 8192 - delayed[k % 3]
        delayed[k % 3] = v
    return np.clip(offsets * 2048 + (total >> (m + 1)) - bias, -32768, 32767)


def job_bias_gain(freq, ksel, table):
    """B and G of a job with notch 0 engaged at freq, from the entry as timing recovery reads it."""
    theta = int(np.floor((freq % 1.0) * (1 << 24)))
    state = 1 << 8 | ksel << 6 | theta >> 18
    return gardner.job_bias((state, 0), ((theta >> 8) & 1023, 0), table)


def measure(job):
    freq, design, ksel, table, seed = job
    rng = np.random.default_rng(seed)
    ent_i, ent_q, delays, offsets = captures(freq, ksel, rng)
    bias, gain = job_bias_gain(freq, ksel, table)
    if design == "before":
        gain, start_at_bias = 32, False
    else:
        start_at_bias = True
    reported = run_loop(ent_i, ent_q, offsets, bias, gain, start_at_bias=start_at_bias)
    theory = gardner.zero_batch(ksel, [freq])[0][0]
    # error of the reported offset, also what is left once the table's interpolation error is taken out
    error = reported / 4096 - delays
    loop_error = error + (bias / 4096 - theory)
    return freq, design, gain, error.mean(), error.std(ddof=1), loop_error.mean()


def load_table(path):
    lines = [line for line in open(path) if not line.startswith("//")]
    return np.array([int(line, 16) for line in lines])


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="../tests/cases/bias_table.hex")
    parser.add_argument("--ksel", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--designs", nargs="+", default=["before", "after"])
    parser.add_argument("--freqs", nargs="+", type=float, default=list(FREQS))
    args = parser.parse_args()
    table = load_table(args.table)
    jobs = [(f, d, args.ksel, table, 1000 + i) for i, f in enumerate(args.freqs) for d in args.designs]
    print(f"{N_BURSTS} QPSK bursts of {N_SYMBOLS} symbols at 10 dB Es/N0 a point, ksel {args.ksel}, "
          "shifts 3 and 13; error of the reported offset in symbols")
    print(" freq    design  G    mean      rms spread  std error  loop only")
    failed = []
    with Pool(args.jobs) as pool:
        for freq, design, gain, mean, spread, loop_mean in pool.imap(measure, jobs):
            se = spread / np.sqrt(N_BURSTS)
            meets = abs(mean) < TARGET and se < TARGET / 3
            if design == args.designs[-1] and not meets:
                failed.append(freq)
            print(f"{freq:+.2f}  {design:7s}  {gain:3d}  {mean:+.5f}  {spread:.5f}     {se:.5f}    "
                  f"{loop_mean:+.5f}  {'meets' if meets else 'misses'}", flush=True)
    if failed:
        raise SystemExit(f"target missed at {failed} cycle per sample")
