"""Writes product codewords encoded by galois for the decoder unit testbench."""

import argparse
from pathlib import Path

import numpy as np

from codes import random_codeword

# long code, shortened rows, shortened columns
SHAPES = [(1, 0, 0), (0, 0, 0), (1, 5, 9), (0, 3, 2), (1, 20, 1), (0, 10, 17), (1, 56, 0), (0, 1, 25)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(Path(__file__).resolve().parents[1] / "tests/cases/tpc_codewords.hex"))
    parser.add_argument("--count", type=int, default=40)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    lines = ["// written by dv/py/tpc_vectors.py: per codeword one word {long, short_rows, short_cols},",
             "// then 64 rows with bit c = C[r][c]"]
    for index in range(args.count):
        long_code, short_rows, short_cols = SHAPES[index % len(SHAPES)]
        n = 64 if long_code else 32
        _, cw = random_codeword(rng, n, short_rows, short_cols)
        lines.append(f"{long_code:02x}{short_rows:02x}{short_cols:02x}")
        for r in range(64):
            bits = cw[r] if r < n else np.zeros(n, np.uint8)
            word = sum(int(b) << c for c, b in enumerate(bits))
            lines.append(f"{word:016x}")
    Path(args.out).write_text("\n".join(lines) + "\n")
    print(f"{args.count} codewords written to {args.out}")


if __name__ == "__main__":
    main()
