#!/usr/bin/env python3
"""The coefficient store against the rounding of the rate term stated in the adaptation chapter."""
import sys
from pathlib import Path

import numpy as np

WORDS = 256
ALIGN = 6
LIMIT = 1 << 23


def signed(value):
    return value - (1 << 24) if value >= 1 << 23 else value


def rounded(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift else value


def saturate(value):
    return max(-LIMIT, min(LIMIT - 1, value))


def main():
    out = Path(sys.argv[1])
    grads = np.load(out / "grad.npy")
    ctl = np.load(out / "ctl.npy")
    rows = [l.split() for l in (out / "state.txt").read_text().split("\n") if l]
    states = np.array([[signed(int(a, 16)), signed(int(b, 16))] for a, b in rows]).reshape(-1, WORDS, 2)
    if len(states) != len(ctl) + 1:
        print(f"FAIL {len(states)} states for {len(ctl)} clocks")
        return 1

    # the step fields are registered, so an update uses those of the clock before
    w = [int(v) for v in states[0, :, 0]]
    v = [int(x) for x in states[0, :, 1]]
    mu_shift, nu_shift, rate_on = 24 - ALIGN, 24 - ALIGN, False
    mismatches = 0
    for c, bits in enumerate(ctl):
        valid, mu, nu = int(bits) & 1, int(bits) >> 1 & 31, int(bits) >> 6 & 31
        for i in range(WORDS):
            g = int(grads[c][i])
            if not rate_on:
                old_v = 0
            else:
                old_v = v[i]
            if valid:
                w[i] = saturate(w[i] + rounded(g, mu_shift) + old_v)
                v[i] = saturate(old_v + rounded(g, nu_shift)) if rate_on else 0
            elif not rate_on:
                v[i] = 0
        mu_shift, nu_shift, rate_on = max(mu - ALIGN, 0), max(nu - ALIGN, 0), nu != 0
        got = states[c + 1]
        bad = [i for i in range(WORDS) if got[i, 0] != w[i] or got[i, 1] != v[i]]
        if bad and mismatches < 8:
            i = bad[0]
            print(f"clock {c}: word {i} W {got[i, 0]} V {got[i, 1]}, expected W {w[i]} V {v[i]}")
        mismatches += len(bad)
        for i in bad:
            w[i], v[i] = int(got[i, 0]), int(got[i, 1])
    print(f"{len(ctl)} clocks, {mismatches} word mismatches")
    print("PASS" if mismatches == 0 else "FAIL")
    return 0 if mismatches == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
