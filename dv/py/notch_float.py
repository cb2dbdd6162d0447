"""Complex one-pole notch response from scipy.signal.freqz, held against the fixed-point C notch."""

import argparse
import ctypes
import sys

import numpy as np
from scipy import signal

# contraction factor k = 1 - 2^-M with M = 2 + ksel
CONTRACTION_SHIFTS = (2, 3, 4, 5)
N_BINS = 64
THETA_TURN = 1 << 24


def contraction(ksel):
    return 1.0 - 2.0 ** -CONTRACTION_SHIFTS[ksel]


def bin_frequency(b):
    """Centre of notch frequency bin b (theta[23:18]) in cycles per sample, in [-0.5, 0.5)."""
    f = (b + 0.5) / N_BINS
    return f - 1.0 if f >= 0.5 else f


def coefficients(ksel, f0, step=0.0):
    """Numerator and denominator in z^-1. A step adds the response of a zero that follows the normalized LMS
    gradient of a strong tone at f0 with that step (rad, the zero of a sample being the one the previous sample
    left), as it acts on a weak signal beside the tone: (1 - D + step D^2 / 2) / (1 - D + step D^2), D = z0 z^-1."""
    zero = np.exp(2j * np.pi * f0)
    b, a = np.array([1.0, -zero]), np.array([1.0, -contraction(ksel) * zero])
    if step:
        b = np.convolve(b, [1.0, -zero, step / 2 * zero ** 2])
        a = np.convolve(a, [1.0, -zero, step * zero ** 2])
    return b, a


def response(ksel, f0, freqs, step=0.0):
    b, a = coefficients(ksel, f0, step)
    _, h = signal.freqz(b, a, worN=2 * np.pi * np.asarray(freqs))
    return h


def frequency_response(ksel, f0, freqs, step=0.0):
    """Closed form of the freqz response, for the vectorized S-curve integrals."""
    zero = np.exp(2j * np.pi * f0)
    w = np.exp(-2j * np.pi * np.asarray(freqs))
    h = (1.0 - zero * w) / (1.0 - contraction(ksel) * zero * w)
    if step:
        d = zero * w
        h = h * (1.0 - d + step / 2 * d * d) / (1.0 - d + step * d * d)
    return h


def fixed_response(lib, ksel, theta, freq, amplitude=1000.0, samples=4096, settle=512):
    re, im = ctypes.c_double(), ctypes.c_double()
    lib.tnd_notch_response(ksel, ctypes.c_uint32(theta), ctypes.c_double(freq), ctypes.c_double(amplitude),
                           samples, settle, ctypes.byref(re), ctypes.byref(im))
    return complex(re.value, im.value)


def compare(lib, tolerance_db=0.1, depth_db=-40.0):
    """Fixed-point gain against freqz: within tolerance outside the notch, deep at the zero."""
    ok = True
    rng = np.random.default_rng(5)
    for ksel in range(len(CONTRACTION_SHIFTS)):
        worst = 0.0
        deepest = -np.inf
        for theta in rng.integers(0, THETA_TURN, 8):
            f0 = theta / THETA_TURN
            probes = f0 + np.array([-0.31, -0.12, -0.05, -0.02, 0.02, 0.05, 0.12, 0.31])
            expected = 20 * np.log10(np.abs(response(ksel, f0, probes)))
            measured = np.array([20 * np.log10(abs(fixed_response(lib, ksel, int(theta), f))) for f in probes])
            worst = max(worst, np.max(np.abs(measured - expected)))
            deepest = max(deepest, 20 * np.log10(abs(fixed_response(lib, ksel, int(theta), f0)) + 1e-12))
        good = worst <= tolerance_db and deepest <= depth_db
        ok &= good
        print(f"ksel {ksel} k {contraction(ksel):.5f}: largest gain error {worst:.3f} dB, "
              f"gain at the zero at most {deepest:.1f} dB {'ok' if good else 'FAIL'}")
    return ok


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--f0", type=float, default=0.1)
    args = parser.parse_args()
    freqs = np.array([-0.4, -0.2, 0.0, args.f0 - 0.01, args.f0, args.f0 + 0.01, 0.3])
    for ksel in range(len(CONTRACTION_SHIFTS)):
        gain = 20 * np.log10(np.abs(response(ksel, args.f0, freqs)) + 1e-12)
        print(f"k = {contraction(ksel):.6f}: gain dB at", " ".join(f"{f:+.3f}:{g:.2f}" for f, g in zip(freqs, gain)))
    import cmodel
    sys.exit(0 if compare(cmodel.load()) else 1)
