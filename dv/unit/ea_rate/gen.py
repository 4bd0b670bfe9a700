#!/usr/bin/env python3
"""Gradient blocks and step fields for the rate-term test of the coefficient store."""
import sys
from pathlib import Path

import numpy as np

WORDS = 256
GRAD_W = 24
SEED = 5

# (clocks, MU, NU, gradient kind); a field change is followed by one idle clock before it applies
PLAN = [
    (200, 7, 17, "mixed"),
    (60, 7, 13, "mixed"),
    (20, 7, 0, "mixed"),
    (40, 9, 17, "ties"),
    (20, 24, 24, "mixed"),
    (30, 7, 7, "full"),
    (30, 7, 7, "-full"),
    (1, 24, 0, "slow"),
    (120, 24, 15, "slow"),
]


def block(rng, kind, slow):
    if kind == "slow":
        return slow
    if kind == "full":
        return np.full(WORDS, (1 << (GRAD_W - 1)) - 1)
    if kind == "-full":
        return np.full(WORDS, -(1 << (GRAD_W - 1)))
    normal = np.round(rng.normal(0, 1 << 14, WORDS)).astype(np.int64)
    # gradients whose dropped bits are exactly one half at the shifts of the plan
    shift = rng.choice([1, 3, 7, 11, 18], WORDS)
    span = np.minimum(64, np.int64(1) << (GRAD_W - 2 - shift))
    ties = np.floor(rng.uniform(-1, 1, WORDS) * span).astype(np.int64) * (np.int64(1) << shift) + \
        (np.int64(1) << (shift - 1))
    if kind == "ties":
        return ties
    return np.where(rng.random(WORDS) < 0.3, ties, normal)


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    # a slow rate, one fixed gradient per word below the 512 that NU 15 needs for one w lsb
    slow = rng.integers(16, 256, WORDS) * rng.choice([-1, 1], WORDS)
    ctl = []
    grads = []
    for clocks, mu, nu, kind in PLAN:
        ctl.append(mu << 1 | nu << 6)
        grads.append(np.zeros(WORDS, dtype=np.int64))
        for _ in range(clocks):
            ctl.append(1 | mu << 1 | nu << 6)
            grads.append(block(rng, kind, slow))
    mask = (1 << GRAD_W) - 1
    lines = []
    for g in grads:
        acc = 0
        for i, v in enumerate(g):
            acc |= (int(v) & mask) << (GRAD_W * i)
        lines.append(format(acc, "x"))
    (out / "ctl.hex").write_text("".join(format(c, "x") + "\n" for c in ctl))
    (out / "grad.hex").write_text("\n".join(lines) + "\n")
    (out / "cfg.txt").write_text(f"{len(ctl)}\n")
    np.save(out / "grad.npy", np.array(grads))
    np.save(out / "ctl.npy", np.array(ctl))


if __name__ == "__main__":
    main()
