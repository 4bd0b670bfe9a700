#!/usr/bin/env python3
"""Tap sets for the centring and window test: a random unitary SOP with delayed principal states."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'ea_cma'))
import gen as cma  # noqa: E402

N = 32
FRAC = 21
SEED = 21

# name, span, centre of both states in T/2 taps, DGD in T/2 taps
CASES = [
    ('edge', 16, 7.0, 0.0),
    ('late', 16, 7.0, 0.0),
    ('dgd0', 32, 0.0, 0.0),
    ('dgd4', 32, 0.0, 4.0),
    ('dgd8', 32, 0.0, 8.0),
    ('dgd3', 32, 0.0, 3.0),
    ('lock0', 32, 0.0, 2.0),
    ('lock3', 32, 3.0, 2.0),
    ('lock6', 32, 6.0, 2.0),
]


def jones(rng, centre, dgd):
    a = rng.standard_normal(2) + 1j * rng.standard_normal(2)
    a /= np.linalg.norm(a)
    u = np.array([[a[0], -np.conj(a[1])], [a[1], np.conj(a[0])]])
    f = np.fft.fftfreq(N)
    w = np.zeros((4, N), complex)
    for k in range(N):
        d = np.diag([np.exp(-2j * np.pi * f[k] * (centre - dgd / 2)),
                     np.exp(-2j * np.pi * f[k] * (centre + dgd / 2))])
        m = u @ d @ u.conj().T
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
        for name, span, centre, dgd in CASES:
            f.write('%s %d %g %g\n' % (name, span, centre, dgd))
            g = jones(rng, centre, dgd) - seed
            with open(os.path.join(out, 'load_%s.hex' % name), 'w') as h:
                for c in range(4):
                    for k in range(N):
                        for v in (g[c, k].real, g[c, k].imag):
                            h.write('%06x\n' % (int(round(v * 2**FRAC)) & 0xFFFFFF))


if __name__ == '__main__':
    main()
