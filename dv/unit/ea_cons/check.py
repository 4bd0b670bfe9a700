#!/usr/bin/env python3
"""Constraint pass against a floating-point projection of the dumped stores."""
import os
import sys

import numpy as np

N = 32
FRAC = 21
V_FRAC = 4
BIAS = 2**7
# eight LSBs of the 13-bit tap word. V is read at the LSB of W (2^-21), where the dead zone of
# 7 LSB in each part leaves up to 7 sqrt(2) on a complex tap, and one more LSB of rounding
TAP_TOL = 2.0**-10
V_TOL = 11 * 2.0**-21


def load(path):
    w = []
    v = []
    with open(path) as f:
        for line in f:
            a, b = line.split()
            w.append(int(a, 16))
            v.append(int(b, 16))

    def spec(words, bias, width, frac):
        top = 1 << (width - 1)
        x = np.array([(x - 2 * top if x & top else x) - bias for x in words], float) / 2**frac
        return (x[0::2] + 1j * x[1::2]).reshape(4, N)

    return spec(w, BIAS, 24, FRAC), spec(v, 0, 24 + V_FRAC, FRAC + V_FRAC)


def step(out):
    g = []
    with open(os.path.join(out, 'step.hex')) as f:
        for line in f:
            x = int(line, 16)
            g.append(x - (1 << 24) if x & 0x800000 else x)
    g = np.array(g, float) / 2**FRAC
    return (g[0::2] + 1j * g[1::2]).reshape(4, N)


def mask(span):
    half = span // 2
    pos = np.arange(N)
    pos = np.where(pos < N // 2, pos, pos - N)
    return (pos >= -half) & (pos <= span - half - 1)


def project(spec, span):
    taps = np.fft.ifft(spec, axis=1)
    return np.fft.fft(taps * mask(span), axis=1)


def compare(name, got, want, span, tol):
    taps_got = np.fft.ifft(got, axis=1)
    taps_want = np.fft.ifft(want, axis=1)
    inside = mask(span)
    outside_max = np.abs(taps_got[:, ~inside]).max()
    inside_err = np.abs(taps_got[:, inside] - taps_want[:, inside]).max()
    removed = np.abs(np.fft.ifft(want, axis=1)).max()
    print('%s: largest tap outside the span %.2e, largest error inside %.2e (tolerance %.1e, largest tap %.3f)' %
          (name, outside_max, inside_err, tol, removed))
    return outside_max <= tol and inside_err <= tol


def main():
    out = sys.argv[1]
    ok = True

    w0, v0 = load(os.path.join(out, 'a_before.hex'))
    w1, v1 = load(os.path.join(out, 'a_after.hex'))
    print('before the pass: largest tap outside span 16 %.3f' % np.abs(np.fft.ifft(w0, axis=1)[:, ~mask(16)]).max())
    ok &= compare('span 16, W', w1, project(w0, 16), 16, TAP_TOL)
    ok &= compare('span 16, V', v1, project(v0, 16), 16, V_TOL)

    # the gradient block lands between the reads and the differences, so it is kept whole
    g = step(out)
    w2, v2 = load(os.path.join(out, 'b_before.hex'))
    w3, v3 = load(os.path.join(out, 'b_after.hex'))
    want_w = project(w2, 8) + g + v2
    want_v = project(v2, 8) + g
    taps_kept = np.fft.ifft(g + v2, axis=1)
    print('span 8 gradient block: largest tap %.4f, of which outside the span %.4f' %
          (np.abs(taps_kept).max(), np.abs(taps_kept[:, ~mask(8)]).max()))
    err_w = np.abs(np.fft.ifft(w3 - want_w, axis=1)).max()
    err_v = np.abs(np.fft.ifft(v3 - want_v, axis=1)).max()
    print('span 8 with an update in flight: W error %.2e, V error %.2e' % (err_w, err_v))
    ok &= err_w <= TAP_TOL and err_v <= V_TOL

    w4, v4 = load(os.path.join(out, 'c_after.hex'))
    ok &= compare('back-to-back passes ending at span 20, W', w4, project(w4, 20), 20, TAP_TOL)
    ok &= compare('back-to-back passes ending at span 20, V', v4, project(v4, 20), 20, V_TOL)

    print('model check passed' if ok else 'model check FAILED')
    sys.exit(0 if ok else 1)


if __name__ == '__main__':
    main()
