#!/usr/bin/env python3
"""Codewords from the terminal model's encoder as LLR streams, for the C model's back-end self-check."""

import sys

import numpy as np

from burst import MOD_BITS, Burst, BurstFormat, interleaver_order

AMPLITUDE = 10


def stream(burst, rng, weak_fraction=0.0):
    """LLRs in transmission order, positive for bit 0, with a fraction turned weak and wrong."""
    llr = np.where(burst.bits == 0, AMPLITUDE, -AMPLITUDE)
    if weak_fraction:
        wrong = rng.random(len(llr)) < weak_fraction
        llr = np.where(wrong, -np.sign(llr) * 2, llr)
    return [int(v) for v in llr]


def recode(burst):
    burst.matrix = burst.product_encode()
    order = interleaver_order(burst.comp.N, burst.sr, burst.sc)
    burst.bits = np.array([burst.matrix[r, c] for r, c in order], dtype=np.uint8)


def main():
    out = sys.argv[1]
    rng = np.random.default_rng(7)
    fmt = BurstFormat()
    cases = []

    # every code table entry of the terminal, noisy, early stop
    for code in range(8):
        burst = Burst(fmt, code % 3, code, code % 4, rng)
        cases.append(("code%d" % code, burst, stream(burst, rng, 0.04), 1, 4, 0, -1))

    # clean codeword stops after the first half-iteration
    burst = Burst(fmt, 0, 0, 0, rng)
    cases.append(("clean_early_stop", burst, stream(burst, rng), 1, 4, 0, 1))

    # without early stop every iteration runs
    burst = Burst(fmt, 0, 1, 1, rng)
    cases.append(("two_iterations", burst, stream(burst, rng), 0, 2, 0, 2))

    # a valid codeword whose crc field is wrong
    burst = Burst(fmt, 0, 2, 2, rng)
    burst.info[-1] ^= 1
    recode(burst)
    cases.append(("bad_crc", burst, stream(burst, rng), 1, 4, 1, -1))

    # stream ends 24 bits early: the rest is assembled as 0
    burst = Burst(fmt, 1, 5, 3, rng)
    cases.append(("short_stream", burst, stream(burst, rng)[:-24], 1, 4, 0, -1))

    # padding of the last symbol and beyond is dropped
    burst = Burst(fmt, 2, 4, 0, rng)
    llr = stream(burst, rng)
    n_bits = MOD_BITS[2]
    llr += [-15] * ((-len(llr)) % n_bits + n_bits)
    cases.append(("padding", burst, llr, 1, 4, 0, -1))

    with open(out, "w") as f:
        for name, burst, llr, early, max_iter, status, iterations in cases:
            long_code, sr, sc = fmt.codes[burst.code]
            payload = burst.payload_bytes() if status == 0 else []
            f.write("case %s %d %d %d %d %d %d %d %d %d %d %d\n" % (
                name, long_code, sr, sc, burst.mod, burst.code, burst.uw, early, max_iter, status,
                len(payload), iterations))
            f.write("llr %d %s\n" % (len(llr), " ".join(str(v) for v in llr)))
            f.write("payload %s\n" % " ".join("%02x" % b for b in payload))
    print("wrote %d cases to %s" % (len(cases), out))


if __name__ == "__main__":
    main()
