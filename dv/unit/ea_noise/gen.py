#!/usr/bin/env python3
"""Decision-directed test of gen.py in ea_dd on a 30 dB link, at the reset DD step size."""
import os
import sys

import importlib.util

import numpy as np

# the ea_dd generator imports the ea_cma one as gen, so it is loaded under its own name
_spec = importlib.util.spec_from_file_location(
    'ea_dd_gen', os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'ea_dd', 'gen.py'))
dd = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(dd)

cma = dd.cma
ESN0_DB = 30.0
CMA_BLOCKS = 1000
DD_BLOCKS = 3000          # the last 952 blocks at the reset step, after the entry step
MU_DD_SHIFT = 10          # reset value of MU_DD
SMALL_STEP = 12           # a quarter of the reset step, for the misadjustment
MU_CMA_RESET = 10         # reset value of MU
CMA_ONLY_BLOCKS = 12000   # CMA alone at the reset MU converges in about 8,000 blocks
RESET_SPAN = 16
ALLOWANCE_DB = 0.5        # RTL decision SNR below the floating-point model at the reset step
WINDOW = 256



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
    rng = np.random.default_rng(dd.SEED)
    spec = cma.blocks(cma.noisy(rng, blocks * cma.S + 4 * cma.S, ESN0_DB))
    cma.write_spectra(out, spec)
    delay_dd = cma.LOOP_DELAY + dd.DD_RETURN - 4
    mse, _ = dd.model(spec, 2.0 ** -dd.MU_SHIFT, 2.0 ** -MU_DD_SHIFT, cma.LOOP_DELAY, delay_dd)
    plain, _ = dd.model(spec, 2.0 ** -dd.MU_SHIFT, 2.0 ** -MU_DD_SHIFT, cma.LOOP_DELAY, delay_dd, entry_blocks=0)
    small, _ = dd.model(spec, 2.0 ** -dd.MU_SHIFT, 2.0 ** -SMALL_STEP, cma.LOOP_DELAY, delay_dd, entry_blocks=0)
    first = np.mean(mse[CMA_BLOCKS - WINDOW:CMA_BLOCKS])
    last = np.mean(mse[-WINDOW:])
    bound = last * 10 ** (ALLOWANCE_DB / 10)
    with open(os.path.join(out, 'model.txt'), 'w') as f:
        f.write('%d %d %d %d %d %.6f %.6f %.6f %.6f\n' % (blocks, CMA_BLOCKS, dd.MU_SHIFT, MU_DD_SHIFT, dd.DD_RETURN,
                                                         first, last, 0.0, bound))
    print('model decision SNR at Es/N0 %.1f dB: %.2f dB at MU_DD %d, MSE bound %.6f' % (ESN0_DB, snr_db(mse),
                                                                                      MU_DD_SHIFT, bound))
    print('model decision SNR without the entry step: %.2f dB at MU_DD %d, %.2f dB at MU_DD %d'
          % (snr_db(plain), MU_DD_SHIFT, snr_db(small), SMALL_STEP))

    # CMA alone at its reset step
    cma.BLOCKS = CMA_ONLY_BLOCKS
    dd.CMA_BLOCKS = CMA_ONLY_BLOCKS
    long_rng = np.random.default_rng(dd.SEED)
    long_spec = cma.blocks(cma.noisy(long_rng, CMA_ONLY_BLOCKS * cma.S + 4 * cma.S, ESN0_DB))
    cma_only, _ = dd.model(long_spec, 2.0 ** -MU_CMA_RESET, 0.0, cma.LOOP_DELAY, delay_dd)
    print('model decision SNR of CMA alone at MU %d after %d blocks: %.2f dB'
          % (MU_CMA_RESET, CMA_ONLY_BLOCKS, snr_db(cma_only)))
    dd.CMA_BLOCKS = CMA_BLOCKS
    cma.SPAN = RESET_SPAN
    short, _ = dd.model(spec, 2.0 ** -dd.MU_SHIFT, 2.0 ** -MU_DD_SHIFT, cma.LOOP_DELAY, delay_dd)
    print('model decision SNR at the reset span of %d taps: %.2f dB at MU_DD %d'
          % (RESET_SPAN, snr_db(short), MU_DD_SHIFT))


if __name__ == '__main__':
    main()
