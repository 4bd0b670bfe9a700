#!/usr/bin/env python3
"""Singularity decision and the re-seeded Y row against a model of the specification."""
import os
import sys

import numpy as np

N = 32
BIAS = 2**7
THRESH = 32
SINGULAR = ['same', 'ratio08', 'zero_row']
BINS = [(j - 4) * (N // 32) % N for j in range(8)]


def signed(v, bits):
    return v - (1 << bits) if v & (1 << (bits - 1)) else v


def load(path):
    w = []
    v = []
    with open(path) as f:
        for line in f:
            a, b = line.split()
            w.append(signed(int(a, 16), 24))
            v.append(signed(int(b, 16), 24))
    return np.array(w), np.array(v)


def ratio(words):
    taps = (words >> 8).astype(float) / 2**13
    spec = (taps[0::2] + 1j * taps[1::2]).reshape(4, N)
    det = spec[0] * spec[3] - spec[1] * spec[2]
    half = (np.abs(spec) ** 2).sum(axis=0) / 2
    return np.sqrt((np.abs(det[BINS]) ** 2).sum() / (half[BINS] ** 2).sum())


def main():
    out = sys.argv[1]
    ok = True
    results = {}
    with open(os.path.join(out, 'results.txt')) as f:
        for line in f:
            name, pulses, gen = line.split()
            results[name] = (int(pulses), int(gen))
    with open(os.path.join(out, 'cases.txt')) as f:
        names = [line.strip() for line in f]
    if sorted(names) != sorted(results):
        print('missing results')
        ok = False
    for name in names:
        w0, v0 = load(os.path.join(out, 'before_%s.hex' % name))
        w1, v1 = load(os.path.join(out, 'after_%s.hex' % name))
        r = ratio(w0)
        want = r < THRESH / 256
        pulses, gen = results[name]
        good = pulses == (1 if want else 0) and gen == pulses and want == (name in SINGULAR)
        sw = 2 * N
        if want:
            expect = w0.copy()
            expect[2 * sw:3 * sw:2] = 2 * BIAS - w0[sw:2 * sw:2]
            expect[2 * sw + 1:3 * sw:2] = w0[sw + 1:2 * sw:2]
            expect[3 * sw:4 * sw:2] = w0[0:sw:2]
            expect[3 * sw + 1:4 * sw:2] = 2 * BIAS - w0[1:sw:2]
            good &= np.array_equal(w1, expect) and not v1[2 * sw:].any()
            good &= np.array_equal(v1[:2 * sw], v0[:2 * sw])
            print('%s: ratio %.3f, re-seeded, Y row rebuilt, ratio after %.3f' % (name, r, ratio(w1)))
        else:
            good &= np.array_equal(w1, w0) and np.array_equal(v1, v0)
            print('%s: ratio %.3f, %d pulses' % (name, r, pulses))
        ok &= good
        if not good:
            print('  mismatch')
    print('model check passed' if ok else 'model check FAILED')
    sys.exit(0 if ok else 1)


if __name__ == '__main__':
    main()
