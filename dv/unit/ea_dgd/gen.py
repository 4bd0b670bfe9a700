#!/usr/bin/env python3
"""Tap sets for the DGD monitor: RRC responses through a random SOP, DGD and whole-symbol row delays, some
with free content beyond the signal band."""
import os
import sys

import numpy as np

NEAR = 32
FRAC = 13
ROLLOFF = 0.1
SEED = 11

# band filter of the adaptation chapter
BAND = np.array([1, 4, 6, 4, 1]) / 16.0

# Share of a set's energy beyond 0.45 R_s, where adaptation leaves the taps free, on a 32-tap span as
# the top level showed it. The free energy per tap is taken as the same at every span.
FREE = 0.29

# name, span, DGD in T, X-row minus Y-row delay in T, first-state share of the X row (None for
# random), noise rms in LSB, moments_valid given, pass sent while the last one is still busy, share of
# free content
CASES = [
    ('s8_0', 8, 0.0, 0, None, 0, 1, 0, 0.0),
    ('s8_eighth', 8, 0.5, 0, None, 0, 1, 0, 0.0),
    ('s8_quarter', 8, 1.0, 0, None, 0, 1, 0, 0.0),
    ('s16_0', 16, 0.0, 0, None, 0, 1, 0, 0.0),
    ('s16_eighth', 16, 1.0, 0, None, 0, 1, 0, 0.0),
    ('s16_quarter', 16, 2.0, 0, None, 0, 1, 0, 0.0),
    ('s32_0', 32, 0.0, 0, None, 0, 1, 0, 0.0),
    ('s32_eighth', 32, 2.0, 0, None, 0, 1, 0, 0.0),
    ('s32_quarter', 32, 4.0, 0, None, 0, 1, 0, 0.0),
    ('s16_skew_pos', 16, 2.0, 1, None, 0, 1, 0, 0.0),
    ('s16_skew_neg', 16, 1.0, -2, None, 0, 1, 0, 0.0),
    ('s32_skew_0', 32, 0.0, 2, None, 0, 1, 0, 0.0),
    ('s32_skew_psp', 32, 4.0, 4, 0.97, 0, 1, 0, 0.0),
    ('s32_skew_wide', 32, 3.0, -3, 0.1, 0, 1, 0, 0.0),
    ('s16_noise', 16, 2.0, 1, None, 6, 1, 0, 0.0),
    ('s16_shifted', 16, 1.0, 0, None, 0, 0, 0, 0.0),
    ('s16_busy', 16, 2.0, 0, None, 0, 1, 1, 0.0),
]

# the sweep of every span with free content: 0, T/4, T/2, 1 T, 2 T and a quarter of the span
for _span, _skew in ((8, 0), (16, 1), (32, -2)):
    for _dgd in sorted({0.0, 0.25, 0.5, 1.0, 2.0, _span / 8}):
        CASES.append(('s%d_free_%d' % (_span, int(_dgd * 256)), _span, _dgd, _skew, None, 0, 1, 0, FREE))


def rrc(t):
    t = np.asarray(t, float)
    b = ROLLOFF
    out = np.empty_like(t)
    for i, x in enumerate(t):
        if abs(x) < 1e-12:
            out[i] = 1 - b + 4 * b / np.pi
        elif abs(abs(x) - 1 / (4 * b)) < 1e-9:
            out[i] = b / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * b)) +
                                       (1 - 2 / np.pi) * np.cos(np.pi / (4 * b)))
        else:
            out[i] = (np.sin(np.pi * x * (1 - b)) + 4 * b * x * np.cos(np.pi * x * (1 + b))) / \
                (np.pi * x * (1 - (4 * b * x) ** 2))
    return out


def unitary(rng, share=None):
    if share is None:
        a = rng.standard_normal((2, 2)) + 1j * rng.standard_normal((2, 2))
        q, _ = np.linalg.qr(a)
        return q
    c, s = np.sqrt(share), np.sqrt(1 - share)
    p = np.exp(2j * np.pi * rng.random(2))
    return np.array([[c * p[0], -s * np.conj(p[1])], [s * p[1], c * np.conj(p[0])]])


def free_content(rng, w, span, free):
    """Random content from 0.45 R_s to R_s inside the span, free / (1 - free) of each set's energy at a
    span of 32 taps and less in proportion to the span."""
    pos = np.arange(NEAR) - NEAR // 2
    half = span // 2
    inside = (pos >= -half) & (pos <= span - half - 1)
    points = 256
    band = np.abs(np.fft.fftfreq(points)) >= 0.225
    out = w.copy()
    for s in range(4):
        energy = (np.abs(w[s] * inside) ** 2).sum()
        spectrum = (rng.standard_normal(points) + 1j * rng.standard_normal(points)) * band
        g = np.fft.ifft(spectrum)[:NEAR] * inside
        out[s] += g * np.sqrt(free / (1 - free) * span / NEAR * energy / (np.abs(g) ** 2).sum())
    return out


def taps(rng, span, dgd, skew, share, noise, free):
    """w[set, index] for sets xx, xy, yx, yy, in LSB, rows centred about the middle of the span."""
    pos = np.arange(NEAR) - NEAR // 2
    inner = unitary(rng, share)
    outer = unitary(rng)
    frac = rng.uniform(-0.5, 0.5)
    centre = -0.5 - (skew if skew > 0 else 0)
    row_delay = (centre + skew, centre)
    w = np.zeros((2, 2, NEAR), complex)
    for row in range(2):
        for k, sign in ((0, -1), (1, 1)):
            g = rrc((pos - 2 * row_delay[row] - sign * dgd - frac) / 2.0) * 0.5
            w[row] += np.outer(inner[row, k] * outer[k, :], g)
    w = w.reshape(4, NEAR) * 2**FRAC
    if free > 0:
        w = free_content(rng, w, span, free)
    w += noise * (rng.standard_normal(w.shape) + 1j * rng.standard_normal(w.shape))
    return np.round(w.real) + 1j * np.round(w.imag)


def estimate(w, span, skew):
    """The rule of the adaptation chapter in floating point, DGD in T/256."""
    pos = np.arange(NEAR) - NEAR // 2
    half = span // 2
    inside = (pos >= -half) & (pos <= span - half - 1)
    w = w * inside
    reach = len(BAND) // 2
    w = np.array([np.convolve(w[s], BAND)[reach:reach + NEAR] for s in range(4)])
    e_a = (np.abs(w[0]) ** 2 + np.abs(w[1]) ** 2).sum()
    e_b = (np.abs(w[2]) ** 2 + np.abs(w[3]) ** 2).sum()
    m_a = (pos * (np.abs(w[0]) ** 2 + np.abs(w[1]) ** 2)).sum()
    m_b = (pos * (np.abs(w[2]) ** 2 + np.abs(w[3]) ** 2)).sum()
    cross = 0
    for i in range(NEAR):
        j = i - 2 * skew
        if 0 <= j < NEAR:
            cross += pos[i] * (w[0, i] * np.conj(w[2, j]) + w[1, i] * np.conj(w[3, j]))
    offset = (m_a / e_a - m_b / e_b - 2 * skew) / 2
    return 256 * np.sqrt(offset ** 2 + abs(cross) ** 2 / (e_a * e_b))


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    with open(os.path.join(out, 'cases.txt'), 'w') as f:
        for name, span, dgd, skew, share, noise, valid, busy, free in CASES:
            w = taps(rng, span, dgd, skew, share, noise, free)
            f.write('%s %d %d %d %d %.3f %.3f\n' % (name, span, skew, valid, busy, dgd * 256,
                                                     estimate(w, span, skew)))
            with open(os.path.join(out, 'taps_%s.hex' % name), 'w') as h:
                for s in range(4):
                    for i in range(NEAR):
                        v = w[s, i]
                        h.write('%04x%04x\n' % (int(v.imag) & 0xFFFF, int(v.real) & 0xFFFF))


if __name__ == '__main__':
    main()
