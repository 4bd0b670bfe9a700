#!/usr/bin/env python3
import os
import sys

import numpy as np

S = int(os.environ.get("KB_SYMS", "32"))
N = 4 * S
CD_BETA = 162411
CD_PHASE_W = 40
PSNM_W = 18
COEF_FRAC = 14
CD_MAX_PSNM = 12000 if S == 32 else 5000
LONG = 3 * N


def bank(psnm, neg):
    d = -psnm if neg else psnm
    ks = np.array([k if k < N // 2 else k - N for k in range(N)], dtype=object)
    phase = [(d * CD_BETA * int(k) * int(k)) % 2 ** CD_PHASE_W for k in ks]
    turns = np.array([float(p) / 2 ** CD_PHASE_W for p in phase])
    return np.exp(-2j * np.pi * turns) * 2 ** COEF_FRAC


def steps():
    rng = np.random.default_rng(7)
    out = []
    # directed values, both signs, then the sign trial on the same value
    for psnm in (0, CD_MAX_PSNM, -CD_MAX_PSNM, 1, -1, 2 ** (PSNM_W - 1) - 1, -2 ** (PSNM_W - 1), 777):
        out.append((psnm, 0, LONG, 0))
    out.append((CD_MAX_PSNM, 1, LONG, 0))
    out.append((CD_MAX_PSNM, 0, LONG, 0))
    # changes while a generation is running, including one right before the swap would fall
    for hold in (1, 2, 5, N // 2, N - 1, N + 3, N + 20):
        out.append((int(rng.integers(-CD_MAX_PSNM, CD_MAX_PSNM)), int(rng.integers(0, 2)), hold, 0))
    out.append((4321, 0, LONG, 0))
    # reset during a generation and during idle
    out.append((-9000, 0, N // 3, 0))
    out.append((-9000, 0, LONG, 1))
    out.append((3000, 1, LONG, 1))
    for _ in range(6):
        out.append((int(rng.integers(-2 ** (PSNM_W - 1), 2 ** (PSNM_W - 1))), int(rng.integers(0, 2)),
                    int(rng.choice([LONG, int(rng.integers(1, N + 40))])), 0))
    out.append((CD_MAX_PSNM // 2, 1, LONG, 0))
    return out


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "steps.txt"), "w") as f, open(os.path.join(out, "banks.txt"), "w") as g:
        for psnm, neg, hold, reset in steps():
            f.write("%d %d %d %d\n" % (psnm & (2 ** PSNM_W - 1), neg, hold, reset))
            for h in bank(psnm, neg):
                g.write("%.4f %.4f\n" % (h.real, h.imag))


if __name__ == "__main__":
    main()
