#!/usr/bin/env python3
"""The coefficient store against the rounding of the rate term stated in the adaptation chapter."""
import sys
from pathlib import Path

import numpy as np

WORDS = 256
ALIGN = 6
V_FRAC = 4
LIMIT = 1 << 23
V_LIMIT = LIMIT << V_FRAC
SLOW_NU = 15


def signed(value, width):
    return value - (1 << width) if value >= 1 << (width - 1) else value


def rounded(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift else value


def saturate(value, limit):
    return max(-limit, min(limit - 1, value))


def main():
    out = Path(sys.argv[1])
    grads = np.load(out / "grad.npy")
    ctl = np.load(out / "ctl.npy")
    rows = [l.split() for l in (out / "state.txt").read_text().split("\n") if l]
    states = np.array([[signed(int(a, 16), 24), signed(int(b, 16), 24 + V_FRAC)] for a, b in rows])
    states = states.reshape(-1, WORDS, 2)
    if len(states) != len(ctl) + 1:
        print(f"FAIL {len(states)} states for {len(ctl)} clocks")
        return 1

    # the step fields are registered, so an update uses those of the clock before
    w = [int(v) for v in states[0, :, 0]]
    v = [int(x) for x in states[0, :, 1]]
    mu_shift, nu_shift, rate_on = 24 - ALIGN, 24 - ALIGN, False
    mismatches = 0
    slow_start = None
    slow_clocks = 0
    for c, bits in enumerate(ctl):
        valid, mu, nu = int(bits) & 1, int(bits) >> 1 & 31, int(bits) >> 6 & 31
        for i in range(WORDS):
            g = int(grads[c][i])
            old_v = v[i] if rate_on else 0
            if valid:
                w[i] = saturate(w[i] + rounded(g, mu_shift) + rounded(old_v, V_FRAC), LIMIT)
                v[i] = saturate(old_v + rounded(g << V_FRAC, nu_shift), V_LIMIT) if rate_on else 0
            elif not rate_on:
                v[i] = 0
        if valid and rate_on and nu_shift == SLOW_NU - ALIGN:
            if slow_start is None:
                slow_start = c
            slow_clocks += 1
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

    # at NU 15 every update adds less than one w lsb to V, and V must still carry the exact sum of
    # the rates to within half its own lsb per update
    resolution_ok = slow_start is not None
    if resolution_ok:
        end = slow_start + slow_clocks
        exact = grads[slow_start:end].sum(axis=0) / 2.0 ** (SLOW_NU - ALIGN)
        held = states[end, :, 1] / 2.0 ** V_FRAC
        error = np.abs(held - exact).max()
        bound = slow_clocks / 2.0 ** (V_FRAC + 1)
        print(f"rate at NU {SLOW_NU} over {slow_clocks} updates: exact up to {np.abs(exact).max():.1f} w lsb, "
              f"largest error of V {error:.2f} w lsb, bound {bound:.2f}")
        resolution_ok = error <= bound
    else:
        print(f"no updates at NU {SLOW_NU}")

    ok = mismatches == 0 and resolution_ok
    print("PASS" if ok else "FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
