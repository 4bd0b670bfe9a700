#!/usr/bin/env python3
"""Gradient words that load a spread W and a small V into the store of the constraint test."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'ea_cma'))
import gen as cma  # noqa: E402

N = 32
SETS = 4
FRAC = 21
SEED = 9


def words(spec):
    out = []
    for c in range(SETS):
        for k in range(N):
            out.append(int(round(spec[c, k].real * 2**FRAC)))
            out.append(int(round(spec[c, k].imag * 2**FRAC)))
    return out


def spread(rng, scale, main):
    taps = (rng.standard_normal((SETS, N)) + 1j * rng.standard_normal((SETS, N))) * scale
    taps[0, main] += 0.8
    taps[3, main] += 0.8
    taps[1, main] += 0.3
    taps[2, main] -= 0.3
    return np.fft.fft(taps, axis=1)


def write(path, values):
    with open(path, 'w') as f:
        for v in values:
            f.write('%06x\n' % (v & 0xFFFFFF))


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    # the store starts at its seed, rounded to 13 bits
    half = cma.seed_taps(N)[0, 0] * 2 ** 13
    seed = np.zeros((SETS, N), complex)
    seed[0] = (np.round(half.real) + 1j * np.round(half.imag)) / 2 ** 13
    seed[3] = seed[0]
    write(os.path.join(out, 'load_w.hex'), words(spread(rng, 0.02, 1) - seed))
    write(os.path.join(out, 'load_v.hex'), words(spread(rng, 0.0005, 0) * 0.004))
    write(os.path.join(out, 'step.hex'), words(spread(rng, 0.001, 2) * 0.01))


if __name__ == '__main__':
    main()
