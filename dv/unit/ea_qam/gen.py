#!/usr/bin/env python3
"""DP-16QAM on a 30 dB link, CMA then DD, for the settling of the adaptation within an acquisition."""
import os
import sys

import importlib.util

import numpy as np

_spec = importlib.util.spec_from_file_location(
    'ea_dd_gen', os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'ea_dd', 'gen.py'))
dd = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(dd)

cma = dd.cma
ESN0_DB = 30.0
CMA_BLOCKS = 1000
DD_BLOCKS = 3000
MU_SHIFT = 8
MU_DD_SHIFT = 8
SLOW_SHIFT = 10           # reset value of MU and MU_DD
SEED = 11
ALLOWANCE_DB = 0.5        # RTL decision SNR below the floating-point model
NEED_DB = 20.0            # decision SNR the test requires at the end
WINDOW = 256
LEVELS = np.array([-3, -1, 1, 3])
SCALE = np.sqrt(10)


def qam16(rng, shape):
    return (rng.choice(LEVELS, shape) + 1j * rng.choice(LEVELS, shape)) / SCALE


def slicer(y, theta):
    # 16QAM decision with the carrier phase put back
    z = y * np.exp(-1j * theta) * SCALE
    part = lambda v: np.clip(2 * np.floor(v / 2) + 1, -3, 3)
    return (part(z.real) + 1j * part(z.imag)) / SCALE * np.exp(1j * theta)



def snr_db(mse):
    return -10 * np.log10(np.mean(mse[-WINDOW:]))


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    blocks = CMA_BLOCKS + DD_BLOCKS
    cma.BLOCKS = blocks
    cma.SPAN = dd.SPAN
    dd.CMA_BLOCKS = CMA_BLOCKS
    dd.PHASE_STEP = 0.0
    dd.slicer = slicer
    cma_radius = np.mean(np.abs(LEVELS[:, None] + 1j * LEVELS[None, :]) ** 4) / 100
    rng = np.random.default_rng(SEED)
    spec = cma.blocks(cma.noisy(rng, blocks * cma.S + 4 * cma.S, ESN0_DB, qam16))
    cma.write_spectra(out, spec)
    delay_dd = cma.LOOP_DELAY + dd.DD_RETURN - 4
    model = dd.model
    mse, _ = model(spec, 2.0 ** -MU_SHIFT, 2.0 ** -MU_DD_SHIFT, cma.LOOP_DELAY, delay_dd, cma_radius)
    slow, _ = model(spec, 2.0 ** -SLOW_SHIFT, 2.0 ** -SLOW_SHIFT, cma.LOOP_DELAY, delay_dd, cma_radius)
    first = np.mean(mse[CMA_BLOCKS - WINDOW:CMA_BLOCKS])
    last = np.mean(mse[-WINDOW:])
    bound = min(last * 10 ** (ALLOWANCE_DB / 10), 10 ** (-NEED_DB / 10))
    with open(os.path.join(out, 'model.txt'), 'w') as f:
        f.write('%d %d %d %d %d %.6f %.6f %.6f %.6f\n' % (blocks, CMA_BLOCKS, MU_SHIFT, MU_DD_SHIFT, dd.DD_RETURN,
                                                         first, last, 0.0, bound))
    print('model decision SNR at Es/N0 %.1f dB after %d blocks: %.2f dB at MU = MU_DD = %d, %.2f dB at %d, '
          'MSE bound %.6f' % (ESN0_DB, blocks, snr_db(mse), MU_SHIFT, snr_db(slow), SLOW_SHIFT, bound))


if __name__ == '__main__':
    main()
