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


def bias(notch, span=0.25, points=20001):
    """Timing offset (symbols) where the S-curve crosses zero with the clean curve's slope."""
    offsets = np.linspace(-span, span, points)
    slope = np.sign(s_curve([0.01])[0])
    curve = s_curve(offsets, notch) * slope
    crossing = np.nonzero((curve[:-1] < 0) & (curve[1:] >= 0))[0]
    if len(crossing) == 0:
        return np.nan
    i = crossing[np.argmin(np.abs(offsets[crossing]))]
    return offsets[i] - curve[i] * (offsets[i + 1] - offsets[i]) / (curve[i + 1] - curve[i])


FRAC_BITS = 3


def edge_frequency(b):
    """Lower edge of notch frequency bin b (theta = b x 2^18) in cycles per sample, in [-0.5, 0.5)."""
    f = b / N_BINS
    return f - 1.0 if f >= 0.5 else f


def bias_table():
    table = np.zeros((len(CONTRACTION_SHIFTS), N_BINS))
    for ksel in range(len(CONTRACTION_SHIFTS)):
        for b in range(N_BINS):
            table[ksel, b] = bias(lambda x: frequency_response(ksel, edge_frequency(b), x))
    return table


def interpolated(codes, ksel, b, frac):
    """Bias in 2^-12 symbol as timing recovery forms it from the table codes."""
    lo = int(codes[ksel, b])
    hi = int(codes[ksel, (b + 1) % N_BINS])
    return lo + (((hi - lo) * (2 * frac + 1) + 8) >> 4)


def check_table(codes, limit):
    """Interpolated table against the S-curve of the freqz notch at the middle of every eighth of a bin."""
    worst_all = 0.0
    for ksel in range(len(CONTRACTION_SHIFTS)):
        worst, at = 0.0, 0.0
        for b in range(N_BINS):
            for frac in range(1 << FRAC_BITS):
                f = (b + (frac + 0.5) / (1 << FRAC_BITS)) / N_BINS
                f = f - 1.0 if f >= 0.5 else f
                theory = bias(lambda x: response(ksel, f, x))
                err = abs(interpolated(codes, ksel, b, frac) / 4096 - theory)
                if err > worst:
                    worst, at = err, f
        worst_all = max(worst_all, worst)
        print(f"ksel {ksel}: interpolated table against freqz theory, largest error {worst:.5f} symbol "
              f"at {at:+.4f} cycle per sample")
    return worst_all <= limit


def table_codes(table):
    return np.clip(np.round(np.nan_to_num(table) * 4096), -32768, 32767).astype(int)


def write_table(table, path):
    """256 signed 16-bit entries in 2^-12 symbol, address 64 x ksel + bin, one hex word a line."""
    codes = table_codes(table)
    lines = ["// written by dv/py/gardner.py: notch bias at the bin's lower edge, 2^-12 symbol, "
             "address 64 x ksel + bin"]
    lines += [f"{int(v) & 0xffff:04x}" for v in codes.reshape(-1)]
    Path(path).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(Path(__file__).resolve().parents[1] / "tests/cases/bias_table.hex"))
    parser.add_argument("--limit", type=float, default=0.01,
                        help="largest interpolation error against theory, symbols")
    args = parser.parse_args()
    clean = s_curve(np.linspace(-0.5, 0.5, 11))
    print("clean S-curve at -0.5..0.5 symbol:", np.round(clean, 4))
    table = bias_table()
    for ksel, row in enumerate(table):
        print(f"ksel {ksel}: bias {np.nanmin(row):+.4f} .. {np.nanmax(row):+.4f} symbol, "
              f"edges 0 and 32 {row[0]:+.4f} {row[32]:+.4f}")
    if np.isnan(table).any():
        raise SystemExit("no zero crossing for some entries")
    write_table(table, args.out)
    print(f"written {args.out}")
    if not check_table(table_codes(table), args.limit):
        raise SystemExit(f"interpolated table off theory by more than {args.limit} symbol")
