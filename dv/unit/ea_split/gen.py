#!/usr/bin/env python3
"""Stimulus and model for the closed-loop singularity test, from the CMA test's channel."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'ea_cma'))
import gen as cma  # noqa: E402

SEED = 5
CONVERGE_BLOCKS = 1500    # CMA from the seed
MERGE_BLOCKS = 1000       # Y row started near the X row, singularity check off
SPLIT_BLOCKS = 800        # check on at the reset threshold
BLOCKS = CONVERGE_BLOCKS + MERGE_BLOCKS + SPLIT_BLOCKS
MIX = 0.25                # share of the orthogonal row in the Y row at the start of the merge
SING_THRESH = 32
WINDOW = 256


def orthogonal_row(w):
    """Y row that completes the X row to a unitary matrix, as the re-seed builds it."""
    return np.array([-np.conj(w[0, 1]), np.conj(w[0, 0])])


def singular(w):
    bins = [(j - 4) * cma.N // 32 for j in range(8)]
    det = np.array([w[0, 0, k] * w[1, 1, k] - w[0, 1, k] * w[1, 0, k] for k in bins])
    norm = np.array([np.sum(np.abs(w[:, :, k]) ** 2) / 2 for k in bins])
    return 65536 * np.sum(np.abs(det) ** 2) < SING_THRESH ** 2 * np.sum(norm ** 2)


def model(spec, mu, delay):
    n_fft, nh, s = cma.N, cma.NH, cma.S
    w = cma.seed_taps(n_fft)
    pending = []
    cost = np.empty(len(spec))
    rho = np.empty(len(spec))
    reseeds = 0
    for n, blk in enumerate(spec):
        if n == CONVERGE_BLOCKS:
            w[1] = w[0] + MIX * orthogonal_row(w)
            pending = []
        if n >= CONVERGE_BLOCKS + MERGE_BLOCKS and n % cma.CONS_PERIOD == 0 and singular(w):
            w[1] = orthogonal_row(w)
            pending = []
            reseeds += 1
        x = blk / 2 ** cma.FFT_FRAC
        y_spec = np.einsum('abk,bk->ak', w, x)
        fold = y_spec[:, :nh] + y_spec[:, nh:]
        y = (np.fft.ifft(fold, axis=1) * nh / 2 ** (cma.INV_HALVINGS + 1))[:, s // 2:s // 2 + s]
        cost[n] = np.mean((np.abs(y) ** 2 - 1) ** 2)
        rho[n] = np.abs(np.sum(y[0] * np.conj(y[1]))) / np.sqrt(np.sum(np.abs(y[0]) ** 2) * np.sum(np.abs(y[1]) ** 2))
        err = np.zeros((2, nh), complex)
        err[:, s // 2:s // 2 + s] = y * (1 - np.abs(y) ** 2)
        e_spec = np.fft.fft(err, axis=1) / 2 ** cma.ERR_HALVINGS
        e_spec = np.concatenate([e_spec, e_spec], axis=1)
        pending.append(e_spec[:, None, :] * np.conj(x)[None, :, :])
        if len(pending) > delay:
            w = w + mu * pending.pop(0)
        w = cma.constrain(w, n)
    return cost, rho, reseeds


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    cma.BLOCKS = BLOCKS
    rng = np.random.default_rng(SEED)
    spec = cma.blocks(cma.channel(rng, BLOCKS * cma.S + 4 * cma.S))
    cma.write_spectra(out, spec)
    cost, rho, reseeds = model(spec, 2.0 ** -cma.MU_SHIFT, cma.LOOP_DELAY)
    merged = np.mean(rho[CONVERGE_BLOCKS + MERGE_BLOCKS - WINDOW:CONVERGE_BLOCKS + MERGE_BLOCKS])
    split = np.mean(rho[-WINDOW:])
    with open(os.path.join(out, 'model.txt'), 'w') as f:
        f.write('%d %d %d %d %.6f %.6f %.6f %d\n' % (CONVERGE_BLOCKS, MERGE_BLOCKS, SPLIT_BLOCKS, int(MIX * 256),
                                                  merged, split, np.mean(cost[-WINDOW:]), reseeds))
    print('model: correlation of the outputs %.4f merged, %.4f after the split, cost %.4f, %d re-seeds'
          % (merged, split, np.mean(cost[-WINDOW:]), reseeds))


if __name__ == '__main__':
    main()
