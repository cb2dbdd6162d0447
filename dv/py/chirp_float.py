#!/usr/bin/env python3
"""Floating-point receive chain for the chirp cases: notch, AGC, timing and carrier recovery, TPC decoding."""

import argparse
import copy
import os
import tempfile

import numpy as np

from burst import CODE_LONG, CODE_SHORT, PILOT_LEN, PILOT_PERIOD, UW_LEN, crc32_bits, interleaver_order, \
    uw_symbols
from notch_float import contraction
from tpc_float import decode
import terminal

AGC_RMS = 32.0
# step of the zero for a strong tone, in rad times 2^-mu_shift, between the design's pi/2 and pi
NOTCH_STEP = 2.2
POWER_LEAK = 1.0 / 16.0


def notch(x, ksel, mu_shift, follow=None):
    """One-pole notch x_f[n] = r[n] - z r[n-1] + k z x_f[n-1], its zero following the normalized LMS gradient.

    With follow, the zero sits at those frequencies (cycles a sample) instead, as a notch that tracks perfectly."""
    k = contraction(ksel)
    step = NOTCH_STEP * 2.0 ** -mu_shift
    out = np.zeros(len(x), dtype=complex)
    zero_phase = 0.0
    power = max(abs(x[0]) ** 2, 1.0)
    for n in range(1, len(x)):
        if follow is not None:
            zero_phase = 2 * np.pi * follow[n]
        z = np.exp(1j * zero_phase)
        zr = z * x[n - 1]
        out[n] = x[n] - zr + k * z * out[n - 1]
        power += POWER_LEAK * (abs(x[n]) ** 2 - power)
        zero_phase -= step * (np.conj(x[n]) * zr).imag / max(power, 1.0)
    return out


def cubic(window, mu):
    """Catmull-Rom interpolant between window[1] and window[2]."""
    a, b, c, d = window
    return b + 0.5 * mu * (c - a + mu * (2 * a - 5 * b + 4 * c - d + mu * (3 * (b - c) + d - a)))


def timing(entries, n_symbols, kp_shift=3, ki_shift=13):
    """Farrow and Gardner with the PI loop and three-symbol delay of the design, without rounding."""
    padded = np.concatenate([entries, np.zeros(8, dtype=complex)])
    position = 16.0
    integrator = 0.0
    outputs = [0.0, 0.0, 0.0]
    previous = 0.0
    symbols = np.zeros(n_symbols, dtype=complex)
    for k in range(n_symbols):
        n = int(np.floor(position))
        mu = position - n
        y = cubic(padded[n - 1:n + 3], mu) if n >= 1 else 0.0
        m = cubic(padded[n - 2:n + 2], mu) if n >= 2 else 0.0
        error = ((y - previous) * np.conj(m)).real if k else 0.0
        outputs.append(error / 2 ** kp_shift + integrator)
        integrator += error / 2 ** ki_shift
        symbols[k] = y
        previous = y
        position += 2.0 - outputs[-4] / 4096.0
    return symbols


def carrier(symbols, uw, kp_shift=6, ki_shift=13):
    """Phase from the unique word and the pilot blocks, interpolated, then a decision-directed loop."""
    centres = [(UW_LEN - 1) / 2]
    phases = [np.angle(np.sum(symbols[:UW_LEN] * np.conj(uw)))]
    amplitude = np.abs(np.sum(symbols[:UW_LEN] * np.conj(uw))) / UW_LEN
    k = 0
    while UW_LEN + PILOT_PERIOD + (PILOT_PERIOD + PILOT_LEN) * k + PILOT_LEN <= len(symbols):
        first = UW_LEN + PILOT_PERIOD + (PILOT_PERIOD + PILOT_LEN) * k
        centres.append(first + (PILOT_LEN - 1) / 2)
        phases.append(np.angle(np.sum(symbols[first:first + PILOT_LEN] * np.conj(uw[:PILOT_LEN]))))
        k += 1
    phases = np.unwrap(phases)
    n = np.arange(len(symbols))
    if len(centres) > 1:
        phase = np.interp(n, centres, phases)
        slope = (phases[-1] - phases[-2]) / (centres[-1] - centres[-2])
        phase = np.where(n > centres[-1], phases[-1] + slope * (n - centres[-1]), phase)
    else:
        first = np.sum(symbols[:32] * np.conj(uw[:32]))
        second = np.sum(symbols[32:64] * np.conj(uw[32:]))
        phase = phases[0] + np.angle(second * np.conj(first)) / 32 * (n - centres[0])
    derotated = symbols * np.exp(-1j * phase) / amplitude

    # data symbols only, qpsk decisions
    data = np.array([derotated[j] for j in range(UW_LEN, len(symbols)) if (j - UW_LEN) % 272 < 256])
    loop_phase = 0.0
    loop_freq = 0.0
    out = np.zeros(len(data), dtype=complex)
    for j, s in enumerate(data):
        out[j] = s * np.exp(-1j * loop_phase)
        decision = (np.sign(out[j].real) + 1j * np.sign(out[j].imag)) / np.sqrt(2)
        error = np.angle(out[j] * np.conj(decision))
        loop_phase += loop_freq + error / 2 ** kp_shift
        loop_freq += error / 2 ** max(ki_shift, 2 * kp_shift + 1)

    # noise from the pilot blocks after derotation
    residual = []
    for k in range(len(centres) - 1):
        first = UW_LEN + PILOT_PERIOD + (PILOT_PERIOD + PILOT_LEN) * k
        residual.append(derotated[first:first + PILOT_LEN] - uw[:PILOT_LEN])
    residual = np.concatenate(residual) if residual else derotated[:UW_LEN] - uw
    noise = max(np.mean(np.abs(residual) ** 2), 1e-4)
    return out, noise


def decode_burst(data, noise, code):
    long_code, short_rows, short_cols = code
    component = CODE_LONG if long_code else CODE_SHORT
    llr = 2.0 * np.sqrt(2.0) / noise * np.stack([data.real, data.imag], axis=-1).reshape(-1)
    order = interleaver_order(component.N, short_rows, short_cols)
    channel = np.full((component.N, component.N), 1e3)
    for value, (row, column) in zip(llr, order):
        channel[row, column] = value
    hard = (channel < 0).astype(np.uint8)
    decision, _ = decode(channel, component.N, half_iterations=8)
    info = decision[short_rows:component.K, short_cols:component.K].reshape(-1)
    channel_errors = int((hard != decision)[[r for r, _ in order], [c for _, c in order]].sum())
    return bool(np.array_equal(crc32_bits(info[:-32]), info[-32:])), channel_errors


def chirp_frequency(n, period, span=0.8):
    return -span / 2 + span * (np.arange(n) % period) / period


def run_case(name, chirp_amplitude=None, mode="lms", mu_shift=None, out_dir=None):
    seed, spec = terminal.CASES[name]
    spec = copy.deepcopy(spec)
    if chirp_amplitude is not None:
        for c in spec["carriers"]:
            c["chirp"] = (chirp_amplitude, c["chirp"][1])
    out_dir = out_dir or tempfile.mkdtemp()
    case_dir, fmt, plan = terminal.build_case(name, out_dir, seed, spec)
    settings = {c["carrier"]: c["ccfg"] for c in spec["carriers"]}
    periods = {c["carrier"]: c["chirp"][1] for c in spec["carriers"]}
    results = []
    for carrier_index in sorted({p["carrier"] for p in plan}):
        path = os.path.join(case_dir, "carrier%02d.hex" % carrier_index)
        iq = np.loadtxt(path, converters={0: lambda s: int(s, 16), 1: lambda s: int(s, 16)}, dtype=int)
        iq = np.where(iq >= 2048, iq - 4096, iq)
        _, ksel, case_mu_shift, _, _ = settings[carrier_index]
        samples = iq[:, 0] + 1j * iq[:, 1]
        if mode == "off":
            filtered = samples.astype(complex)
        else:
            follow = chirp_frequency(len(samples), periods[carrier_index]) if mode == "ideal" else None
            filtered = notch(samples, ksel, case_mu_shift if mu_shift is None else mu_shift, follow)
        for p in (p for p in plan if p["carrier"] == carrier_index):
            first = p["start"] - 16
            entries = filtered[first:first + 2 * p["length"] + 32]
            entries = entries * AGC_RMS / np.sqrt(np.mean(np.abs(entries[16:-16]) ** 2))
            symbols = timing(entries, p["length"])
            data, noise = carrier(symbols, uw_symbols(fmt.uws[p["uw"]]))
            crc_ok, errors = decode_burst(data, noise, fmt.codes[p["code"]])
            esn0 = 10 * np.log10(1.0 / noise)
            results.append((carrier_index, p["start"], crc_ok, errors, esn0))
    return results


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--case", default="notch_chirp")
    ap.add_argument("--amplitude", type=float, nargs="*", help="chirp amplitudes to try, the burst's is 40")
    ap.add_argument("--notch", choices=("lms", "ideal", "off"), nargs="+", default=["lms"],
                    help="zero from the LMS update, on the chirp's own frequency, or no notch")
    ap.add_argument("--mu-shift", type=int, help="LMS step shift in place of the case's")
    args = ap.parse_args()
    _, spec = terminal.CASES[args.case]
    amplitudes = args.amplitude or [spec["carriers"][0]["chirp"][0]]
    burst_amplitude = spec["carriers"][0]["amplitude"]
    all_ok = True
    for mode, amplitude in ((m, a) for m in args.notch for a in amplitudes):
        for carrier_index, start, crc_ok, errors, esn0 in run_case(args.case, amplitude, mode, args.mu_shift):
            print("notch %s, chirp %5.1f (%+5.1f dB over the burst) carrier %2d start %5d: %s, %d channel bit errors, "
                  "pilot Es/N0 %.1f dB" % (mode, amplitude, 20 * np.log10(amplitude / burst_amplitude), carrier_index,
                                           start, "decoded" if crc_ok else "CRC failed", errors, esn0))
            all_ok &= crc_ok
    return 0 if all_ok else 1


if __name__ == "__main__":
    raise SystemExit(main())
