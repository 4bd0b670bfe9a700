#!/usr/bin/env python3
import numpy as np

import gen

WAVELENGTH = 1550e-9
LIGHT = 299792458.0
RATES = {32: 12.288e9, 128: 49.152e9}
# values close to each limit at which the model is run
PROBES = {(32, 8): 21000, (32, 16): 18000, (32, 32): 12000, (128, 8): 5800, (128, 16): 5600, (128, 32): 5250}


def samples_per_psnm(syms):
    rate = RATES[syms]
    return 1e-3 * WAVELENGTH ** 2 / LIGHT * (1 + gen.ROLL_OFF) * rate * 2 * rate


def matched(span):
    lags = np.arange(-span // 2, span // 2)
    taps = gen.rrc(gen.ROLL_OFF, 2, span // 4)[:span]
    taps = taps / np.sum(taps)
    theta, phi = 0.7, 1.1
    jones = np.array([[np.cos(theta), -np.sin(theta) * np.exp(-1j * phi)],
                      [np.sin(theta) * np.exp(1j * phi), np.cos(theta)]])
    return lags, jones[:, :, None] * taps[None, None, :]


def worst_lane(syms, psnm, span, words=24):
    gen.S, gen.N, gen.SPC = syms, 4 * syms, 2 * syms
    rng = np.random.default_rng(2)
    x0 = np.array([gen.qpsk_rrc(rng, words * gen.SPC) for _ in range(2)])
    xr = np.array([gen.disperse(x0[0], psnm), gen.disperse(x0[1], psnm)])
    lags, w = matched(span)
    out = gen.overlap_save(xr, psnm, gen.spectrum(lags, w))
    idx = np.array([[m * gen.SPC + syms + 2 * p for p in range(syms)] for m in range(words - 1)])
    ref = gen.filt(x0, lags, w)[:, idx]
    err = np.mean(abs(out - ref) ** 2, axis=(0, 1))
    return 10 * np.log10(err.max() / np.mean(abs(ref) ** 2))


def main():
    print("S    span  limit (ps/nm)  probe (ps/nm)  worst lane (dB)")
    for (syms, span), probe in PROBES.items():
        limit = int((2 * syms - span) / samples_per_psnm(syms))
        print("%-4d %-5d %-14d %-14d %.1f" % (syms, span, limit, probe, worst_lane(syms, probe, span)))


if __name__ == "__main__":
    main()
