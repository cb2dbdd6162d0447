#!/usr/bin/env python3
"""Terminal and channel model for the top-level testbench."""

import argparse
import bisect
import glob
import hashlib
import os
import shutil
import sys
import tempfile
import zlib


def cache_folder(name):
    """Folder of a case in TND_CASE_CACHE, named by the case and the generator's source."""
    root = os.environ.get("TND_CASE_CACHE")
    if not root:
        return None
    here = os.path.dirname(os.path.abspath(__file__))
    digest = hashlib.sha256(name.encode())
    for source in sorted(glob.glob(os.path.join(here, "*.py"))):
        with open(source, "rb") as f:
            digest.update(f.read())
    return os.path.join(root, "%s-%s" % (name, digest.hexdigest()[:16]))


def copy_cached(name, out_dir):
    # tests that share a case run side by side, so the first one writes it and the others copy it
    folder = cache_folder(name)
    if folder is None or not os.path.isdir(folder):
        return False
    shutil.copytree(folder, os.path.join(out_dir, name), dirs_exist_ok=True)
    print("wrote", os.path.join(out_dir, name), "from", folder)
    return True


# the cases a test asks for are mostly cached already, and copying them needs no numpy
if __name__ == "__main__" and len(sys.argv) > 3 and sys.argv[1] == "--out" and \
        all(copy_cached(name, sys.argv[2]) for name in sys.argv[3:]):
    sys.exit(0)

import numpy as np  # noqa: E402

from burst import CODE_LONG, CODE_SHORT, Burst, BurstFormat, check_against_galois, n_symbols_for

SPS = 2
ROLLOFF = 0.25
SPAN = 16
IN_BITS = 12
MIN_SPACING = 8


def rrc_taps(rolloff=ROLLOFF, sps=SPS, span=SPAN):
    t = np.arange(-span * sps / 2, span * sps / 2 + 1) / sps
    taps = np.zeros_like(t)
    for n, x in enumerate(t):
        if abs(x) < 1e-12:
            taps[n] = 1.0 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(x) - 1 / (4 * rolloff)) < 1e-9:
            taps[n] = rolloff / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                                              + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            taps[n] = (np.sin(np.pi * x * (1 - rolloff))
                       + 4 * rolloff * x * np.cos(np.pi * x * (1 + rolloff))) / (
                           np.pi * x * (1 - (4 * rolloff * x) ** 2))
    return taps / np.sqrt(np.sum(taps ** 2))


def shape(symbols, delay=0.0, rolloff=ROLLOFF):
    """Matched-filter output at SPS samples a symbol, delayed by a fraction of a symbol.

    The cascade of transmit and receive root-raised-cosine filters is a raised cosine,
    evaluated directly at the shifted sampling instants.
    """
    n_out = (len(symbols) + SPAN) * SPS
    t = np.arange(n_out) / SPS - SPAN / 2 - delay
    out = np.zeros(n_out, dtype=complex)
    for k, a in enumerate(symbols):
        x = t - k
        near = np.abs(x) < SPAN / 2
        out[near] += a * raised_cosine(x[near], rolloff)
    return out


def raised_cosine(x, rolloff):
    out = np.sinc(x)
    den = 1 - (2 * rolloff * x) ** 2
    sing = np.abs(den) < 1e-9
    out = np.where(sing, np.pi / 4 * np.sinc(1 / (2 * rolloff)),
                   out * np.cos(np.pi * rolloff * x) / np.where(sing, 1, den))
    return out


def awgn(n, es_n0_db, es, rng):
    """Noise after the receive filter, at SPS samples a symbol."""
    n0 = es / 10 ** (es_n0_db / 10)
    w = (rng.standard_normal(n * SPS + 64) + 1j * rng.standard_normal(n * SPS + 64)) * np.sqrt(n0 / 2)
    taps = rrc_taps()
    # unit-energy taps at SPS keep the per-sample noise variance at n0 * SPS / SPS = n0
    return np.convolve(w, taps, mode="same")[:n * SPS] if n else np.zeros(0, complex)


def cw(n, amplitude, freq, phase=0.0):
    """Tone at freq cycles a sample."""
    return amplitude * np.exp(1j * (2 * np.pi * freq * np.arange(n) + phase))


def chirp(n, amplitude, period, span=0.8):
    """Sweep over span of the sample rate, once per period samples."""
    k = np.arange(n) % period
    f = -span / 2 + span * k / period
    return amplitude * np.exp(1j * 2 * np.pi * np.cumsum(f))


def quantize(x):
    lim = 2 ** (IN_BITS - 1) - 1
    i = np.clip(np.round(x.real), -lim - 1, lim).astype(int)
    q = np.clip(np.round(x.imag), -lim - 1, lim).astype(int)
    return i, q


class Carrier:
    """One carrier's sample stream for one superframe, counted from the tick."""

    def __init__(self, index, n_samples, rate_weight=1):
        self.index = index
        self.samples = np.zeros(n_samples, dtype=complex)
        self.weight = rate_weight
        self.bursts = []

    def add_burst(self, burst, start, scale, delay=0.0, freq=0.0, phase=0.0):
        """Place a burst so its first UW symbol peaks at sample start (plus the delay)."""
        wave = shape(burst.symbols, delay) * scale
        n = np.arange(len(wave))
        wave *= np.exp(1j * (2 * np.pi * freq * n + phase))
        first = start - SPAN // 2 * SPS
        lo = max(first, 0)
        hi = min(first + len(wave), len(self.samples))
        self.samples[lo:hi] += wave[lo - first:hi - first]
        self.bursts.append((start, burst))


def interleave(carriers, rng, load=0.9, lead=0):
    """Beat schedule: a random eligible carrier a cycle, same carrier at least 8 cycles apart.

    Returns a list of (carrier, sample index) or None for an idle cycle.
    """
    order = [c.index for c in carriers]
    pos = {c.index: 0 for c in carriers}
    last = {c.index: -MIN_SPACING for c in carriers}
    size = {c.index: len(c.samples) for c in carriers}
    weight = {c.index: c.weight for c in carriers}
    remaining = sum(1 for k in order if size[k] > 0)
    # The pick repeats the arithmetic of Generator.choice with p (cumulative sum, normalized,
    # one uniform draw, search from the right), so the draws and the schedule stay the same
    # while the sums are computed once for each set of candidates.
    cdfs = {}
    sched = []
    cycle = 0
    while remaining:
        cand = tuple(k for k in order if pos[k] < size[k] and cycle - last[k] >= MIN_SPACING)
        if cand and rng.random() < load:
            cdf = cdfs.get(cand)
            if cdf is None:
                w = np.array([weight[k] for k in cand], dtype=float)
                cdf = (w / w.sum()).cumsum()
                cdf /= cdf[-1]
                cdf = cdfs[cand] = cdf.tolist()
            k = cand[bisect.bisect_right(cdf, rng.random())]
            sched.append((k, pos[k]))
            pos[k] += 1
            last[k] = cycle
            if pos[k] == size[k]:
                remaining -= 1
        else:
            sched.append(None)
        cycle += 1
    return sched


def tdm_schedule(carriers, tdm):
    """Fixed beat pattern: carrier c takes the cycles t with t mod period = phase."""
    span = max(period for period, _ in tdm.values())
    owner = [None] * span
    for c in carriers:
        period, phase = tdm[c.index]
        for t in range(phase, span, period):
            assert owner[t] is None, "tdm phases collide"
            owner[t] = c.index
    pos = {c.index: 0 for c in carriers}
    size = {c.index: len(c.samples) for c in carriers}
    sched = []
    cycle = 0
    while any(pos[k] < size[k] for k in pos):
        k = owner[cycle % span]
        if k is not None and k in pos and pos[k] < size[k]:
            sched.append((k, pos[k]))
            pos[k] += 1
        else:
            sched.append(None)
        cycle += 1
    return sched


def write_case(out_dir, carriers, plan, tables, rng, pre_samples=64, noise_amp=8.0, extra=(), lead=None,
               tdm=None):
    """Beat file (tick, valid, carrier, tdata a line), plan and per-carrier sample files."""
    os.makedirs(out_dir, exist_ok=True)

    # samples before the tick fill the staging ring; lead holds a carrier's own samples for them
    pre = [Carrier(c.index, pre_samples, c.weight) for c in carriers]
    for p in pre:
        p.samples = (rng.standard_normal(pre_samples) + 1j * rng.standard_normal(pre_samples)) * noise_amp
        if lead and p.index in lead:
            p.samples[pre_samples - len(lead[p.index]):] = lead[p.index]
    with open(os.path.join(out_dir, "beats.hex"), "w") as f:
        for part, tick_after in ((pre, True), (carriers, False)):
            sched = tdm_schedule(part, tdm) if (tdm and not tick_after) else interleave(part, rng)
            iq = {c.index: quantize(c.samples) for c in part}
            for s in sched:
                if s is None:
                    f.write("0 0 00 00000000\n")
                else:
                    ci, n = s
                    i, q = iq[ci][0][n], iq[ci][1][n]
                    f.write("0 1 %02x %08x\n" % (ci, ((q & 0xFFF) << 16) | (i & 0xFFF)))
            if tick_after:
                # quiet cycles around the tick so no entry is in flight when it arrives
                for _ in range(16):
                    f.write("0 0 00 00000000\n")
                f.write("1 0 00 00000000\n")
                for _ in range(16):
                    f.write("0 0 00 00000000\n")

    for c in carriers:
        i, q = quantize(c.samples)
        with open(os.path.join(out_dir, "carrier%02d.hex" % c.index), "w") as f:
            for a, b in zip(i, q):
                f.write("%03x %03x\n" % (a & 0xFFF, b & 0xFFF))

    with open(os.path.join(out_dir, "plan.txt"), "w") as f:
        for line in list(tables) + list(extra):
            f.write(line + "\n")
        for p in plan:
            f.write("burst %d %d %d %d %d %d %d\n" % (p["carrier"], p["start"], p["length"], p["mod"],
                                                    p["code"], p["uw"], len(p["payload"])))
            f.write(" ".join("%02x" % b for b in p["payload"]) + "\n")
        f.write("end\n")


def build_case(name, out_dir, seed, spec):
    rng = np.random.default_rng(seed)
    fmt = BurstFormat()
    fmt.codes.update(spec.get("codes", {}))
    carriers = []
    plan = []
    extra_lines = []
    lead = spec.get("lead", 0)
    for cspec in spec["carriers"]:
        # lead samples ahead of the tick carry the head of a burst sent early
        car = Carrier(cspec["carrier"], cspec["samples"] + lead, cspec.get("weight", 1))
        extra_noise = []
        for b in cspec["bursts"]:
            burst = Burst(fmt, b["mod"], b["code"], b["uw"], rng, b.get("bad_crc", False))
            scale = b.get("amplitude", 400.0)
            # an empty slot is planned but never sent
            shift = SPS * b.get("shift", 0)
            if not b.get("empty", False):
                car.add_burst(burst, b["start"] + shift + lead, scale, b.get("delay", 0.0),
                              b.get("freq", 0.0), rng.uniform(0, 2 * np.pi))
            if "esn0" in b:
                extra_noise.append((b["start"] + shift + lead, burst.n_symbols, scale, b["esn0"]))
            plan.append({"carrier": car.index, "start": b["start"], "length": b.get("length", burst.n_symbols),
                         "mod": b["mod"], "code": b["code"], "uw": b["uw"], "sent": b["start"] + shift,
                         "payload": [] if b.get("empty", False) else burst.payload_bytes(),
                         "bad_crc": b.get("bad_crc", False),
                         "expect": b.get("expect"), "delay": b.get("delay", 0.0) + b.get("shift", 0)})
            if "shift" in b:
                extra_lines.append("shift %d %d" % (car.index, b["shift"]))
            if b.get("bad_crc", False):
                extra_lines.append("crcfail %d %d" % (car.index, b["start"]))
        es = np.mean(np.abs(car.samples) ** 2) if np.any(car.samples) else 1.0
        if "esn0" in cspec:
            es = cspec.get("amplitude", 400.0) ** 2
            car.samples += awgn(len(car.samples) // SPS + 1, cspec["esn0"], es, rng)[:len(car.samples)]
            # a burst with its own Es/N0 gets the missing noise over its own span
            for start, n_symbols, scale, esn0 in extra_noise:
                n0 = scale ** 2 / 10 ** (esn0 / 10) - es / 10 ** (cspec["esn0"] / 10)
                lo = max(start - SPAN // 2 * SPS, 0)
                hi = min(start + (n_symbols + SPAN // 2) * SPS, len(car.samples))
                if n0 > 0 and hi > lo:
                    car.samples[lo:hi] += awgn((hi - lo) // SPS + 1, 0.0, n0, rng)[:hi - lo]
        if "cw" in cspec:
            a, f = cspec["cw"]
            tone = cw(len(car.samples), a, f, rng.uniform(0, 2 * np.pi))
            tone[:cspec.get("cw_on", 0) + lead] = 0
            car.samples += tone
        if "chirp" in cspec:
            a, period = cspec["chirp"]
            car.samples += chirp(len(car.samples), a, period)
        carriers.append(car)
    plan.sort(key=lambda p: (p["carrier"], p["start"]))
    case_dir = os.path.join(out_dir, name)
    heads = {}
    if lead:
        for car in carriers:
            heads[car.index] = car.samples[:lead].copy()
            car.samples = car.samples[lead:]
    extra = extra_lines
    for cspec in spec["carriers"]:
        if "ccfg" in cspec:
            # enable, notch enables, contraction selects, mu_shift, agc_target, agc_init_gain
            en, ksel, mu, target, gain = cspec["ccfg"]
            word = 1 | (en << 1) | (ksel << 3) | (mu << 7) | (target << 11) | (gain << 19)
            extra.append("ccfg %d %x" % (cspec["carrier"], word))
        if "notch" in cspec:
            engaged, freq = cspec["notch"]
            extra.append("notch %d %d %d" % (cspec["carrier"], engaged, int(round(freq * 64)) % 64))
    write_case(case_dir, carriers, plan, fmt.table_lines(), rng, extra=extra, lead=heads, tdm=spec.get("tdm"))
    if any(p["expect"] for p in plan):
        write_expect(case_dir, plan)
    return case_dir, fmt, plan


def write_expect(case_dir, plan):
    """Per burst in plan order: notch engaged, bin, status mask, step, true offset in 2^-12 symbol, group.

    -1 leaves a field unchecked; the group names the figure a burst's timing offset counts in."""
    with open(os.path.join(case_dir, "expect.txt"), "w") as f:
        for p in plan:
            e = p["expect"] or {}
            f.write("%d %d %d %d %d %d\n" % (e.get("engaged", -1), e.get("bin", -1), e.get("status", 15),
                                             e.get("step", 0), int(round(p["delay"] * 4096)),
                                             e.get("group", -1)))


CASES = {
    # one qpsk (64,57)^2 burst on carrier 3, clean
    "qpsk_burst": (11, {"carriers": [
        {"carrier": 3, "samples": 6000, "esn0": 30.0,
         "bursts": [{"start": 200, "mod": 0, "code": 0, "uw": 0}]}]}),
    # four carriers at once, two bursts each
    "multi_carrier": (12, {"carriers": [
        {"carrier": c, "samples": 11000, "esn0": 30.0, "weight": 1,
         "bursts": [{"start": 100 + 40 * c, "mod": 0, "code": 0, "uw": c % 4},
                    {"start": 100 + 40 * c + 5100, "mod": 0, "code": 0, "uw": (c + 1) % 4}]}
        for c in (0, 7, 18, 31)]}),
    # a CW 30 dB above the burst on carrier 8 engages notch 1 near its frequency; carrier 9 is clean
    "notch_cw": (14, {"carriers": [
        {"carrier": 8, "samples": 9000, "esn0": 20.0, "amplitude": 40.0, "cw": (1265.0, 0.15),
         "ccfg": (1, 0, 7, 32, 117), "notch": (1, 0.15),
         "bursts": [{"start": 3000, "mod": 0, "code": 0, "uw": 0, "amplitude": 40.0}]},
        {"carrier": 9, "samples": 9000, "esn0": 20.0, "amplitude": 40.0,
         "ccfg": (1, 0, 7, 32, 117), "notch": (0, 0.0),
         "bursts": [{"start": 3000, "mod": 0, "code": 0, "uw": 1, "amplitude": 40.0}]}]}),
    # 8PSK and 16APSK, shortened and (32,26) codes, with timing and frequency offsets
    "mixed_modcod": (13, {"carriers": [
        {"carrier": 5, "samples": 9000, "esn0": 30.0,
         "bursts": [{"start": 300, "mod": 1, "code": 2, "uw": 1, "delay": 0.25, "freq": 0.0004},
                    {"start": 3500, "mod": 2, "code": 0, "uw": 2, "delay": -0.2, "freq": -0.0003},
                    {"start": 6300, "mod": 0, "code": 4, "uw": 3, "delay": 0.1, "freq": 0.0002}]},
        {"carrier": 12, "samples": 9000, "esn0": 30.0,
         "bursts": [{"start": 40, "mod": 2, "code": 7, "uw": 0, "delay": 0.4, "freq": 0.0},
                    {"start": 4000, "mod": 1, "code": 5, "uw": 1, "delay": 0.0, "freq": 0.0005}]}]}),
    # 16APSK after a long idle stretch: carrier 10 trained by a QPSK burst, carrier 21 on its initial gain
    "agc_after_gap": (15, {"carriers": [
        {"carrier": 10, "samples": 14500, "esn0": 15.0, "ccfg": (0, 0, 7, 32, 91),
         "bursts": [{"start": 200, "mod": 0, "code": 0, "uw": 0},
                    {"start": 11000, "mod": 2, "code": 0, "uw": 1}]},
        {"carrier": 21, "samples": 14500, "esn0": 15.0, "ccfg": (0, 0, 7, 32, 91),
         "bursts": [{"start": 11000, "mod": 2, "code": 0, "uw": 2}]}]}),
    # nineteen slots on each of four carriers, one in four left empty, three buffers' worth of pages
    "empty_slots": (16, {"carriers": [
        {"carrier": c, "samples": 91000, "esn0": 30.0,
         "bursts": [{"start": 100 + 37 * c + 4700 * k, "mod": 0, "code": 0, "uw": k % 4,
                     "empty": (k + i) % 4 == 1} for k in range(19)]}
        for i, c in enumerate((2, 14, 25, 30))]}),
    # 16APSK bursts on one carrier alternating 6 dB, each at 15 dB Es/N0, agc_target 32
    "agc_alternate": (18, {"carriers": [
        {"carrier": 6, "samples": 16200, "esn0": 15.0, "amplitude": 200.0, "ccfg": (0, 0, 7, 32, 91),
         "bursts": [{"start": 200 + 2600 * k, "mod": 2, "code": 0, "uw": k % 4, "esn0": 15.0,
                     "amplitude": 200.0 if k % 2 == 0 else 400.0} for k in range(6)]}]}),
    # decision-directed loop at its reset values, QPSK, 8PSK and 16APSK with frequency offsets
    "dd_loop_reset": (19, {"carriers": [
        {"carrier": 2, "samples": 10000, "esn0": 14.0,
         "bursts": [{"start": 200, "mod": 0, "code": 0, "uw": 0, "freq": 0.0004},
                    {"start": 5000, "mod": 0, "code": 0, "uw": 1, "freq": -0.0005}]},
        {"carrier": 13, "samples": 10000, "esn0": 14.0,
         "bursts": [{"start": 200, "mod": 1, "code": 0, "uw": 2, "freq": -0.0003},
                    {"start": 5000, "mod": 1, "code": 0, "uw": 3, "freq": 0.0005}]},
        {"carrier": 24, "samples": 10000, "esn0": 17.0,
         "bursts": [{"start": 200, "mod": 2, "code": 0, "uw": 1, "freq": 0.0002},
                    {"start": 5000, "mod": 2, "code": 0, "uw": 0, "freq": -0.0004}]}]}),
    # carrier 3 at the full rate of one sample every eight cycles beside two slower carriers
    "pipeline_upset": (20, {"carriers": [
        {"carrier": 3, "samples": 9600, "esn0": 30.0, "weight": 16,
         "bursts": [{"start": 200, "mod": 0, "code": 0, "uw": 0},
                    {"start": 4900, "mod": 1, "code": 0, "uw": 1}]},
        {"carrier": 17, "samples": 3000, "esn0": 30.0,
         "bursts": [{"start": 300, "mod": 0, "code": 1, "uw": 2}]},
        {"carrier": 28, "samples": 3000, "esn0": 30.0,
         "bursts": [{"start": 500, "mod": 0, "code": 1, "uw": 3}]}]}),
    # a burst sent with a wrong CRC between good bursts on two carriers
    "crc_rewind": (18, {"carriers": [
        {"carrier": c, "samples": 5600, "esn0": 30.0,
         "bursts": [{"start": first + 1300 * k, "mod": 0, "code": 1 if k % 2 == 0 else 4, "uw": k % 4,
                     "bad_crc": k == bad} for k in range(4)]}
        for c, first, bad in ((6, 200, 1), (13, 300, 2))]}),
    # a 16APSK and a QPSK burst whose captures straddle a switch to other loop and decoder settings
    "settings_switch": (19, {"carriers": [
        {"carrier": 9, "samples": 6000, "esn0": 30.0,
         "bursts": [{"start": 200, "mod": 0, "code": 0, "uw": 0}]},
        {"carrier": 24, "samples": 6000, "esn0": 30.0,
         "bursts": [{"start": 400, "mod": 2, "code": 0, "uw": 1}]}]}),
    # the same pair with the QPSK burst at 300, no switch
    "qpsk_beside_16apsk": (19, {"carriers": [
        {"carrier": 9, "samples": 6000, "esn0": 30.0,
         "bursts": [{"start": 300, "mod": 0, "code": 0, "uw": 0}]},
        {"carrier": 24, "samples": 6000, "esn0": 30.0,
         "bursts": [{"start": 400, "mod": 2, "code": 0, "uw": 1}]}]}),
    # short codes in every modulation, all in flight when the code table is switched
    "code_switch": (30, {"carriers": [
        {"carrier": c, "samples": 5600, "esn0": 30.0,
         "bursts": [{"start": first, "mod": m0, "code": k0, "uw": c % 4},
                    {"start": first + 2400, "mod": m1, "code": k1, "uw": (c + 1) % 4}]}
        for c, first, m0, k0, m1, k1 in ((3, 200, 0, 1, 1, 4), (12, 300, 2, 6, 0, 4),
                                         (21, 250, 1, 1, 2, 4), (30, 350, 0, 6, 1, 1))]}),
    # staggered bursts, one a carrier, all open when a switch falls between their detection requests
    "uw_switch": (31, {"carriers": [
        {"carrier": c, "samples": 2400, "esn0": 30.0,
         "bursts": [{"start": 200 + 40 * k, "mod": 0, "code": 4, "uw": k}]}
        for k, c in enumerate((5, 14, 23, 28))]}),
    # bursts planned at start 0 and 8, sent up to 8 symbols early or late
    "early_late_start": (17, {"lead": 48, "carriers": [
        {"carrier": c, "samples": 5200, "esn0": 30.0,
         "bursts": [{"start": start, "mod": 0, "code": 0, "uw": c % 4, "shift": shift}]}
        for c, start, shift in ((1, 0, -8), (4, 0, 8), (11, 8, -8), (16, 8, 8), (22, 0, -4),
                                (27, 8, 4))]}),
}


# notch settings of the interferer cases: notch 1 on, widest contraction, mu_shift 7, agc target 32, gain 117
NOTCH_CCFG = (1, 0, 7, 32, 117)
QPSK_SHORT = 530


def throughput_spec():
    """200 16APSK (64,57)^2 bursts on 32 carriers at 240 Msym/s, a beat every cycle.

    Six carriers at 30 Msym/s, two at 7.5 and 24 at 1.875; the first burst of every carrier starts
    in the same cycle."""
    tdm = {c: (8, c) for c in range(6)}
    tdm[6] = (32, 6)
    tdm[7] = (32, 14)
    slow_phases = [r for r in range(128) if r % 8 == 7 or r % 32 in (22, 30)]
    for c, r in zip(range(8, 32), slow_phases):
        tdm[c] = (128, r)
    together = 16000
    slot = 2 * 1152 + 64
    cycles = (together // 8 + 28 * slot + 400) * 8
    carriers = []
    for c in range(32):
        period = tdm[c][0]
        n = {8: 28 if c < 2 else 27, 32: 6, 128: 1}[period]
        carriers.append({"carrier": c, "samples": cycles // period, "esn0": 30.0,
                         "bursts": [{"start": together // period + k * slot, "mod": 2, "code": 0,
                                     "uw": (c + k) % 4, "expect": {"status": 0b0001}}
                                    for k in range(n)]})
    return {"tdm": tdm, "carriers": carriers}


def bias_spec(freqs, seed, ksel=0, code=4, n_bursts=8, stagger=False, slot=None):
    """CW 30 dB above the burst at each frequency on 13 carriers, QPSK bursts at 10 dB Es/N0.

    Code 4 gives bursts of 530 symbols, code 0 of 2,240 (the longest QPSK burst of the code table). With
    stagger the odd carriers send after the even ones, so that at most 13 captures are open at once. A slot
    plans each burst in an entry of that many symbols instead of its own length."""
    rng = np.random.default_rng(seed)
    long_code, rows, cols = BurstFormat().codes[code]
    n_symbols = n_symbols_for(0, (CODE_LONG if long_code else CODE_SHORT).N, rows, cols)[0]
    length = 2 * (slot or n_symbols)
    spacing = length + 100
    carriers = []
    for g, f in enumerate(freqs):
        for j in range(13):
            c = 13 * g + j
            later = spacing * n_bursts * (c % 2) if stagger else 0
            carriers.append({"carrier": c, "samples": 2600 + spacing * n_bursts * (2 if stagger else 1) + 520,
                             "esn0": 10.0, "amplitude": 40.0, "cw": (1265.0, f), "ccfg": (1, ksel) + NOTCH_CCFG[2:],
                             "bursts": [{"start": 2600 + later + spacing * k, "mod": 0, "code": code,
                                         "uw": (c + k) % 4,
                                         "amplitude": 40.0, "delay": float(rng.uniform(-0.5, 0.5)),
                                         "length": slot or n_symbols,
                                         "expect": {"engaged": 1, "bin": int(round(f * 64)) % 64,
                                                    "status": 0b0011, "step": -1, "group": g}}
                                        for k in range(n_bursts)]})
    return {"carriers": carriers}


def notch_burst(start, expect, uw=0):
    return {"start": start, "mod": 0, "code": 4, "uw": uw, "amplitude": 40.0, "expect": expect}


CASES.update({
    "throughput": (21, throughput_spec()),
    "timing_bias_a": (22, bias_spec((0.0, 0.1), 22)),
    "timing_bias_b": (23, bias_spec((-0.17, 0.24), 23)),
    "timing_bias_c": (24, bias_spec((-0.31, 0.4), 24)),
    # a CW 30 dB above the burst at carrier centre
    "notch_center": (25, {"carriers": [
        {"carrier": c, "samples": 7000, "esn0": 20.0, "amplitude": 40.0, "cw": (1265.0, 0.0),
         "ccfg": NOTCH_CCFG,
         "bursts": [notch_burst(2600 + 1200 * k, {"engaged": 1, "bin": 0, "status": 0b0001, "step": -1}, k)
                    for k in range(3)]}
        for c in (4, 20)]}),
    # clean carriers with the notch enabled, eight at 30 dB and eight at 8 dB Es/N0
    "notch_clean": (26, {"carriers": [
        {"carrier": c, "samples": 9000, "esn0": 30.0 if c < 8 else 8.0, "amplitude": 40.0,
         "ccfg": NOTCH_CCFG,
         "bursts": [notch_burst(400 + 1200 * k, {"engaged": 0, "status": 0b0001 if c < 8 else 0b0011},
                                (c + k) % 4) for k in range(7)]}
        for c in range(16)]}),
    # a chirp 10 dB above the burst, sweeping 80 % of the band once per 1,000 samples, through the
    # carrier centre in the middle of every unique word; mu_shift 3 so the notch can follow it
    "notch_chirp": (27, {"carriers": [
        {"carrier": c, "samples": 7000, "esn0": 20.0, "amplitude": 40.0, "chirp": (126.0, 1000),
         "ccfg": (1, 0, 3, 32, 117),
         "bursts": [notch_burst(2436 + 2000 * k, {"engaged": 1, "status": 0b0001, "step": -1}, k)
                    for k in range(2)]}
        for c in (9, 26)]}),
    # a CW 30 dB above the burst at 40 % of the sample rate either side of the centre
    "notch_cw_edge": (28, {"carriers": [
        {"carrier": c, "samples": 6000, "esn0": 20.0, "amplitude": 40.0, "cw": (1265.0, f),
         "ccfg": NOTCH_CCFG,
         "bursts": [notch_burst(2600 + 1200 * k,
                                {"engaged": 1, "bin": int(round(f * 64)) % 64, "status": 0b0001, "step": -1}, k)
                    for k in range(2)]}
        for c, f in ((2, 0.4), (17, -0.4))]}),
    # a CW switched on in the middle of the fourth of eight back-to-back captures
    "notch_cw_switch": (29, {"carriers": [
        {"carrier": 13, "samples": 9400, "esn0": 20.0, "amplitude": 40.0, "cw": (1265.0, 0.15),
         "cw_on": 200 + 3 * 1100 + 500, "ccfg": NOTCH_CCFG,
         "bursts": [notch_burst(200 + 1100 * k,
                                {"engaged": 0, "status": 0b0001} if k < 3 else
                                {"engaged": 0, "status": 0b0011, "step": -1} if k == 3 else
                                {"status": 0b0011, "step": -1} if k < 6 else
                                {"engaged": 1, "bin": int(round(0.15 * 64)), "status": 0b0001, "step": -1},
                                k % 4) for k in range(8)]}]}),
})


def esn0_spec(seed):
    """Five bursts a carrier at one Es/N0 each, every burst a random fraction of a symbol late or early.

    The group is 100 x configuration + Es/N0 in dB, the configurations being QPSK and 8PSK with one pilot block
    and 16APSK with one and with none."""
    rng = np.random.default_rng(seed)
    carriers = []
    for config, (mod, code) in enumerate(ESN0_CONFIGS):
        for j, level in enumerate(ESN0_LEVELS):
            c = len(ESN0_LEVELS) * config + j
            carriers.append({"carrier": c, "samples": 7600, "esn0": float(level), "amplitude": 40.0,
                             "ccfg": ESN0_CCFG,
                             "bursts": [{"start": 400 + 1200 * k, "mod": mod, "code": code, "uw": (c + k) % 4,
                                         "amplitude": 40.0, "delay": float(rng.uniform(-0.5, 0.5)),
                                         "expect": {"status": 0b0111, "group": 100 * config + level}}
                                        for k in range(5)]})
    return {"carriers": carriers}


# the notch_chirp case with the chirp 15 dB below the burst, the strongest at which the floating-point chain
# (make chirp-float) decoded every burst
CASES["notch_chirp_weak"] = (33, {"carriers": [
    {"carrier": c, "samples": 7000, "esn0": 20.0, "amplitude": 40.0, "chirp": (7.0, 1000),
     "ccfg": (1, 0, 3, 32, 117),
     "bursts": [notch_burst(2436 + 2000 * k, {"status": 0b0001, "step": -1}, k) for k in range(2)]}
    for c in (9, 26)]})

# bursts 8 symbols early or late, so the UW peak lies at the first or the last of the 33 offsets or next to
# it, under a notch whose peak delay and bias move the start towards that end; shifts are per carrier
CASES["uw_edge_offsets"] = (35, {"carriers": [
    {"carrier": c, "samples": 5440, "esn0": 20.0, "amplitude": 40.0, "cw": (1265.0, f), "ccfg": NOTCH_CCFG,
     "bursts": [{"start": 2600 + 1160 * k, "mod": 0, "code": 4, "uw": (c + k) % 4, "amplitude": 40.0,
                 "shift": shift, "delay": delay,
                 "expect": {"engaged": 1, "bin": int(round(f * 64)) % 64, "status": 0b0001, "step": -1}}
                for k, delay in enumerate(delays)]}
    for c, f, shift, delays in ((6, 0.24, -8, (-0.2, 0.2)), (19, -0.24, -8, (0.2, -0.2)),
                                (9, 0.0, 8, (0.2, -0.2)), (24, 0.0, 8, (-0.2, 0.2)))]})

# the timing loop with a second pair of shifts in the averaging window: notches at the band edge, off centre and
# none, bursts of 289 to 608 symbols, so windows of 128 and 256 symbols
CASES["timing_loop2"] = (36, {"carriers": [
    {"carrier": c, "samples": 5200, "esn0": 20.0, "amplitude": 40.0, "ccfg": (1, ksel) + NOTCH_CCFG[2:],
     **({"cw": (1265.0, f)} if f is not None else {}),
     "bursts": [{"start": 2600 + 1300 * k, "mod": mod, "code": code, "uw": (c + k) % 4, "amplitude": 40.0,
                 "delay": delay, "expect": {"status": 0b0011, "step": -1}}
                for k, (mod, code, delay) in enumerate(bursts)]}
    for c, f, ksel, bursts in ((5, 0.24, 0, ((0, 4, 0.3), (0, 4, -0.35))),
                               (12, -0.1, 1, ((2, 4, -0.2), (1, 4, 0.4))),
                               (20, None, 0, ((0, 1, 0.15), (0, 4, -0.45))),
                               (27, -0.26, 0, ((0, 6, -0.1), (0, 4, 0.2))))]})

ESN0_CONFIGS = ((0, 4), (1, 4), (2, 1), (2, 4))
# notches off, agc target 32; the first capture of a carrier opens with agc_init_gain, and 117 (not the
# default 90, which suits rms 400) puts these rms 40 bursts at the target
ESN0_CCFG = (0, 0, 7, 32, 117)
ESN0_LEVELS = (0, 5, 10, 15, 20, 25, 30)
CASES["esn0_accuracy"] = (32, esn0_spec(32))

# 32 carriers in a fixed beat order, one beat every cycle, each capture opened on the same sample,
# so that the capture page requests come on 32 consecutive cycles
CASES["aligned_captures"] = (34, {"tdm": {c: (32, c) for c in range(32)}, "carriers": [
    {"carrier": c, "samples": 3000, "esn0": 30.0,
     "bursts": [{"start": 200 + 1300 * k, "mod": 0, "code": 4, "uw": (c + k) % 4, "expect": {"status": 0b0001}}
                for k in range(2)]}
    for c in range(32)]})



def records_spec(seed):
    """32 carriers in a fixed beat order, ten superframes of 400 samples, one 16APSK burst of code 5 a
    carrier and superframe; even superframes take the unique words of plan A and odd ones those of plan B."""
    uws = np.random.default_rng(seed).integers(0, 4, (2, 32))
    return {"tdm": {c: (32, c) for c in range(32)}, "codes": {5: (0, 23, 15)}, "carriers": [
        {"carrier": c, "samples": 4000, "esn0": 30.0,
         "bursts": [{"start": 16 + c % 8 + 400 * k, "mod": 2, "code": 5, "uw": int(uws[k % 2][c])}
                    for k in range(10)]}
        for c in range(32)]}


CASES["overload_records"] = (37, records_spec(37))

POINT_PREFIX = "timing_point_"


def point_case(name):
    """Case of a timing sweep point: timing_point_m240_p240 for notches at -0.24 and +0.24 cycle per sample.

    Fields before the frequencies: k1 to k3 set the contraction ksel (0 without), long gives bursts of 2,240
    symbols instead of 530 and max the same bursts in plan entries of 2,560 symbols, the longest a plan entry
    may be, and b1 to b7 the bursts a carrier instead of 8, sent by the odd carriers after the even ones so
    that 2,240-symbol captures fit the buffer (timing_point_k2_long_b2_m250_p250)."""
    fields = name[len(POINT_PREFIX):].split("_")
    if not name.startswith(POINT_PREFIX):
        raise KeyError(name)
    ksel, code, slot = 0, 4, None
    if fields and len(fields[0]) == 2 and fields[0][0] == "k" and fields[0][1] in "123":
        ksel = int(fields.pop(0)[1])
    if fields and fields[0] in ("long", "max"):
        code = 0
        slot = 2560 if fields.pop(0) == "max" else None
    n_bursts = 8
    if fields and len(fields[0]) == 2 and fields[0][0] == "b" and fields[0][1] in "1234567":
        n_bursts = int(fields.pop(0)[1])
    if not 1 <= len(fields) <= 2:
        raise KeyError(name)
    freqs = []
    for field in fields:
        if len(field) != 4 or field[0] not in "mp" or not field[1:].isdigit():
            raise KeyError(name)
        freqs.append((-1 if field[0] == "m" else 1) * int(field[1:]) / 1000)
    seed = zlib.crc32(name.encode()) & 0xffff
    return seed, bias_spec(tuple(freqs), seed, ksel, code, n_bursts, stagger=n_bursts < 8, slot=slot)


def case(name):
    return CASES[name] if name in CASES else point_case(name)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", default="build/top/cases")
    ap.add_argument("cases", nargs="*")
    args = ap.parse_args()
    failed = False
    names = [name for name in args.cases or sorted(CASES) if not copy_cached(name, args.out)]
    if names:
        check_against_galois(np.random.default_rng(0))
    for name in names:
        seed, spec = case(name)
        case_dir, fmt, plan = build_case(name, args.out, seed, spec)
        # bursts under an interferer need the notch, which the ideal receiver does not have, and
        # bursts at low Es/N0 need the decoder
        dirty = {c["carrier"] for c in spec["carriers"]
                 if "cw" in c or "chirp" in c or c.get("esn0", 30.0) < 15.0}
        # the ideal receiver samples on the symbol, so bursts sent off it are left to the block
        dirty |= {c["carrier"] for c in spec["carriers"] if any(abs(b.get("delay", 0.0)) > 0.05 for b in c["bursts"])}
        # the written samples must decode with an ideal receiver, or the case is wrong
        checks = demod_check(case_dir, fmt, plan, skip=dirty)
        # a burst sent with a wrong CRC must fail the ideal receiver's check
        if any(p.get("bad_crc") and c is True for p, c in zip(plan, checks)):
            print("a wrong CRC passes the ideal receiver on", case_dir)
            failed = True
        checks = [None if p.get("bad_crc") else c for p, c in zip(plan, checks)]
        if any(c is False for c in checks):
            print("ideal receiver fails on", case_dir, checks)
            failed = True
        print("wrote", case_dir)
        if not failed:
            store_cached(name, case_dir)
    if failed:
        raise SystemExit(1)


def store_cached(name, case_dir):
    folder = cache_folder(name)
    if folder is None or os.path.isdir(folder):
        return
    os.makedirs(os.path.dirname(folder), exist_ok=True)
    staging = tempfile.mkdtemp(dir=os.path.dirname(folder))
    shutil.copytree(case_dir, staging, dirs_exist_ok=True)
    try:
        os.rename(staging, folder)
    except OSError:
        # another test stored the same case first
        shutil.rmtree(staging, ignore_errors=True)



def demod_check(case_dir, fmt, plan, skip=()):
    """Ideal receiver on the written samples: UW phase, hard decisions, deinterleave, CRC.

    Bursts of the carriers in skip are not received and give None."""
    from burst import CODE_LONG, CODE_SHORT, crc32_bits, interleaver_order, uw_symbols, MOD_BITS
    results = []
    for p in plan:
        if p["carrier"] in skip:
            results.append(None)
            continue
        path = os.path.join(case_dir, "carrier%02d.hex" % p["carrier"])
        iq = np.loadtxt(path, converters={0: lambda s: int(s, 16), 1: lambda s: int(s, 16)}, dtype=int)
        iq = np.where(iq >= 2048, iq - 4096, iq)
        x = iq[:, 0] + 1j * iq[:, 1]
        if not p["payload"] or p["sent"] < 0:
            results.append(None)
            continue
        sym = x[p["sent"]::SPS][:p["length"]]
        uw = uw_symbols(fmt.uws[p["uw"]])
        # phase at the unique word and every pilot block, interpolated linearly between them
        centres = [31.5]
        phases = [np.angle(np.sum(sym[:64] * np.conj(uw)))]
        k = 0
        while 320 + 272 * k + 16 <= len(sym):
            blk = sym[320 + 272 * k:336 + 272 * k]
            centres.append(327.5 + 272 * k)
            phases.append(np.angle(np.sum(blk * np.conj(uw[:16]))))
            k += 1
        phases = np.unwrap(np.array(phases))
        n = np.arange(len(sym))
        if len(centres) > 1:
            ph = np.interp(n, centres, phases)
            slope = (phases[-1] - phases[-2]) / (centres[-1] - centres[-2])
            ph = np.where(n > centres[-1], phases[-1] + slope * (n - centres[-1]), ph)
        else:
            slope = np.angle(np.sum(sym[32:64] * np.conj(uw[32:])) *
                             np.conj(np.sum(sym[:32] * np.conj(uw[:32])))) / 32
            ph = phases[0] + slope * (n - centres[0])
        sym = sym * np.exp(-1j * ph)
        data = []
        for n in range(64, len(sym)):
            k = (n - 64) % 272
            if k < 256:
                data.append(sym[n])
        data = np.array(data)
        long_code, sr, sc = fmt.codes[p["code"]]
        comp = CODE_LONG if long_code else CODE_SHORT
        if p["mod"] != 0:
            results.append(None)
            continue
        bits = np.stack([(data.real < 0), (data.imag < 0)], axis=-1).astype(np.uint8).reshape(-1)
        order = interleaver_order(comp.N, sr, sc)
        m = np.zeros((comp.N, comp.N), dtype=np.uint8)
        for b, (R, C) in zip(bits, order):
            m[R, C] = b
        info = m[sr:comp.K, sc:comp.K].reshape(-1)
        ok = np.array_equal(crc32_bits(info[:-32]), info[-32:])
        results.append(ok)
    return results


if __name__ == "__main__":
    main()
