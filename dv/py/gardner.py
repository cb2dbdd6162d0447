"""Gardner S-curve through a notched raised-cosine pulse and the notch-bias table."""

import argparse
from functools import partial
from pathlib import Path

import numpy as np
from scipy.optimize import linprog

from notch_float import CONTRACTION_SHIFTS, N_BINS, frequency_response, response

ROLL_OFF = 0.25
SPS = 2


def raised_cosine_spectrum(f, roll_off=ROLL_OFF):
    """Raised-cosine spectrum (root-raised cosine at both ends), f in cycles per symbol."""
    f = np.abs(np.asarray(f, dtype=float))
    edge = (1.0 - roll_off) / 2.0
    taper = 0.5 * (1.0 + np.cos(np.pi / roll_off * (f - edge)))
    return np.where(f <= edge, 1.0, np.where(f <= (1.0 + roll_off) / 2.0, taper, 0.0))


def s_curve_terms(notch=None, points=4001):
    """Fourier terms c[l], l = -1..1, of the mean Gardner error S(tau) = Re sum c[l] exp(j 2 pi l tau).

    e_k = Re{conj(y(k - 1/2)) (y(k) - y(k - 1))}, y(t) = sum_n a_n g(t - n + tau), unit-power
    independent symbols. Poisson summation turns the sum over n into three spectral integrals
    because g is band-limited to (1 + roll-off) / 2 cycles per symbol."""
    f = np.linspace(-(1 + ROLL_OFF) / 2, (1 + ROLL_OFF) / 2, points)

    def spectrum(x):
        g = raised_cosine_spectrum(x).astype(complex)
        if notch is not None:
            g *= notch(x / SPS)
        return g

    terms = []
    for shift in (-1, 0, 1):
        integrand = spectrum(f) * np.conj(spectrum(f - shift)) * np.exp(1j * np.pi * (f - shift))
        integrand *= 1.0 - np.exp(-2j * np.pi * f)
        terms.append(np.trapezoid(integrand, f))
    return np.array(terms)


def s_curve(offsets, notch=None):
    terms = s_curve_terms(notch)
    tau = np.asarray(offsets, dtype=float)[..., None]
    return np.real(np.exp(2j * np.pi * np.array([-1, 0, 1]) * tau) @ terms)


_clean_slope = []


def clean_slope():
    if not _clean_slope:
        _clean_slope.append(np.sign(s_curve([0.01])[0]))
    return _clean_slope[0]


def bias(notch, span=0.25, points=2001):
    """Timing offset (symbols) where the S-curve crosses zero with the clean curve's slope."""
    terms = s_curve_terms(notch)
    harmonics = 2j * np.pi * np.array([-1, 0, 1])
    slope = clean_slope()

    def curve_at(tau):
        return np.real(np.exp(np.asarray(tau, dtype=float)[..., None] * harmonics) @ terms) * slope

    offsets = np.linspace(-span, span, points)
    curve = curve_at(offsets)
    crossing = np.nonzero((curve[:-1] < 0) & (curve[1:] >= 0))[0]
    if len(crossing) == 0:
        return np.nan
    i = crossing[np.argmin(np.abs(offsets[crossing]))]
    lo, hi = offsets[i], offsets[i + 1]
    # secant steps on the bracketed crossing
    for _ in range(4):
        c_lo, c_hi = curve_at(np.array([lo, hi]))
        if c_hi <= c_lo:
            break
        mid = lo - c_lo * (hi - lo) / (c_hi - c_lo)
        if curve_at(np.array([mid]))[0] < 0:
            lo = mid
        else:
            hi = mid
    c_lo, c_hi = curve_at(np.array([lo, hi]))
    return lo if c_hi <= c_lo else lo - c_lo * (hi - lo) / (c_hi - c_lo)


def slope(notch, tau, step=1e-3):
    return (s_curve([tau + step], notch)[0] - s_curve([tau - step], notch)[0]) / (2 * step)


def signal_power(notch=None, points=4001):
    f = np.linspace(-(1 + ROLL_OFF) / 2, (1 + ROLL_OFF) / 2, points)
    g = raised_cosine_spectrum(f).astype(complex)
    if notch is not None:
        g *= notch(f / SPS)
    return np.trapezoid(np.abs(g) ** 2, f)


def slope_ratio(notch):
    """Slope of the notched S-curve at its zero over the clean slope at 0, at equal signal power."""
    return slope(notch, bias(notch)) / slope(None, 0.0) * signal_power() / signal_power(notch)


GAIN_UNITY = 32
GAIN_CODE_MAX = 255


def gain_code(ratio):
    """Gain code g of an entry, loop factor (32 + g) / 32 = 1 / sqrt(ratio), never below unity.

    The square root is a compromise: a full 1 / ratio restores the loop bandwidth next to the band edge but
    also multiplies the detector noise there, which made the strobe slip."""
    return int(np.clip(np.round(GAIN_UNITY / np.sqrt(ratio)) - GAIN_UNITY, 0, GAIN_CODE_MAX))


# bias table: one entry a notch bin of the lower half, bias over the bin as the quadratic E + L t + Q t^2 in
# 2^-14 symbol, t = (2f + 1) / 2^(F + 1) with f the F-bit notch fraction theta[17:8]. A notch at -f has the bias
# of one at +f, so bin b of the upper half reads bin N_BINS - 1 - b at fraction 2^F - 1 - f.
TABLE_BINS = N_BINS // 2
FRAC_BITS = 10
N_FRACS = 1 << FRAC_BITS
BIAS_SHIFT = 14
FIELD_WIDTHS = {"E": 13, "L": 13, "Q": 12}
FIELD_LSB = {"E": 0, "L": 13, "Q": 26}
GAIN_LSB = 38
ENTRY_BITS = 46
GRID = 32


def notch_frequency(b, t):
    """Zero of a notch t of the way into bin b, in cycles per sample, in [-0.5, 0.5)."""
    f = (b + t) / N_BINS
    return f - 1.0 if f >= 0.5 else f


def zero_batch(ksel, freqs, notch=frequency_response, points=4001, chunk=128):
    """Bias (symbols) and slope ratio at equal signal power of notches at each frequency, in closed form.

    The S-curve is r0 + |D| cos(2 pi tau + phi) with r0 = Re c[0] and D = c[1] + conj(c[-1]), so its rising
    zero follows from acos."""
    f = np.linspace(-(1 + ROLL_OFF) / 2, (1 + ROLL_OFF) / 2, points)
    freqs = np.atleast_1d(np.asarray(freqs, dtype=float))
    sign = clean_slope()
    clean = s_curve_terms()
    clean_amp = np.abs(clean[2] + np.conj(clean[0]))
    clean_power = np.trapezoid(raised_cosine_spectrum(f) ** 2, f)
    taus, ratios = [], []
    for first in range(0, len(freqs), chunk):
        part = freqs[first:first + chunk]

        def spectrum(x):
            return raised_cosine_spectrum(x)[None, :] * np.array([notch(ksel, f0, x / SPS) for f0 in part])

        own = spectrum(f)
        c_lo, c_mid, c_hi = [np.trapezoid(own * np.conj(spectrum(f - shift)) * np.exp(1j * np.pi * (f - shift))
                                          * (1.0 - np.exp(-2j * np.pi * f)), f, axis=1) for shift in (-1, 0, 1)]
        r0 = sign * np.real(c_mid)
        d = sign * (c_hi + np.conj(c_lo))
        amp = np.abs(d)
        # rising zero: cos(theta + phi) = -r0 / amp with sin(theta + phi) < 0
        theta = -np.arccos(np.clip(-r0 / amp, -1.0, 1.0)) - np.angle(d)
        tau = (theta / (2 * np.pi) + 0.5) % 1.0 - 0.5
        taus.append(np.where(np.abs(r0) <= amp, tau, np.nan))
        slope_notched = 2 * np.pi * amp * np.sqrt(np.clip(1 - (r0 / amp) ** 2, 0, None))
        power = np.trapezoid(np.abs(own) ** 2, f, axis=1)
        ratios.append(slope_notched / (2 * np.pi * clean_amp) * clean_power / power)
    return np.concatenate(taus), np.concatenate(ratios)


def interpolated(entry_fields, frac):
    """Bias in 2^-14 symbol as timing recovery forms it from an entry's fields and the notch fraction."""
    e, l, q = entry_fields
    t2 = 2 * np.asarray(frac, dtype=np.int64) + 1
    sq = (t2 * t2) >> (FRAC_BITS + 1)
    return e + ((l * t2 + q * sq + (1 << FRAC_BITS)) >> (FRAC_BITS + 1))


def check_fracs():
    """Fractions whose cells start or end at the grid points t = j / GRID, j = 0..GRID."""
    step = N_FRACS // GRID
    lower = np.minimum(np.arange(GRID + 1) * step, N_FRACS - 1)
    upper = np.maximum(np.arange(GRID + 1) * step - 1, 0)
    return lower, upper


def fit_bin(values):
    """Integer E, L, Q of one bin with the least largest error against theory at the grid points."""
    ts = np.arange(GRID + 1) / GRID
    target = values * (1 << BIAS_SHIFT)
    a = np.vstack([np.ones_like(ts), ts, ts * ts]).T
    cost = np.zeros(4)
    cost[-1] = 1.0
    a_ub = np.vstack([np.hstack([a, -np.ones((len(ts), 1))]), np.hstack([-a, -np.ones((len(ts), 1))])])
    b_ub = np.concatenate([target, -target])
    # fields held a step inside their widths, so the rounding candidates below still fit
    limits = [(2 - (1 << (FIELD_WIDTHS[name] - 1)), (1 << (FIELD_WIDTHS[name] - 1)) - 3) for name in "ELQ"]
    best = linprog(cost, A_ub=a_ub, b_ub=b_ub, bounds=limits + [(0, None)]).x[:3]
    lower, upper = check_fracs()

    def worst(fields):
        return max(np.max(np.abs(interpolated(fields, lower) - target)), np.max(np.abs(interpolated(fields, upper) - target)))

    candidates = [tuple(int(np.round(v)) + k for v, k in zip(best, step))
                  for step in np.ndindex(3, 3, 3)]
    candidates = [tuple(c - 1 for c in cand) for cand in candidates]
    fields = min(candidates, key=worst)
    for name, value in zip("ELQ", fields):
        if abs(value) >= 1 << (FIELD_WIDTHS[name] - 1):
            raise SystemExit(f"field {name} = {value} does not fit in {FIELD_WIDTHS[name]} bits")
    return fields


def encode(fields, gain):
    word = 0
    for name, value in zip("ELQ", fields):
        word |= (int(value) & ((1 << FIELD_WIDTHS[name]) - 1)) << FIELD_LSB[name]
    return word | (int(gain) << GAIN_LSB)


def decode(entry):
    fields = []
    for name in "ELQ":
        value = (int(entry) >> FIELD_LSB[name]) & ((1 << FIELD_WIDTHS[name]) - 1)
        fields.append(value - (1 << FIELD_WIDTHS[name]) if value >> (FIELD_WIDTHS[name] - 1) else value)
    return tuple(fields), (int(entry) >> GAIN_LSB) & 0xFF


def lookup(ksel, b, frac):
    """Table address and fraction of a notch in bin b at fraction frac."""
    if b >= TABLE_BINS:
        return TABLE_BINS * ksel + N_BINS - 1 - b, N_FRACS - 1 - np.asarray(frac)
    return TABLE_BINS * ksel + b, np.asarray(frac)


def job_bias(states, fracs, table):
    """B (2^-12 symbol) and G of a job from the notch states (engaged << 8 | ksel << 6 | bin) and fractions."""
    total, factor = 0, [GAIN_UNITY, GAIN_UNITY]
    for n, (state, frac) in enumerate(zip(states, fracs)):
        if not (state >> 8) & 1:
            continue
        address, frac = lookup((state >> 6) & 3, state & 63, frac)
        fields, gain = decode(table[address])
        total += int(interpolated(fields, frac))
        factor[n] += gain
    return (total + 2) >> 2, min((factor[0] * factor[1]) >> 5, 511)


def write_table(entries, path):
    """128 entries, address 32 x ksel + bin, one hex word a line."""
    lines = ["// generated by dv/py/gardner.py (make bias-table), entry 32 x ksel + bin = "
             "gain << 38 | Q << 26 | L << 13 | E"]
    lines += [f"{int(v):012x}" for v in entries.reshape(-1)]
    Path(path).write_text("\n".join(lines) + "\n")


def row(ksel, jobs, step=0.0):
    """Entries of one ksel and the largest error of the interpolated table against the freqz S-curve."""
    grid = np.arange(GRID + 1) / GRID
    freqs = np.array([[notch_frequency(b, t) for t in grid] for b in range(TABLE_BINS)])
    closed = partial(frequency_response, step=step)
    fit, _ = zero_batch(ksel, freqs.reshape(-1), closed)
    fit = fit.reshape(TABLE_BINS, GRID + 1)
    if np.isnan(fit).any():
        raise SystemExit(f"no zero crossing for some notches of ksel {ksel}")
    _, ratio = zero_batch(ksel, [notch_frequency(b, 0.5) for b in range(TABLE_BINS)], closed)
    fields = [fit_bin(fit[b]) for b in range(TABLE_BINS)]
    entries = np.array([encode(f, gain_code(r)) for f, r in zip(fields, ratio)], dtype=object)
    # the check takes the freqz response at the grid points and halfway between them, in every bin of both halves
    fine = np.arange(2 * GRID + 1) / (2 * GRID)
    check = np.array([zero_batch(ksel, [notch_frequency(b, t) for t in fine], partial(response, step=step))[0]
                      for b in range(N_BINS)])
    step = N_FRACS // (2 * GRID)
    worst, at = 0.0, 0.0
    for b in range(N_BINS):
        lower = np.minimum(np.arange(2 * GRID + 1) * step, N_FRACS - 1)
        upper = np.maximum(np.arange(2 * GRID + 1) * step - 1, 0)
        for fracs in (lower, upper):
            address, table_fracs = lookup(ksel, b, fracs)
            err = np.abs(interpolated(fields[address - TABLE_BINS * ksel], table_fracs) / (1 << BIAS_SHIFT)
                         - check[b])
            if err.max() > worst:
                worst, at = err.max(), notch_frequency(b, fine[int(np.argmax(err))])
    return entries, fit, np.array(fields), ratio, worst, at


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(Path(__file__).resolve().parents[1] / "tests/cases/bias_table.hex"))
    parser.add_argument("--limit", type=float, default=0.001,
                        help="largest interpolation error against theory anywhere in a bin, symbols")
    parser.add_argument("--lms-step", type=float, default=0.0,
                        help="zero step (rad) of the LMS notch for a strong tone, whose response to the burst the "
                             "bias then includes (0, the fixed notch, for the table of dv/tests/cases)")
    args = parser.parse_args()
    clean = s_curve(np.linspace(-0.5, 0.5, 11))
    print("clean S-curve at -0.5..0.5 symbol:", np.round(clean, 4))
    rows = []
    ok = True
    for ksel in range(len(CONTRACTION_SHIFTS)):
        entries, fit, fields, ratio, worst, at = row(ksel, 1, args.lms_step)
        rows.append(entries)
        gains = np.array([decode(v)[1] for v in entries])
        ok &= worst <= args.limit
        print(f"ksel {ksel}: bias {fit.min():+.4f} .. {fit.max():+.4f} symbol, E L Q {fields.min(0)} .. "
              f"{fields.max(0)}, gain code {gains.min()} .. {gains.max()}; interpolated against the freqz "
              f"S-curve at 65 points a bin, largest error {worst:.5f} symbol at {at:+.4f} cycle per sample")
    write_table(np.array(rows), args.out)
    print(f"written {args.out}")
    if not ok:
        raise SystemExit(f"interpolated table off theory by more than {args.limit} symbol within a bin")
