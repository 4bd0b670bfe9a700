#!/usr/bin/env python3
"""Framed, frequency-shifted symbol words for the frequency recovery test."""
import os
import sys

import numpy as np

S = 32
SYM_W = 12
SYM_FRAC = 9
SF_WORDS = 64
TRAIN_WORDS = 2
SF_LEN = SF_WORDS * S
TAG_PAYLOAD, TAG_PILOT, TAG_TRAIN = 0, 1, 2
# Es/N0 at a bit error ratio of 1e-2
SNR_QPSK_DB = 7.33
SNR_QAM16_DB = 13.9


def lfsr_bits(tap, count):
    state = [1] * 15
    out = []
    for _ in range(count):
        out.append(state[0])
        fb = state[0] ^ state[14 - tap]
        state = state[1:] + [fb]
    return np.array(out, dtype=np.int64)


def frame_layout(pilot_k):
    train = TRAIN_WORDS * S
    tag = np.zeros(SF_LEN, dtype=np.int64)
    tag[:train] = TAG_TRAIN
    pilots = np.arange(train, SF_LEN)[(np.arange(SF_LEN - train) % pilot_k) == 0]
    tag[pilots] = TAG_PILOT
    refs = []
    for tap in (13, 3):
        bits = lfsr_bits(tap, 2 * (train + len(pilots)))
        ref = np.zeros(SF_LEN, dtype=np.int64)
        ref[:train] = bits[0:2 * train:2] + 2 * bits[1:2 * train:2]
        rest = bits[2 * train:]
        ref[pilots] = rest[0::2] + 2 * rest[1::2]
        refs.append(ref)
    return tag, refs[0], refs[1]


def qpsk(ref):
    return ((1 - 2 * (ref & 1)) + 1j * (1 - 2 * (ref >> 1))) / np.sqrt(2)


def qam16(rng, count):
    levels = np.array([-3, -1, 1, 3])
    return (levels[rng.integers(0, 4, count)] + 1j * levels[rng.integers(0, 4, count)]) / np.sqrt(10)


def quantize(z):
    lim = 2 ** (SYM_W - 1) - 1
    re = np.clip(np.round(z.real * 2 ** SYM_FRAC), -lim, lim).astype(np.int64)
    im = np.clip(np.round(z.imag * 2 ** SYM_FRAC), -lim, lim).astype(np.int64)
    mask = (1 << SYM_W) - 1
    return ((im & mask) << SYM_W) | (re & mask)


def write_words(path, vals):
    with open(path, "w") as f:
        for w in range(len(vals) // S):
            word = 0
            for i, v in enumerate(vals[w * S:(w + 1) * S]):
                word |= int(v) << (2 * SYM_W * i)
            f.write("%0*x\n" % (2 * SYM_W * S // 4, word))


def lag1_sum(packed, ref, first, words):
    """Lag-1 product sum over the training of the first whole superframe."""
    mask = (1 << SYM_W) - 1
    re = packed & mask
    im = (packed >> SYM_W) & mask
    re = np.where(re >> (SYM_W - 1), re - (1 << SYM_W), re)
    im = np.where(im >> (SYM_W - 1), im - (1 << SYM_W), im)
    start = ((SF_WORDS - first % SF_WORDS) % SF_WORDS) * S
    if start + SF_LEN > words * S:
        return None
    train = TRAIN_WORDS * S
    r = re[start:start + train] + 1j * im[start:start + train]
    t = ref[:train]
    z = r * ((1 - 2 * (t & 1)) - 1j * (1 - 2 * (t >> 1)))
    return np.sum(z[1:] * np.conj(z[:-1]))


def coarse_angle(sums, average):
    """Expected first coarse angle in 2^-24 turn, or all ones when not checked."""
    if average != 1 or any(v is None for v in sums):
        return 0xffffffff
    total = sums[0] + sums[1]
    return int(round(np.angle(total) / (2 * np.pi) * 2 ** 24)) & 0xffffffff


def make_trial(rng, out, index, trial):
    pilot_k = trial["pilot_k"]
    tag, ref_x, ref_y = frame_layout(pilot_k)
    words = trial["superframes"] * SF_WORDS
    first = trial["first_word"]
    n = np.arange(words * S) + first * S
    pos = n % SF_LEN
    sigma = np.sqrt(10 ** (-trial["snr_db"] / 10) / 2)
    streams = []
    train = []
    for pol, ref in enumerate((ref_x, ref_y)):
        data = rng.integers(0, 4, len(n))
        seq = np.where(tag[pos] == TAG_PAYLOAD, data, ref[pos])
        sign = -1 if trial["conj"][pol] and not all(trial["conj"]) else 1
        phase0 = rng.uniform(0, 2 * np.pi)
        sym = qpsk(seq)
        if trial["qam16"]:
            sym = np.where(tag[pos] == TAG_PAYLOAD, qam16(rng, len(n)), sym)
        sym = sym * np.exp(1j * (sign * 2 * np.pi * trial["fo"] * n + phase0))
        sym = sym + sigma * (rng.standard_normal(len(n)) + 1j * rng.standard_normal(len(n)))
        streams.append(quantize(sym))
        total = lag1_sum(streams[-1], ref, first, words)
        train.append(np.conj(total) if total is not None and sign < 0 else total)
    write_words(os.path.join(out, "trial%d_x.hex" % index), streams[0])
    write_words(os.path.join(out, "trial%d_y.hex" % index), streams[1])
    with open(os.path.join(out, "trial%d_tag.hex" % index), "w") as f:
        for t, rx, ry in zip(tag, ref_x, ref_y):
            f.write("%02x\n" % (t | (rx << 2) | (ry << 4)))
    fo_word = int(round(trial["fo"] * 2 ** 32))
    params = [words, first, pilot_k, trial["kp"], trial["ki"], trial["avg"], trial["lag"],
              trial["conj"][0], trial["conj"][1], fo_word & 0xffffffff, trial["enable"],
              trial["reset_word"], int(2 ** 32 / (4 * pilot_k)), trial["epoch_word"],
              trial["new_ki"], coarse_angle(train, trial["avg"]), trial["gap"], trial["stale"]]
    with open(os.path.join(out, "trial%d_param.hex" % index), "w") as f:
        for p in params:
            f.write("%08x\n" % p)


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(2024)
    base = dict(pilot_k=256, superframes=16, first_word=20, snr_db=SNR_QPSK_DB, fo=0.0, kp=4,
                ki=6, avg=1, lag=16, conj=(0, 0), enable=1, reset_word=0,
                epoch_word=0, new_ki=0, qam16=False, gap=0, stale=0)
    trials = [
        dict(base, fo=0.45),
        dict(base, fo=-0.45, pilot_k=16),
        dict(base, fo=0.0814, pilot_k=64, conj=(0, 1)),
        dict(base, fo=-0.0814, pilot_k=32, conj=(1, 0), avg=2, epoch_word=620, new_ki=7),
        dict(base, fo=0.3, enable=0, superframes=4),
        dict(base, fo=-0.2, reset_word=300),
    ]
    # repeated acquisitions at both spacings with random offsets up to the coarse range edge
    for k in range(60):
        trials.append(dict(base, fo=float(rng.uniform(-0.48, 0.48)),
                           pilot_k=256 if k % 2 == 0 else 16, first_word=int(rng.integers(0, 64))))
    # the same at the 16QAM point, where only the SNR differs for the known symbols
    for k in range(20):
        trials.append(dict(base, fo=float(rng.uniform(-0.48, 0.48)), snr_db=SNR_QAM16_DB, qam16=True,
                           pilot_k=256 if k % 2 == 0 else 16, first_word=int(rng.integers(0, 64))))
    # idle clocks between words, as the transform engine leaves them
    for k in range(6):
        trials.append(dict(base, fo=float(rng.uniform(-0.48, 0.48)), pilot_k=256 if k % 2 == 0 else 16,
                           first_word=int(rng.integers(0, 64)), gap=2 + k % 3))
    # the stream starts on a superframe after training words of an older one
    for k in range(4):
        trials.append(dict(base, fo=float(rng.uniform(-0.48, 0.48)), pilot_k=256 if k % 2 == 0 else 16,
                           first_word=0, stale=1))
    for i, trial in enumerate(trials):
        make_trial(rng, out, i, trial)
    with open(os.path.join(out, "trials.hex"), "w") as f:
        f.write("%08x\n" % len(trials))


if __name__ == "__main__":
    main()
