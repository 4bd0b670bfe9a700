#!/usr/bin/env python3
"""Centring and window faults against a floating-point model of the taps."""
import os
import sys

import numpy as np

N = 32
FRAC = 21
BIAS = 2**7
WINDOW = 4


def load(path):
    x = []
    with open(path) as f:
        for line in f:
            v = int(line, 16)
            x.append((v - (1 << 24) if v & 0x800000 else v) - BIAS)
    x = np.array(x, float) / 2**FRAC
    return np.fft.ifft((x[0::2] + 1j * x[1::2]).reshape(4, N), axis=1)


def centroid(taps, span):
    pos = np.arange(N)
    pos = np.where(pos < N // 2, pos, pos - N)
    half = span // 2
    inside = (pos >= -half) & (pos <= span - half - 1)
    e = (np.abs(taps) ** 2).sum(axis=0) * inside
    return (pos * e).sum() / e.sum()


def main():
    out = sys.argv[1]
    cases = {}
    with open(os.path.join(out, 'cases.txt')) as f:
        for line in f:
            name, span, centre, dgd = line.split()
            cases[name] = (int(span), float(centre), float(dgd))
    ok = True
    with open(os.path.join(out, 'results.txt')) as f:
        rows = [line.split() for line in f]
    if len(rows) != len(cases):
        print('missing results')
        ok = False
    for name, shifts, faults in rows:
        span, centre, dgd = cases[name]
        taps = load(os.path.join(out, 'after_%s.hex' % name))
        mean = centroid(taps, span)
        shifts, faults = int(shifts), int(faults)
        if name == 'edge':
            kept = (np.abs(taps) ** 2).sum()
            good = -1.5 - 1e-3 <= mean <= 0.5 + 1e-3 and shifts >= 1 and abs(kept - 2.0) < 1e-2
            print('%s: centroid from %.1f to %.2f taps after %d shifts, tap energy %.4f of 2' %
                  (name, centre, mean, shifts, kept))
        elif name == 'late':
            good = shifts == 0 and mean > WINDOW and faults > 0
            print('%s: centroid %.2f taps with the lock taken after the first decision, %d shifts, %d faults' %
                  (name, mean, shifts, faults))
        elif name.startswith('lock'):
            want = abs(mean) > WINDOW
            good = (faults > 0) == want and shifts == 0
            print('%s: centroid %.2f taps, %d faults, %s expected' % (name, mean, faults, 'some' if want else 'none'))
        else:
            good = faults == 0
            print('%s: centroid %.2f taps with DGD of %g taps, %d faults, none expected' % (name, mean, dgd, faults))
        ok &= good
        if not good:
            print('  mismatch')
    print('model check passed' if ok else 'model check FAILED')
    sys.exit(0 if ok else 1)


if __name__ == '__main__':
    main()
