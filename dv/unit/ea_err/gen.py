#!/usr/bin/env python3
"""Symbols and bit-exact expected errors for the blind error path (CMA and RDE)."""
import os
import sys

import numpy as np

SYM_W = 12
SYM_FRAC = 9
SEGMENT = 600
SEED = 11

# squared radii with 18 fraction bits, before the rounding half of the m LSB
ONE = 1 << 18
HALF = 1 << 7
CMA_R2 = {0: ONE, 1: (132 * ONE + 50) // 100, 2: (2436 * ONE + 882) // 1764}
QAM16_RINGS = [(90, 18), (38, 10), (0, 2)]
QAM64_RINGS = [(131, 98), (101, 74), (82, 58), (64, 50), (46, 34), (34, 26), (21, 18), (9, 10), (0, 2)]


def radius(fmt, rde, level):
    if not rde or fmt == 0:
        return CMA_R2[fmt]
    if fmt == 1:
        ring = next(r for t, r in QAM16_RINGS if level >= t)
        return (ring * ONE + 5) // 10
    ring = next(r for t, r in QAM64_RINGS if level >= t)
    return (ring * ONE + 21) // 42


def expected(fmt, rde, re, im):
    sq_re = re * re
    sq_im = im * im
    level = (sq_re >> 12) + (sq_im >> 12)
    m = (radius(fmt, rde, level) + HALF - sq_re - sq_im) >> 8
    out = []
    for v in (re * m, im * m):
        r = (v + 128) >> 8
        out.append(min(max(r, -32768), 32767))
    return out


def constellation(fmt, rng, n):
    if fmt == 0:
        levels, norm = np.array([-1, 1]), np.sqrt(2)
    elif fmt == 1:
        levels, norm = np.array([-3, -1, 1, 3]), np.sqrt(10)
    else:
        levels, norm = np.array([-7, -5, -3, -1, 1, 3, 5, 7]), np.sqrt(42)
    return (rng.choice(levels, n) + 1j * rng.choice(levels, n)) / norm


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    lim = 1 << (SYM_W - 1)
    lines = []
    for fmt in (0, 1, 2):
        for rde in (0, 1):
            # noisy constellation points, then uniform words, then the corners
            pts = constellation(fmt, rng, SEGMENT // 2) * rng.uniform(0.8, 1.2, SEGMENT // 2)
            pts = pts + 0.08 * (rng.normal(size=SEGMENT // 2) + 1j * rng.normal(size=SEGMENT // 2))
            re = list(np.clip(np.round(pts.real * 2 ** SYM_FRAC), -lim, lim - 1).astype(int))
            im = list(np.clip(np.round(pts.imag * 2 ** SYM_FRAC), -lim, lim - 1).astype(int))
            re += list(rng.integers(-lim, lim, SEGMENT // 2 - 4)) + [-lim, lim - 1, -lim, 0]
            im += list(rng.integers(-lim, lim, SEGMENT // 2 - 4)) + [-lim, lim - 1, lim - 1, -lim]
            for a, b in zip(re, im):
                e_re, e_im = expected(fmt, rde, int(a), int(b))
                lines.append('%d %d %d %d %d %d' % (fmt, rde, int(a), int(b), e_re, e_im))
    with open(os.path.join(out, 'vectors.txt'), 'w') as f:
        f.write('%d\n' % len(lines))
        f.write('\n'.join(lines) + '\n')


if __name__ == '__main__':
    main()
