#!/usr/bin/env python3
"""Burst cases of the settings tests, written with the terminal model of dv/py."""

import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))

import terminal  # noqa: E402
from burst import BurstFormat  # noqa: E402


class SettingsFormat(BurstFormat):
    """The terminal's tables with code 7 the (32,26) code shortened by 16 columns (512 coded bits)."""

    def __init__(self):
        super().__init__()
        self.codes[7] = (0, 0, 16)


# capture of a plan entry: 16 samples ahead of its start and 2 x length + 16 from it
def capture_end(start, n_symbols):
    return start + 2 * n_symbols + 16


CASES = {
    # two QPSK bursts of code 7 (336 symbols) on carrier 5 at the same level, a sample every 8 cycles,
    # the second 100 samples after the first capture ends
    "loop_reset_agc": (41, {"tdm": {5: (8, 0)}, "carriers": [
        {"carrier": 5, "samples": 1600, "esn0": 25.0,
         "bursts": [{"start": 40, "mod": 0, "code": 7, "uw": 0},
                    {"start": capture_end(40, 336) + 100, "mod": 0, "code": 7, "uw": 1}]}]}),
    # one QPSK burst of code 1 (608 symbols) with uw 2 on carrier 6, a sample every 8 cycles, whose capture
    # runs to sample 1,262 and so straddles a tick 8,000 cycles after the first
    "uw_switch_inflight": (42, {"tdm": {6: (8, 0)}, "carriers": [
        {"carrier": 6, "samples": 1400, "esn0": 25.0,
         "bursts": [{"start": 30, "mod": 0, "code": 1, "uw": 2}]}]}),
    # uw 0 to 3 on four carriers, a sample of each every 8 cycles: a QPSK burst of code 1 (608 symbols) at
    # sample 40 of the first superframe, and the same again 6,000 samples later, at sample 40 of the third
    "uw_place_free": (43, {"tdm": {c: (8, 2 * k) for k, c in enumerate((3, 10, 17, 24))}, "carriers": [
        {"carrier": c, "samples": 7500, "esn0": 25.0,
         "bursts": [{"start": 40, "mod": 0, "code": 1, "uw": k},
                    {"start": 6040, "mod": 0, "code": 1, "uw": k}]}
        for k, c in enumerate((3, 10, 17, 24))]}),
}


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--out", default="build/top/cases")
    ap.add_argument("cases", nargs="+")
    args = ap.parse_args()
    terminal.BurstFormat = SettingsFormat
    failed = False
    for name in args.cases:
        seed, spec = CASES[name]
        case_dir, fmt, plan = terminal.build_case(name, args.out, seed, spec)
        checks = terminal.demod_check(case_dir, fmt, plan)
        if any(c is False for c in checks):
            print("ideal receiver fails on", case_dir, checks)
            failed = True
        print("wrote", case_dir)
    if failed:
        raise SystemExit(1)


if __name__ == "__main__":
    main()
