"""Burst format: unique word, pilots, modulation, product code, interleaver, CRC."""

import numpy as np

UW_LEN = 64
PILOT_LEN = 16
PILOT_PERIOD = 256
MOD_BITS = {0: 2, 1: 3, 2: 4}

# outer-to-inner radius ratio of 16APSK in Q2.6, programmed as DETECT.RING_RATIO
RING_RATIO = 182


def crc32_bits(bits):
    """IEEE 802.3 CRC-32 of a bit sequence, first bit first, as the reflected Ethernet CRC.

    Returns the 32 check bits in transmission order, bit 0 of the register first.
    """
    crc = 0xFFFFFFFF
    for b in bits:
        fb = (crc ^ int(b)) & 1
        crc >>= 1
        if fb:
            crc ^= 0xEDB88320
    crc ^= 0xFFFFFFFF
    return np.array([(crc >> k) & 1 for k in range(32)], dtype=np.uint8)


class ExtHamming:
    """Extended Hamming code as a systematic BCH code, message first.

    Position j < n holds the coefficient of x^(n-1-j); position N-1 is overall parity.
    """

    def __init__(self, m, poly):
        self.m = m
        self.N = 1 << m
        self.n = self.N - 1
        self.K = self.n - m
        self.poly = poly
        # h[j] = x^(n-1-j) mod g(x), bit b holding the coefficient of x^b
        self.h = np.array([self._mod(1 << (self.n - 1 - j)) for j in range(self.n)])

    def _mod(self, v):
        for d in range(v.bit_length() - 1, self.m - 1, -1):
            if v >> d & 1:
                v ^= self.poly << (d - self.m)
        return v

    def encode(self, msg):
        r = 0
        for j, b in enumerate(msg):
            if b:
                r ^= int(self.h[j])
        parity = [(r >> (self.m - 1 - i)) & 1 for i in range(self.m)]
        word = np.concatenate([np.asarray(msg, dtype=np.uint8), np.array(parity, dtype=np.uint8)])
        return np.concatenate([word, [word.sum() % 2]]).astype(np.uint8)

    def syndrome(self, word):
        s = 0
        for j in range(self.n):
            if word[j]:
                s ^= int(self.h[j])
        return s


CODE_LONG = ExtHamming(6, 0b1000011)
CODE_SHORT = ExtHamming(5, 0b100101)


def check_against_galois(rng):
    """Cross-check the component encoders with galois, when it is installed."""
    try:
        import galois
    except ImportError:
        return None
    for code, (n, k) in ((CODE_SHORT, (31, 26)), (CODE_LONG, (63, 57))):
        bch = galois.BCH(n, k)
        for _ in range(20):
            msg = rng.integers(0, 2, k)
            ref = np.array(bch.encode(galois.GF2(msg)), dtype=np.uint8)
            ref = np.concatenate([ref, [ref.sum() % 2]])
            if not np.array_equal(ref, code.encode(msg)):
                raise AssertionError("component encoder differs from galois BCH(%d,%d)" % (n, k))
    return True


def bitrev(v, bits):
    return int(format(v, "0%db" % bits)[::-1], 2)


def interleaver_order(N, sr, sc):
    """Matrix positions (R, C) in transmission order: tiles in bit-reversed order, diagonals inside."""
    T = N // 4
    B = 8 if N == 64 else 6
    order = []
    for i in range(T * T):
        t = bitrev(i, B)
        for j in range(16):
            r = j % 4
            c = (j // 4 + r) % 4
            R = 4 * (t // T) + r
            C = 4 * (t % T) + c
            if R >= sr and C >= sc:
                order.append((R, C))
    return order


class BurstFormat:
    """Tables shared by the terminal and the block: code table and unique words."""

    def __init__(self):
        # code index -> (long, shortened rows, shortened columns)
        self.codes = {0: (1, 0, 0), 1: (0, 0, 0), 2: (1, 4, 4), 3: (1, 7, 0),
                      4: (0, 2, 2), 5: (1, 0, 9), 6: (0, 4, 0), 7: (1, 13, 13)}
        rng = np.random.default_rng(2026)
        self.uws = [rng.integers(0, 4, UW_LEN) for _ in range(4)]

    def table_lines(self):
        lines = []
        for idx, (long_code, rows, cols) in sorted(self.codes.items()):
            lines.append("code %d %d %d %d" % (idx, long_code, rows, cols))
        for idx, uw in enumerate(self.uws):
            word = 0
            for n, s in enumerate(uw):
                word |= int(s) << (2 * n)
            lines.append("uw %d %032x" % (idx, word))
        return lines


def label_qpsk(bits):
    """Bit 0 set: I negative; bit 1 set: Q negative."""
    bits = bits.astype(int)
    return ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)


def label_8psk(bits):
    bits = bits.astype(int)
    label = bits[:, 0] + 2 * bits[:, 1] + 4 * bits[:, 2]
    gray_to_k = {k ^ (k >> 1): k for k in range(8)}
    k = np.array([gray_to_k[int(v)] for v in label])
    return np.exp(1j * np.pi / 4 * k)


def label_16apsk(bits, ring_ratio=RING_RATIO):
    gamma = max(ring_ratio, 64) / 64.0
    out = np.zeros(len(bits), dtype=complex)
    for n, b in enumerate(bits):
        sel = (int(b[3]) << 1) | int(b[2])
        if sel == 0b01:
            p = np.exp(1j * np.pi / 12)
        elif sel == 0b00:
            p = np.exp(1j * np.pi / 4)
        elif sel == 0b10:
            p = np.exp(1j * 5 * np.pi / 12)
        else:
            p = np.exp(1j * np.pi / 4) / gamma
        i = -p.real if b[0] else p.real
        q = -p.imag if b[1] else p.imag
        out[n] = i + 1j * q
    return out


def uw_symbols(uw):
    """Symbol m: I negative when bit 2m of the table entry is set, Q negative when bit 2m+1 is."""
    bits = np.stack([uw & 1, (uw >> 1) & 1], axis=-1)
    return label_qpsk(bits)


def n_symbols_for(mod, N, sr, sc):
    coded = (N - sr) * (N - sc)
    n_data = -(-coded // MOD_BITS[mod])
    return 64 + n_data + 16 * (n_data // 256), n_data


class Burst:
    """One burst: info bits with CRC, product codeword, interleaved and mapped symbols."""

    def __init__(self, fmt, mod, code, uw, rng, bad_crc=False):
        self.fmt = fmt
        self.mod = mod
        self.code = code
        self.uw = uw
        long_code, sr, sc = fmt.codes[code]
        comp = CODE_LONG if long_code else CODE_SHORT
        self.comp = comp
        self.sr = sr
        self.sc = sc
        self.rows = comp.K - sr
        self.cols = comp.K - sc
        n_info = self.rows * self.cols
        self.payload = rng.integers(0, 2, n_info - 32).astype(np.uint8)
        self.info = np.concatenate([self.payload, crc32_bits(self.payload)])
        if bad_crc:
            self.info[-1] ^= 1
        self.matrix = self.product_encode()
        self.bits = np.array([self.matrix[R, C] for R, C in interleaver_order(comp.N, sr, sc)],
                             dtype=np.uint8)
        self.data = self.map(self.bits)
        self.symbols = self.frame(uw_symbols(fmt.uws[uw]), self.data)

    def product_encode(self):
        comp = self.comp
        m = np.zeros((comp.K, comp.K), dtype=np.uint8)
        m[self.sr:, self.sc:] = self.info.reshape(self.rows, self.cols)
        rows = np.array([comp.encode(r) for r in m])
        return np.array([comp.encode(c) for c in rows.T]).T

    def map(self, bits):
        nb = MOD_BITS[self.mod]
        pad = (-len(bits)) % nb
        b = np.concatenate([bits, np.zeros(pad, dtype=np.uint8)]).reshape(-1, nb)
        if self.mod == 0:
            return label_qpsk(b)
        if self.mod == 1:
            return label_8psk(b)
        return label_16apsk(b)

    def frame(self, uw, data):
        pilot = uw[:PILOT_LEN]
        parts = [uw]
        for g in range(0, len(data), PILOT_PERIOD):
            seg = data[g:g + PILOT_PERIOD]
            parts.append(seg)
            if len(seg) == PILOT_PERIOD:
                parts.append(pilot)
        return np.concatenate(parts)

    @property
    def n_symbols(self):
        return len(self.symbols)

    def payload_bytes(self):
        bits = np.concatenate([self.payload, np.zeros((-len(self.payload)) % 8, dtype=np.uint8)])
        return [int(sum(int(b[j]) << j for j in range(8))) for b in bits.reshape(-1, 8)]
