"""Gardner S-curve through a notched raised-cosine pulse and the notch-bias table."""

import argparse
from pathlib import Path

import numpy as np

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
    """Gain code g of an entry, loop factor (32 + g) / 32, never below unity."""
    return int(np.clip(np.round(GAIN_UNITY / ratio) - GAIN_UNITY, 0, GAIN_CODE_MAX))


def gain_row(ksel, notch=frequency_response):
    return np.array([gain_code(slope_ratio(lambda x, f=notch_frequency(b, EIGHTHS / 2): notch(ksel, f, x)))
                     for b in range(N_BINS)])


FRAC_BITS = 3
EIGHTHS = 1 << FRAC_BITS
BIAS_BITS = 11
CURVATURE_MAX = 15


def notch_frequency(b, frac):
    """Zero of a notch frac eighths into bin b, in cycles per sample, in [-0.5, 0.5)."""
    f = (b + frac / EIGHTHS) / N_BINS
    return f - 1.0 if f >= 0.5 else f


def theory(ksel, fracs, notch=frequency_response):
    """Bias of the notched pulse at the given fractions of every bin (fractions in eighths)."""
    return np.array([[bias(lambda x, f=notch_frequency(b, frac): notch(ksel, f, x)) for frac in fracs]
                     for b in range(N_BINS)])


def weight(frac):
    """t (1 - t) x 256 at t = (2 frac + 1) / 16, the middle of the eighth."""
    return (2 * frac + 1) * (15 - 2 * frac)


def interpolated(low, high, curvature, frac):
    """Bias in 2^-12 symbol as timing recovery forms it from two entries' fields."""
    return low + (((high - low) * (2 * frac + 1) + 2 * curvature * weight(frac) + 8) >> 4)


def fit_row(edges, mids):
    """Edge biases and the curvature of every bin of one ksel, in 2^-12 and 2^-7 symbol.

    The curvature is the least-squares fit to the residual of the linear interpolation at the middles of
    the eighths, then the best of its integer neighbours against the largest error."""
    low = np.round(edges * 4096).astype(int)
    curvature = np.zeros(N_BINS, dtype=int)
    fracs = np.arange(EIGHTHS)
    w = weight(fracs) / 8.0
    for b in range(N_BINS):
        high = low[(b + 1) % N_BINS]
        linear = np.array([interpolated(low[b], high, 0, f) for f in fracs])
        c = np.sum((mids[b] * 4096 - linear) * w) / np.sum(w * w)
        candidates = range(int(np.floor(c)) - 1, int(np.ceil(c)) + 2)
        errors = [np.max(np.abs(np.array([interpolated(low[b], high, k, f) for f in fracs]) - mids[b] * 4096))
                  if abs(k) <= CURVATURE_MAX else np.inf for k in candidates]
        curvature[b] = candidates[int(np.argmin(errors))]
    return low, curvature


def encode(low, curvature, gain):
    """Entry = B + 2048 C in bits 15:0 and the gain code in 23:16, so a plain bias below 1024 reads with
    C = 0 and unity gain."""
    if np.any(np.abs(low) >= 1 << (BIAS_BITS - 1)):
        raise SystemExit("a bias does not fit in 11 bits")
    return ((low + 2048 * curvature) & 0xFFFF) | (gain << 16)


def decode(entry):
    entry = entry & 0xFFFF
    low = entry & 0x7FF
    low = np.where(low >= 1024, low - 2048, low)
    curvature = ((entry >> 11) + ((entry >> 10) & 1)) & 31
    return low, np.where(curvature >= 16, curvature - 32, curvature)


def check_row(entries, mids, ends):
    """Largest error of the interpolated entries against theory at the middles of the eighths, and at
    their ends, which the fraction cannot tell from the middle."""
    low, curvature = decode(entries)
    worst_mid, at, worst_end = 0.0, 0.0, 0.0
    for b in range(N_BINS):
        for f in range(EIGHTHS):
            value = interpolated(int(low[b]), int(low[(b + 1) % N_BINS]), int(curvature[b]), f) / 4096
            err = abs(value - mids[b, f])
            if err > worst_mid:
                worst_mid, at = err, notch_frequency(b, f + 0.5)
            worst_end = max(worst_end, abs(value - ends[b, f]), abs(value - ends[b, f + 1]))
    return worst_mid, at, worst_end


def write_table(entries, path):
    """256 entries, address 64 x ksel + bin, one hex word a line."""
    lines = ["// generated by dv/py/gardner.py (make bias-table), entry 64 x ksel + bin = "
             "gain << 16 | (edge + 2048 x curve)"]
    lines += [f"{int(v):06x}" for v in entries.reshape(-1)]
    Path(path).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(Path(__file__).resolve().parents[1] / "tests/cases/bias_table.hex"))
    parser.add_argument("--limit", type=float, default=0.001,
                        help="largest interpolation error against theory anywhere in a bin, symbols")
    args = parser.parse_args()
    clean = s_curve(np.linspace(-0.5, 0.5, 11))
    print("clean S-curve at -0.5..0.5 symbol:", np.round(clean, 4))
    rows = []
    ok = True
    for ksel in range(len(CONTRACTION_SHIFTS)):
        # closed-form notch at the bin edges and the middles of the eighths for the table
        points = theory(ksel, np.concatenate(([0.0], np.arange(EIGHTHS) + 0.5)))
        if np.isnan(points).any():
            raise SystemExit("no zero crossing for some entries")
        low, curvature = fit_row(points[:, 0], points[:, 1:])
        gain = gain_row(ksel)
        rows.append(encode(low, curvature, gain))
        # freqz notch at the ends and middles of the eighths for the check
        check = theory(ksel, np.arange(2 * EIGHTHS) / 2, response)
        ends = np.concatenate((check[:, 0::2], np.roll(check[:, :1], -1, axis=0)), axis=1)
        worst_mid, at, worst_end = check_row(rows[-1], check[:, 1::2], ends)
        ok &= max(worst_mid, worst_end) <= args.limit
        print(f"ksel {ksel}: bias {points[:, 0].min():+.4f} .. {points[:, 0].max():+.4f} symbol, curvature "
              f"{curvature.min()} .. {curvature.max()}, gain code {gain.min()} .. {gain.max()}; "
              f"interpolated against freqz theory, largest error "
              f"{worst_mid:.5f} symbol at {at:+.4f} cycle per sample, {worst_end:.5f} at the ends of the eighths")
    write_table(np.array(rows), args.out)
    print(f"written {args.out}")
    if not ok:
        raise SystemExit(f"interpolated table off theory by more than {args.limit} symbol within a bin")
