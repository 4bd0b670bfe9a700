#!/usr/bin/env python3
"""DP-QPSK at 9 dB, CMA at the reset step until the earliest end the flag allows, then DD."""
import os
import sys

import importlib.util

import numpy as np

_spec = importlib.util.spec_from_file_location(
    'ea_dd_gen', os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'ea_dd', 'gen.py'))
dd = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(dd)

cma = dd.cma
ESN0_DB = 9.0
CMA_BLOCKS = 2560         # the settling rule ends CMA after 2,048 blocks at the earliest
DD_BLOCKS = 1536
MU_SHIFT = 10             # CMA step of the entry step runs
MU_DD_SHIFT = 10          # reset value of MU_DD
RESET_SPAN = 16
PENALTY_DB = 1.0          # decision SNR below Es/N0 allowed at the end
ALLOWANCE_DB = 0.5        # RTL decision SNR below the floating-point model
WINDOW = 256
SEED = 5



def snr_db(mse, end):
    return -10 * np.log10(np.mean(mse[end - WINDOW:end]))


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    blocks = CMA_BLOCKS + DD_BLOCKS
    cma.BLOCKS = blocks
    cma.SPAN = RESET_SPAN
    dd.CMA_BLOCKS = CMA_BLOCKS
    dd.PHASE_STEP = 0.0
    rng = np.random.default_rng(SEED)
    spec = cma.blocks(cma.noisy(rng, blocks * cma.S + 4 * cma.S, ESN0_DB))
    cma.write_spectra(out, spec)
    delay_dd = cma.LOOP_DELAY + dd.DD_RETURN - 4
    mu, mu_dd = 2.0 ** -MU_SHIFT, 2.0 ** -MU_DD_SHIFT
    mse, _ = dd.model(spec, mu, mu_dd, cma.LOOP_DELAY, delay_dd)
    plain, _ = dd.model(spec, mu, mu_dd, cma.LOOP_DELAY, delay_dd, entry_blocks=0)
    with open(os.path.join(out, 'model.txt'), 'w') as f:
        f.write('%d %d %d %d %d %.4f %.4f %.4f %.4f\n' % (blocks, CMA_BLOCKS, MU_SHIFT, MU_DD_SHIFT, dd.DD_RETURN,
                                                         snr_db(mse, CMA_BLOCKS), snr_db(mse, blocks),
                                                         ESN0_DB - PENALTY_DB, ALLOWANCE_DB))
    print('model decision SNR at Es/N0 %.1f dB: end of CMA %.2f dB, after %d blocks of DD %.2f dB, '
          '%.2f dB without the entry step' % (ESN0_DB, snr_db(mse, CMA_BLOCKS), DD_BLOCKS, snr_db(mse, blocks),
                                             snr_db(plain, blocks)))


if __name__ == '__main__':
    main()
