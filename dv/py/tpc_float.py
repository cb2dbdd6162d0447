"""Floating-point Chase-Pyndiah decoder for the extended Hamming product codes and its frame error rate."""

import argparse
import functools
import itertools

import numpy as np

import cmodel
from codes import component, product_encode

# fixed-point schedule: alpha in 1/32, beta in LLR steps, and the channel LLR step
ALPHA_FIXED = [0, 10, 16, 22, 29, 32, 32, 32]
BETA_FIXED = [4, 8, 12, 16, 20, 24, 24, 24]
LLR_STEP = 0.5
ALPHA = [a / 32 for a in ALPHA_FIXED]
BETA = [b * LLR_STEP for b in BETA_FIXED]

N_LRP = 4
PATTERNS = np.array(list(itertools.product([0, 1], repeat=N_LRP)), np.uint8)


class ChaseRows:
    def __init__(self, n):
        code = component(n)
        self.n = n
        self.h = code.parity_check()[:-1, :-1]
        weights = 1 << np.arange(self.h.shape[0])
        self.column_syndrome = self.h.T @ weights
        self.error_at = np.full(1 << self.h.shape[0], -1)
        self.error_at[self.column_syndrome] = np.arange(n - 1)
        self.weights = weights

    def candidates(self, hard, lrp):
        rows = hard.shape[0]
        words = np.repeat(hard[:, None, :], len(PATTERNS), axis=1)
        flips = np.zeros_like(words)
        np.put_along_axis(flips, np.broadcast_to(lrp[:, None, :], (rows, len(PATTERNS), N_LRP)),
                          np.broadcast_to(PATTERNS[None], (rows, len(PATTERNS), N_LRP)), axis=2)
        words ^= flips

        # one-error correction on the cyclic part, then the overall parity
        syndrome = ((words[..., :-1].astype(np.int64) @ self.h.T) & 1) @ self.weights
        position = self.error_at[syndrome]
        row, pattern = np.nonzero(position >= 0)
        words[row, pattern, position[row, pattern]] ^= 1
        words[..., -1] = words[..., :-1].sum(axis=-1) & 1
        return words

    def soft_out(self, llr, beta):
        """Extrinsic for each row of llr (rows, n): positive means bit 0."""
        hard = (llr < 0).astype(np.uint8)
        lrp = np.argpartition(np.abs(llr), N_LRP, axis=1)[:, :N_LRP]
        words = self.candidates(hard, lrp)
        metric = (llr[:, None, :] * (1.0 - 2.0 * words)).sum(axis=-1)
        best = np.argmax(metric, axis=1)
        decision = np.take_along_axis(words, best[:, None, None], axis=1)[:, 0, :]
        best_metric = metric.max(axis=1)

        # competitor with the opposite bit at each position
        differs = words != decision[:, None, :]
        competitor = np.where(differs, metric[:, :, None], -np.inf).max(axis=1)
        sign = 1.0 - 2.0 * decision
        soft = np.where(np.isfinite(competitor), sign * (best_metric[:, None] - competitor) / 2.0, np.nan)
        extrinsic = np.where(np.isnan(soft), beta * sign, soft - llr)
        return extrinsic, decision


@functools.lru_cache(maxsize=None)
def chase_rows(n):
    return ChaseRows(n)


def decode(channel, n, half_iterations=8, early_stop=False, alpha=ALPHA, beta=BETA):
    """Decode an n x n channel LLR matrix; returns the hard decisions and half-iterations run."""
    rows = chase_rows(n)
    code = component(n)
    extrinsic = np.zeros_like(channel)
    decision = (channel < 0).astype(np.uint8)
    for half in range(half_iterations):
        column_pass = half & 1
        llr = channel + alpha[half] * extrinsic
        if column_pass:
            w, d = rows.soft_out(llr.T, beta[half])
            extrinsic, decision = w.T, d.T
        else:
            extrinsic, decision = rows.soft_out(llr, beta[half])
        if early_stop and not code.syndrome(decision).any() and not code.syndrome(decision.T).any():
            return decision, half + 1
    return decision, half_iterations


def quantize(channel):
    return np.clip(np.floor(channel / LLR_STEP + 0.5), -16, 15).astype(np.int8)


def frame_error_rate(n, ebn0_db, frames, rng, short=0, half_iterations=8, fixed=None):
    k = component(n).k
    rate = (k - short) ** 2 / (n - short) ** 2
    sigma = np.sqrt(1.0 / (2.0 * rate * 10 ** (ebn0_db / 10)))
    errors = 0
    for _ in range(frames):
        info = rng.integers(0, 2, (k - short, k - short), dtype=np.uint8)
        cw = product_encode(info, n, short, short)
        received = 1.0 - 2.0 * cw + sigma * rng.standard_normal(cw.shape)
        channel = 2.0 * received / sigma**2
        channel[:short, :] = channel[:, :short] = 1e3
        if fixed is None:
            decision, _ = decode(channel, n, half_iterations)
        else:
            decision, _ = cmodel.tpc_decode(fixed, quantize(channel), half_iterations // 2, False,
                                            ALPHA_FIXED, BETA_FIXED)
        errors += int((decision != cw).any())
    return errors / frames


def crossing_db(ebn0, fer, target):
    """Eb/N0 where the FER curve crosses target, interpolating log10(FER) linearly."""
    for k in range(len(ebn0) - 1):
        if fer[k] >= target > fer[k + 1]:
            high = np.log10(fer[k])
            low = np.log10(max(fer[k + 1], 1e-6))
            return ebn0[k] + (high - np.log10(target)) / (high - low) * (ebn0[k + 1] - ebn0[k])
    return np.nan


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    parser.add_argument("--n", type=int, default=64)
    parser.add_argument("--frames", type=int, default=200)
    parser.add_argument("--ebn0", type=float, nargs="+", default=[3.0, 3.25, 3.5])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--fixed", action="store_true", help="also run the fixed-point C model")
    args = parser.parse_args()
    lib = cmodel.load() if args.fixed else None
    curves = {}
    for ebn0 in args.ebn0:
        for name, model in [("float", None)] + ([("fixed", lib)] if lib else []):
            rng = np.random.default_rng(args.seed)
            fer = frame_error_rate(args.n, ebn0, args.frames, rng, fixed=model)
            curves.setdefault(name, []).append(fer)
            print(f"({args.n},{component(args.n).k})^2 QPSK Eb/N0 {ebn0:.2f} dB {name}: FER {fer:.4f} "
                  f"over {args.frames} frames")
    if lib:
        crossing = {name: crossing_db(args.ebn0, fer, 1e-2) for name, fer in curves.items()}
        gap = crossing["fixed"] - crossing["float"]
        print(f"FER 1e-2 at {crossing['float']:.2f} dB float, {crossing['fixed']:.2f} dB fixed: gap {gap:+.2f} dB")
        raise SystemExit(0 if abs(gap) <= 0.3 else 1)
