#!/usr/bin/env python3
"""Equalizer input spectra and model for the 16QAM CMA to RDE test."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'ea_cma'))
import gen as cma  # noqa: E402

BLOCKS = 4000
CMA_BLOCKS = 3000
SEED = 7
MU_SHIFT = 7
R2_CMA = 1.32
RINGS = np.array([0.2, 1.0, 1.8])

# span 16 truncates this channel's response and leaves a ring cost of 0.026
SPAN = 32


def qam16(rng, shape):
    levels = np.array([-3, -1, 1, 3])
    return (rng.choice(levels, shape) + 1j * rng.choice(levels, shape)) / np.sqrt(10)


def nearest_ring(p):
    return RINGS[np.argmin(np.abs(p[..., None] - RINGS), axis=-1)]


def model(spec, mu, delay):
    n_fft = cma.N
    nh = cma.NH
    s = cma.S
    w = cma.seed_taps(n_fft)
    pending = []
    ring_cost = np.empty(len(spec))
    power = np.empty(len(spec))
    for n, blk in enumerate(spec):
        x = blk / 2 ** cma.FFT_FRAC
        y_spec = np.einsum('abk,bk->ak', w, x)
        fold = y_spec[:, :nh] + y_spec[:, nh:]
        y = (np.fft.ifft(fold, axis=1) * nh / 2 ** (cma.INV_HALVINGS + 1))[:, s // 2:s // 2 + s]
        p = np.abs(y) ** 2
        ring = nearest_ring(p)
        ring_cost[n] = np.mean((p - ring) ** 2)
        power[n] = np.mean(p)
        target = R2_CMA if n < CMA_BLOCKS else ring
        eb = np.zeros((2, nh), complex)
        eb[:, s // 2:s // 2 + s] = y * (target - p)
        e_spec = np.fft.fft(eb, axis=1) / 2 ** cma.ERR_HALVINGS
        e_spec = np.concatenate([e_spec, e_spec], axis=1)
        pending.append(e_spec[:, None, :] * np.conj(x)[None, :, :])
        if len(pending) > delay:
            w = w + mu * pending.pop(0)
        w = cma.constrain(w, n)
    return ring_cost, power


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    cma.BLOCKS = BLOCKS
    cma.SPAN = SPAN
    rng = np.random.default_rng(SEED)
    spec = cma.blocks(cma.channel(rng, BLOCKS * cma.S + 4 * cma.S, qam16))
    cma.write_spectra(out, spec)
    cost, power = model(spec, 2.0 ** -MU_SHIFT, cma.LOOP_DELAY)
    first, last = np.mean(cost[CMA_BLOCKS - 256:CMA_BLOCKS]), np.mean(cost[-256:])
    with open(os.path.join(out, 'model.txt'), 'w') as f:
        f.write('%d %d %d %.6f %.6f\n' % (BLOCKS, CMA_BLOCKS, MU_SHIFT, first, last))
    print('model ring cost: end of CMA %.5f, end of RDE %.5f, power %.4f' % (first, last, np.mean(power[-256:])))


if __name__ == '__main__':
    main()
