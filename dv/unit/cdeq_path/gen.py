#!/usr/bin/env python3
import os
import sys

import numpy as np

S = int(os.environ.get("KB_SYMS", "32"))
N = 4 * S
SPC = 2 * S
CD_BETA = 162411
CD_PHASE_W = 40
CD_MAX_PSNM = 12000 if S == 32 else 5000
# close to the range limit at the shortest span
CD_SPAN8_PSNM = 21000 if S == 32 else 5800
SAMP_W = 12
SAMP_FRAC = 9
WM_W = 16
WM_FRAC = 13
ROLL_OFF = 0.1
SPAN = 32

# name, channel ps/nm, programmed ps/nm, sign trial, equalizer, words, reset word, sign trial from this word on
RUNS = [
    ("zero", 0, 0, 0, "identity", 40, -1, -1),
    ("cdmax", CD_MAX_PSNM, CD_MAX_PSNM, 0, "identity", 40, -1, -1),
    ("mimo", CD_MAX_PSNM, CD_MAX_PSNM, 0, "mimo", 40, -1, -1),
    ("mimo_neg", -CD_MAX_PSNM, CD_MAX_PSNM, 1, "mimo", 40, 17, -1),
    ("mimo_zero", 0, 0, 0, "mimo", 24, -1, -1),
    ("span8", CD_SPAN8_PSNM, CD_SPAN8_PSNM, 0, "mimo8", 40, -1, -1),
    ("switch", CD_MAX_PSNM, CD_MAX_PSNM, 1, "identity", N + 3 * S, -1, 20),
]


def rrc(beta, sps, half_span):
    t = np.arange(-half_span * sps, half_span * sps + 1) / sps
    h = np.empty_like(t)
    for i, tt in enumerate(t):
        if abs(tt) < 1e-12:
            h[i] = 1 - beta + 4 * beta / np.pi
        elif abs(abs(4 * beta * tt) - 1) < 1e-9:
            h[i] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                        + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        else:
            h[i] = (np.sin(np.pi * tt * (1 - beta)) + 4 * beta * tt * np.cos(np.pi * tt * (1 + beta))) \
                / (np.pi * tt * (1 - (4 * beta * tt) ** 2))
    return h / np.sqrt(np.sum(h ** 2))


def qpsk_rrc(rng, nsamp):
    # periodic record, so circular dispersion equals a linear channel on the repeated signal
    sym = (rng.choice([-1, 1], nsamp // 2) + 1j * rng.choice([-1, 1], nsamp // 2)) / np.sqrt(2)
    up = np.zeros(nsamp, complex)
    up[::2] = sym
    h = rrc(ROLL_OFF, 2, 64)
    hp = np.zeros(nsamp)
    hp[:len(h)] = h
    hp = np.roll(hp, -(len(h) // 2))
    x = np.fft.ifft(np.fft.fft(up) * np.fft.fft(hp))
    return x / np.sqrt(np.mean(abs(x) ** 2))


def disperse(x, psnm):
    ks = np.fft.fftfreq(len(x)) * N
    return np.fft.ifft(np.fft.fft(x) * np.exp(2j * np.pi * psnm * CD_BETA * ks ** 2 / 2 ** CD_PHASE_W))


def taps(kind):
    if kind == "identity":
        w = np.zeros((2, 2, 1), complex)
        w[0, 0, 0] = w[1, 1, 0] = 1
        return np.array([0]), w
    span = 8 if kind == "mimo8" else SPAN
    lags = np.arange(-span // 2, span // 2)
    matched = rrc(ROLL_OFF, 2, span // 4)[:span]
    matched = matched / np.sum(matched)
    theta, phi = 0.7, 1.1
    jones = np.array([[np.cos(theta), -np.sin(theta) * np.exp(-1j * phi)],
                      [np.sin(theta) * np.exp(1j * phi), np.cos(theta)]])
    w = np.zeros((2, 2, span), complex)
    for b, shift in ((0, 1), (1, -1)):
        w[:, b, :] = jones[:, b, None] * np.roll(matched, shift)[None, :]
    return lags, w


def spectrum(lags, w):
    k = np.arange(N)
    return np.einsum("abl,lk->abk", w, np.exp(-2j * np.pi * np.outer(lags, k) / N))


def filt(x, lags, w):
    y = np.zeros_like(x)
    for a in range(2):
        for b in range(2):
            for i, lag in enumerate(lags):
                y[a] += w[a, b, i] * np.roll(x[b], lag)
    return y


def overlap_save(xs, psnm, wk):
    ks = np.fft.fftfreq(N) * N
    h = np.exp(-2j * np.pi * psnm * CD_BETA * ks ** 2 / 2 ** CD_PHASE_W)
    out = []
    for m in range(xs.shape[1] // SPC - 1):
        spec = np.fft.fft(xs[:, m * SPC:(m + 2) * SPC], axis=1) * h
        y = np.einsum("abk,bk->ak", wk, spec)
        z = np.fft.ifft(y[:, :N // 2] + y[:, N // 2:], axis=1) / 2
        out.append(z[:, S // 2:3 * S // 2])
    return np.stack(out, axis=1)


def to_bus(values, width, frac):
    lim = 2 ** (width - 1)
    word = 0
    for i, v in enumerate(values):
        re = int(np.clip(np.round(v.real * 2 ** frac), -lim, lim - 1)) & (2 * lim - 1)
        im = int(np.clip(np.round(v.imag * 2 ** frac), -lim, lim - 1)) & (2 * lim - 1)
        word |= (re | im << width) << (2 * width * i)
    return "%x" % word


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(20261220)
    ref = {}
    with open(os.path.join(out, "runs.txt"), "w") as runs:
        for r, (name, chan, prog, neg, kind, words, reset_word, switch_word) in enumerate(RUNS):
            x0 = np.array([qpsk_rrc(rng, words * SPC) for _ in range(2)])
            xr = np.array([disperse(x0[0], chan), disperse(x0[1], chan)])
            xq = np.clip(np.round(xr * 2 ** SAMP_FRAC), -2 ** (SAMP_W - 1), 2 ** (SAMP_W - 1) - 1) / 2 ** SAMP_FRAC
            lags, w = taps(kind)
            wk = spectrum(lags, w)
            wq = np.round(wk * 2 ** WM_FRAC) / 2 ** WM_FRAC
            ideal = filt(x0, lags, w)
            idx = np.array([[m * SPC + S + 2 * p for p in range(S)] for m in range(words - 1)])
            ref["ideal%d" % r] = ideal[:, idx]
            ref["model%d" % r] = overlap_save(xq, prog * (-1 if neg else 1), wq)
            if switch_word >= 0:
                # the run starts on the wrong sign and the trial flips it in mid-traffic
                ref["first%d" % r] = ref["model%d" % r]
                ref["model%d" % r] = overlap_save(xq, prog * (1 if neg else -1), wq)
            runs.write("%d %d %d %d %d\n" % (prog & (2 ** 18 - 1), neg, words, reset_word, switch_word))
            with open(os.path.join(out, "in%d.hex" % r), "w") as f:
                for m in range(words):
                    seg = xq[:, m * SPC:(m + 1) * SPC]
                    f.write("%s %s\n" % (to_bus(seg[0], SAMP_W, SAMP_FRAC), to_bus(seg[1], SAMP_W, SAMP_FRAC)))
            with open(os.path.join(out, "w%d.hex" % r), "w") as f:
                f.write(to_bus(np.concatenate([wq[0, 0], wq[0, 1], wq[1, 0], wq[1, 1]]), WM_W, WM_FRAC) + "\n")
    np.savez(os.path.join(out, "ref.npz"), names=np.array([run[0] for run in RUNS]), **ref)


if __name__ == "__main__":
    main()
