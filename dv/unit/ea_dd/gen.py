#!/usr/bin/env python3
"""Stimulus and model for the decision-directed test, from the CMA test's channel."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'ea_cma'))
import gen as cma  # noqa: E402

BLOCKS = 3000
CMA_BLOCKS = 2000
SEED = 3
DD_RETURN = 39            # clocks from an equalizer word to its decision word, as in the small build
MU_SHIFT = 7
MU_DD_SHIFT = 7
MSE_BOUND = 0.01
PHASE_STEP = 0.2          # rad added to the decision phase at the switch, CMA alone cannot follow it

# the full span, as in the RDE test
SPAN = 32

# DD blocks after the switch at the entry step
ENTRY_BLOCKS = 2048


def block_phase(y):
    return np.angle(-np.sum(y ** 4, axis=1, keepdims=True)) / 4


def slicer(y, theta):
    # QPSK decision with the carrier phase put back, as carrier recovery returns it
    z = y * np.exp(-1j * theta)
    d = (np.sign(z.real) + 1j * np.sign(z.imag)) / np.sqrt(2)
    return d * np.exp(1j * theta)


def wrap_quarter(a):
    return (a + np.pi / 4) % (np.pi / 2) - np.pi / 4


def entry_step(mu):
    """DD step of the first ENTRY_BLOCKS blocks, four times larger but at most 2^-8."""
    return max(mu, min(4 * mu, 2.0 ** -8))


def model(spec, mu, mu_dd, delay_cma, delay_dd, radius=1.0, entry_blocks=ENTRY_BLOCKS):
    n_fft = cma.N
    nh = cma.NH
    s = cma.S
    w = cma.seed_taps(n_fft)
    pending = {}
    mse = np.empty(len(spec))
    offset = np.zeros((len(spec), 2))
    reference = None
    for n, blk in enumerate(spec):
        x = blk / 2 ** cma.FFT_FRAC
        y_spec = np.einsum('abk,bk->ak', w, x)
        fold = y_spec[:, :nh] + y_spec[:, nh:]
        y = (np.fft.ifft(fold, axis=1) * nh / 2 ** (cma.INV_HALVINGS + 1))[:, s // 2:s // 2 + s]
        theta = block_phase(y)
        if n == CMA_BLOCKS - 1:
            reference = theta + PHASE_STEP
        d = slicer(y, theta if reference is None else reference)
        mse[n] = np.mean(np.abs(y - d) ** 2)
        if reference is not None:
            offset[n] = wrap_quarter(theta - reference)[:, 0]
        if n < CMA_BLOCKS:
            err, due, step = y * (radius - np.abs(y) ** 2), n + delay_cma, mu
        else:
            err, due = d - y, n + delay_dd
            step = entry_step(mu_dd) if n - CMA_BLOCKS < entry_blocks else mu_dd
        eb = np.zeros((2, nh), complex)
        eb[:, s // 2:s // 2 + s] = err
        e_spec = np.fft.fft(eb, axis=1) / 2 ** cma.ERR_HALVINGS
        e_spec = np.concatenate([e_spec, e_spec], axis=1)
        pending.setdefault(due, []).append(step * e_spec[:, None, :] * np.conj(x)[None, :, :])
        for g in pending.pop(n, []):
            w = w + g
        w = cma.constrain(w, n)
    return mse, offset


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    cma.BLOCKS = BLOCKS
    cma.SPAN = SPAN
    rng = np.random.default_rng(SEED)
    spec = cma.blocks(cma.channel(rng, BLOCKS * cma.S + 4 * cma.S))
    cma.write_spectra(out, spec)
    mse, offset = model(spec, 2.0 ** -MU_SHIFT, 2.0 ** -MU_DD_SHIFT, cma.LOOP_DELAY, cma.LOOP_DELAY + DD_RETURN - 4)
    first, last = np.mean(mse[CMA_BLOCKS - 256:CMA_BLOCKS]), np.mean(mse[-256:])
    residual = np.mean(offset[-256:], axis=0)
    with open(os.path.join(out, 'model.txt'), 'w') as f:
        f.write('%d %d %d %d %d %.6f %.6f %.6f %.6f\n' % (BLOCKS, CMA_BLOCKS, MU_SHIFT, MU_DD_SHIFT, DD_RETURN, first,
                                                         last, PHASE_STEP, MSE_BOUND))
    print('model decision MSE: end of CMA %.5f, end of DD %.5f, phase left %.4f %.4f rad'
          % (first, last, residual[0], residual[1]))


if __name__ == '__main__':
    main()
