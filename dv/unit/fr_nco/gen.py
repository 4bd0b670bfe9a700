#!/usr/bin/env python3
"""Frequency schedule and expected lane phases for the parallel NCO."""
import os
import sys

import numpy as np

S = 32
NCO_W = 32
MASK = (1 << NCO_W) - 1
FREQ_DELAY = 2


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(77)
    clocks = 3000
    freq = np.zeros(clocks, dtype=np.int64)
    valid = np.zeros(clocks, dtype=np.int64)
    clear = np.zeros(clocks, dtype=np.int64)
    reset = np.zeros(clocks, dtype=np.int64)
    value = 0
    for t in range(clocks):
        # frequency changes at random clocks, sometimes on consecutive clocks
        if rng.random() < 0.1:
            choice = rng.integers(0, 4)
            if choice == 0:
                value = int(rng.integers(-(1 << 31), 1 << 31))
            elif choice == 1:
                value = int(rng.integers(-(1 << 24), 1 << 24))
            elif choice == 2:
                value = [(1 << 31) - 1, -(1 << 31), 0, 1, -1][int(rng.integers(0, 5))]
            else:
                value = value + int(rng.integers(-1000, 1000))
                value = max(min(value, (1 << 31) - 1), -(1 << 31))
        freq[t] = value
        valid[t] = 1 if (t > 4 and rng.random() < 0.85) else 0
    clear[1200:1203] = 1
    valid[1200:1203] = 0
    reset[2100:2102] = 1
    valid[2100:2102] = 0
    acc = 0
    expected = []
    for t in range(clocks):
        if reset[t]:
            acc = 0
            continue
        f = int(freq[t - FREQ_DELAY]) & MASK if t >= FREQ_DELAY else 0
        if valid[t]:
            expected.append([(acc + i * f) & MASK for i in range(S)])
            acc = (acc + S * f) & MASK
        if clear[t]:
            acc = 0
    with open(os.path.join(out, "stim.hex"), "w") as fh:
        for t in range(clocks):
            fh.write("%08x %x %x %x\n" % (int(freq[t]) & MASK, valid[t], clear[t], reset[t]))
    with open(os.path.join(out, "expect.hex"), "w") as fh:
        for row in expected:
            fh.write("".join("%08x" % v for v in reversed(row)) + "\n")
    with open(os.path.join(out, "count.hex"), "w") as fh:
        fh.write("%08x\n%08x\n" % (clocks, len(expected)))


if __name__ == "__main__":
    main()
