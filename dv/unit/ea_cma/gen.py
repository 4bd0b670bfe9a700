#!/usr/bin/env python3
"""Equalizer input spectra and model cost for the CMA convergence test."""
import os
import sys

import numpy as np

S = 32
N = 4 * S
NH = 2 * S
SAMP_FRAC = 9
FFT_FRAC = SAMP_FRAC + 1
FFT_W = 16
FWD_HALVINGS = 3          # reset value of the forward scale field at N = 128
ERR_HALVINGS = 3          # reset value of the error scale field at N/2 = 64
INV_HALVINGS = 3          # reset value of the inverse scale field at N/2 = 64
BLOCKS = 2400
SEED = 3
SPAN = 16
CONS_PERIOD = 16
DGD_SYMBOLS = 2.0         # a quarter of the reset span of 16 taps at T/2
ROLL_OFF = 0.1
MU_SHIFT = 7
LOOP_DELAY = 32


def rrc(beta, sps, span):
    t = np.arange(-span * sps, span * sps + 1) / sps
    h = np.empty_like(t)
    for i, tt in enumerate(t):
        if abs(tt) < 1e-12:
            h[i] = 1 - beta + 4 * beta / np.pi
        elif abs(abs(4 * beta * tt) - 1) < 1e-12:
            h[i] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                        + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        else:
            h[i] = (np.sin(np.pi * tt * (1 - beta)) + 4 * beta * tt * np.cos(np.pi * tt * (1 + beta))) \
                / (np.pi * tt * (1 - (4 * beta * tt) ** 2))
    return h / np.sqrt(np.sum(h ** 2))


def random_unitary(rng):
    a = rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2))
    q, r = np.linalg.qr(a)
    return q * np.exp(1j * np.angle(np.diag(r)))


def qpsk(rng, shape):
    return (rng.choice([-1, 1], shape) + 1j * rng.choice([-1, 1], shape)) / np.sqrt(2)


def channel(rng, nsym, symbols=qpsk):
    sym = symbols(rng, (2, nsym))
    up = np.zeros((2, 2 * nsym), complex)
    up[:, ::2] = sym
    h = rrc(ROLL_OFF, 2, 32)
    x = np.array([np.convolve(u, h, 'same') for u in up])
    f = np.fft.fftfreq(x.shape[1], d=0.5)
    dgd = np.array([np.exp(-1j * np.pi * f * DGD_SYMBOLS), np.exp(1j * np.pi * f * DGD_SYMBOLS)])
    spec = random_unitary(rng) @ (dgd * (random_unitary(rng) @ np.fft.fft(x, axis=1)))
    x = np.fft.ifft(spec, axis=1)
    return x / np.sqrt(np.mean(np.abs(x) ** 2))


def noisy(rng, nsym, esn0_db, symbols=qpsk):
    x = channel(rng, nsym, symbols)
    sigma2 = 2 * np.mean(np.abs(x) ** 2) / 10 ** (esn0_db / 10)
    x = x + np.sqrt(sigma2 / 2) * (rng.normal(size=x.shape) + 1j * rng.normal(size=x.shape))
    return x / np.sqrt(np.mean(np.abs(x) ** 2))


def quantize(v, frac, width):
    lim = 2 ** (width - 1)
    q = lambda a: np.clip(np.floor(a * 2 ** frac + 0.5), -lim, lim - 1)
    return q(v.real) + 1j * q(v.imag)


def blocks(x):
    xs = quantize(x, SAMP_FRAC, 12) / 2 ** SAMP_FRAC
    out = []
    for n in range(BLOCKS):
        seg = xs[:, n * NH:n * NH + N]
        out.append(quantize(np.fft.fft(seg, axis=1) / 2 ** FWD_HALVINGS, FFT_FRAC, FFT_W))
    return np.array(out)


def constrain(w, n):
    """Span constraint of the adaptation unit, every CONS_PERIOD blocks."""
    if n % CONS_PERIOD:
        return w
    pos = np.arange(N)
    pos = np.where(pos < N // 2, pos, pos - N)
    inside = (pos >= -(SPAN // 2)) & (pos <= SPAN - SPAN // 2 - 1)
    return np.fft.fft(np.fft.ifft(w, axis=2) * inside, axis=2)


def seed_taps(n_fft):
    """Seed of the coefficient store, a half-sample delay in the direct sets up to 0.5625/T."""
    w = np.zeros((2, 2, n_fft), complex)
    k = np.fft.fftfreq(n_fft) * n_fft
    w[0, 0] = np.where(np.abs(k) <= 9 * n_fft // 32, np.exp(-1j * np.pi * k / n_fft), 0)
    w[1, 1] = w[0, 0]
    return w


def model(spec, mu, delay):
    """Floating-point adaptation loop, returns the CMA cost per block."""
    w = seed_taps(N)
    pending = []
    cost = np.empty(len(spec))
    for n, blk in enumerate(spec):
        x = blk / 2 ** FFT_FRAC
        y_spec = np.einsum('abk,bk->ak', w, x)
        fold = y_spec[:, :NH] + y_spec[:, NH:]
        y = (np.fft.ifft(fold, axis=1) * NH / 2 ** (INV_HALVINGS + 1))[:, S // 2:S // 2 + S]
        cost[n] = np.mean((np.abs(y) ** 2 - 1) ** 2)
        err = np.zeros((2, NH), complex)
        err[:, S // 2:S // 2 + S] = y * (1 - np.abs(y) ** 2)
        e_spec = np.fft.fft(err, axis=1) / 2 ** ERR_HALVINGS
        e_spec = np.concatenate([e_spec, e_spec], axis=1)
        pending.append(e_spec[:, None, :] * np.conj(x)[None, :, :])
        if len(pending) > delay:
            w = w + mu * pending.pop(0)
        w = constrain(w, n)
    return cost


def hexwords(spec):
    re = spec.real.astype(np.int64) & 0xFFFF
    im = spec.imag.astype(np.int64) & 0xFFFF
    words = (im << 16) | re
    return ''.join('%08x' % v for v in words[::-1])


def write_spectra(out, spec):
    with open(os.path.join(out, 'spec_x.hex'), 'w') as fx, open(os.path.join(out, 'spec_y.hex'), 'w') as fy:
        for blk in spec:
            fx.write(hexwords(blk[0]) + '\n')
            fy.write(hexwords(blk[1]) + '\n')


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    x = channel(rng, BLOCKS * S + 4 * S)
    spec = blocks(x)
    write_spectra(out, spec)
    cost = model(spec, 2.0 ** -MU_SHIFT, LOOP_DELAY)
    with open(os.path.join(out, 'model.txt'), 'w') as f:
        f.write('%d %d %.6f %.6f\n' % (BLOCKS, MU_SHIFT, np.mean(cost[:64]), np.mean(cost[-256:])))
    print('model cost first 64 blocks %.4f, last 256 blocks %.4f' % (np.mean(cost[:64]), np.mean(cost[-256:])))


if __name__ == '__main__':
    main()
