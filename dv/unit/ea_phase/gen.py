#!/usr/bin/env python3
"""Equalizer input spectra with the symbol centres on the odd samples, at the reset step size."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'ea_cma'))
import gen as cma  # noqa: E402

BLOCKS = 8192
SEED = 5
MU_SHIFT = 10             # reset value of EQ.MU
ESN0_DB = 30.0


def channel(rng, nsym):
    """Raised-cosine QPSK with identity SOP and no DGD, so the odd sample phase is an exact saddle."""
    sym = cma.qpsk(rng, (2, nsym))
    up = np.zeros((2, 2 * nsym), complex)
    up[:, 1::2] = sym
    h = cma.rrc(cma.ROLL_OFF, 2, 32)
    h = np.convolve(h, h, 'same')
    x = np.array([np.convolve(u, h, 'same') for u in up])
    x = x / np.sqrt(np.mean(np.abs(x) ** 2))
    sigma = np.sqrt(10 ** (-ESN0_DB / 10) / 2)
    return x + sigma * (rng.normal(size=x.shape) + 1j * rng.normal(size=x.shape))


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    cma.BLOCKS = BLOCKS
    spec = cma.blocks(channel(rng, BLOCKS * cma.S + 4 * cma.S))
    cma.write_spectra(out, spec)
    cost = cma.model(spec, 2.0 ** -MU_SHIFT, cma.LOOP_DELAY)
    with open(os.path.join(out, 'model.txt'), 'w') as f:
        f.write('%d %d %.6f %.6f\n' % (BLOCKS, MU_SHIFT, np.mean(cost[:64]), np.mean(cost[-256:])))
    print('model cost first 64 blocks %.4f, last 256 blocks %.4f' % (np.mean(cost[:64]), np.mean(cost[-256:])))


if __name__ == '__main__':
    main()
