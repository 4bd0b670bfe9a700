#!/usr/bin/env python3
"""Tap sets for the singularity test: healthy, singular and near the threshold."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'ea_cma'))
import gen as cma  # noqa: E402

N = 32
FRAC = 21
SEED = 33
CASES = ['unitary', 'same', 'ratio20', 'ratio08', 'zero_row']


def unitary(rng):
    a = rng.standard_normal(2) + 1j * rng.standard_normal(2)
    a /= np.linalg.norm(a)
    return np.array([[a[0], -np.conj(a[1])], [a[1], np.conj(a[0])]])


def jones(rng, name):
    f = np.fft.fftfreq(N)
    u = unitary(rng)
    if name == 'same':
        u[1] = u[0]
    elif name.startswith('ratio'):
        # singular values s and 1/s give |det| / (norm^2 / 2) = 2 / (s^2 + 1/s^2)
        ratio = float(name[5:]) / 100
        s2 = (2 + np.sqrt(4 - 4 * ratio * ratio)) / (2 * ratio)
        u = unitary(rng) @ np.diag([np.sqrt(s2), 1 / np.sqrt(s2)]) @ unitary(rng)
        u /= np.sqrt((s2 + 1 / s2) / 2)
    elif name == 'zero_row':
        u[1] = 0
    w = np.zeros((4, N), complex)
    for k in range(N):
        d = np.diag([np.exp(-2j * np.pi * f[k] * 1.0), np.exp(2j * np.pi * f[k] * 1.0)])
        m = u @ d
        w[:, k] = [m[0, 0], m[0, 1], m[1, 0], m[1, 1]]
    return w


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    # the store starts at its seed, rounded to 13 bits
    half = cma.seed_taps(N)[0, 0] * 2 ** 13
    seed = np.zeros((4, N), complex)
    seed[0] = (np.round(half.real) + 1j * np.round(half.imag)) / 2 ** 13
    seed[3] = seed[0]
    with open(os.path.join(out, 'cases.txt'), 'w') as f:
        for name in CASES:
            f.write(name + '\n')
            g = jones(rng, name) - seed
            with open(os.path.join(out, 'load_%s.hex' % name), 'w') as h:
                for c in range(4):
                    for k in range(N):
                        for v in (g[c, k].real, g[c, k].imag):
                            h.write('%06x\n' % (int(round(v * 2**FRAC)) & 0xFFFFFF))


if __name__ == '__main__':
    main()
