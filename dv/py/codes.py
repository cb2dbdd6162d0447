"""Extended BCH component codes and the shortened product code, encoded with galois."""

import functools

import galois
import numpy as np

# (n, k) of the extended codes and the BCH code each extends
COMPONENTS = {32: (32, 26), 64: (64, 57)}


class ExtendedBch:
    def __init__(self, n):
        self.n, self.k = COMPONENTS[n]
        self.bch = galois.BCH(self.n - 1, self.k)

    def encode(self, info):
        """Codeword rows for info rows (..., k): k info bits, n-k-1 BCH parity bits, overall parity last."""
        info = np.atleast_2d(np.asarray(info, dtype=np.uint8))
        word = np.asarray(self.bch.encode(galois.GF2(info)), dtype=np.uint8)
        parity = word.sum(axis=-1, keepdims=True) & 1
        return np.concatenate([word, parity], axis=-1).astype(np.uint8)

    def parity_check(self):
        """Parity-check matrix (n-k, n) of the extended code: BCH checks, then the overall parity."""
        h = np.asarray(self.bch.H, dtype=np.uint8)
        h = np.concatenate([h, np.zeros((h.shape[0], 1), np.uint8)], axis=1)
        return np.concatenate([h, np.ones((1, self.n), np.uint8)], axis=0)

    def syndrome(self, words):
        return (np.asarray(words, dtype=np.int64) @ self.parity_check().T) & 1


@functools.lru_cache(maxsize=None)
def component(n):
    return ExtendedBch(n)


def product_encode(info, n, short_rows=0, short_cols=0):
    """Encode an info block of (k - short_rows) x (k - short_cols) bits into an n x n matrix.

    Shortened rows and columns are the leading ones (index 0 up); they hold zeros
    and are part of the matrix so every row and column stays a codeword of the
    full-length code."""
    code = component(n)
    k = code.k
    full = np.zeros((k, k), np.uint8)
    full[short_rows:, short_cols:] = info
    rows = code.encode(full)
    return code.encode(rows.T).T


def random_codeword(rng, n, short_rows=0, short_cols=0):
    k = COMPONENTS[n][1]
    info = rng.integers(0, 2, (k - short_rows, k - short_cols), dtype=np.uint8)
    return info, product_encode(info, n, short_rows, short_cols)


if __name__ == "__main__":
    rng = np.random.default_rng(1)
    for n in (32, 64):
        code = component(n)
        info, cw = random_codeword(rng, n, 3, 5)
        assert not code.syndrome(cw).any() and not code.syndrome(cw.T).any()
        assert not cw[:3, :].any() and not cw[:, :5].any()
        print(f"({n},{code.k})^2 shortened by 3 rows and 5 columns: every row and column checks")
