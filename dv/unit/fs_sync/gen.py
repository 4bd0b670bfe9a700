#!/usr/bin/env python3
"""Stimulus and expected values for the frame synchronizer test."""
import os
import sys

import numpy as np

S = 32
SYM_W = 12
SYM_FRAC = 9
TAG_PAYLOAD, TAG_PILOT, TAG_TRAIN = 0, 1, 2


def lfsr_bits(tap, count):
    state = [1] * 15
    out = []
    for _ in range(count):
        out.append(state[0])
        fb = state[0] ^ state[14 - tap]
        state = state[1:] + [fb]
    return np.array(out, dtype=np.int64)


def frame_layout(sf_words, train_words, pilot_k):
    """Tag and known QPSK bits for every symbol of a superframe."""
    length = sf_words * S
    train = train_words * S
    tag = np.zeros(length, dtype=np.int64)
    tag[:train] = TAG_TRAIN
    pilots = np.arange(train, length)[(np.arange(length - train) % pilot_k) == 0]
    tag[pilots] = TAG_PILOT
    refs = []
    for tap in (13, 3):
        bits = lfsr_bits(tap, 2 * (train + len(pilots)))
        ref = np.zeros(length, dtype=np.int64)
        ref[:train] = bits[0:2 * train:2] + 2 * bits[1:2 * train:2]
        rest = bits[2 * train:]
        ref[pilots] = rest[0::2] + 2 * rest[1::2]
        refs.append(ref)
    return tag, refs[0], refs[1]


def qpsk(ref):
    return ((1 - 2 * (ref & 1)) + 1j * (1 - 2 * (ref >> 1))) / np.sqrt(2)


def quantize(z):
    scale = 2 ** SYM_FRAC
    lim = 2 ** (SYM_W - 1) - 1
    re = np.clip(np.round(z.real * scale), -lim, lim).astype(np.int64)
    im = np.clip(np.round(z.imag * scale), -lim, lim).astype(np.int64)
    return re, im


def pack(re, im):
    mask = (1 << SYM_W) - 1
    return ((im & mask) << SYM_W) | (re & mask)


def word_hex(vals):
    word = 0
    for i, v in enumerate(vals):
        word |= int(v) << (2 * SYM_W * i)
    return "%0*x" % (2 * SYM_W * S // 4, word)


def make_case(rng, out, name, cfg):
    sf_words, train_words, pilot_k = cfg["sf_words"], cfg["train_words"], cfg["pilot_k"]
    sfs = sf_words * S
    n_sf = cfg["superframes"]
    tag, ref_x, ref_y = frame_layout(sf_words, train_words, pilot_k)
    tx = []
    for ref in (ref_x, ref_y):
        sym = np.zeros(n_sf * sfs, dtype=complex)
        for j in range(n_sf):
            data = rng.integers(0, 4, sfs)
            seq = np.where(tag == TAG_PAYLOAD, data, ref)
            block = qpsk(seq)
            if j in cfg["blank"] or (ref is ref_y and j in cfg["blank_y"]):
                block[:train_words * S] = qpsk(rng.integers(0, 4, train_words * S))
            sym[j * sfs:(j + 1) * sfs] = block
        tx.append(sym)
    # equalizer outputs: source, conjugation and delay per row
    words = cfg["words"]
    n = np.arange(words * S)
    sigma = np.sqrt(10 ** (-cfg["snr_db"] / 10) / 2)
    eq = []
    for row in range(2):
        src, conj, delay = cfg["rows"][row]
        idx = n - delay - cfg["start"]
        if cfg["move"] and cfg["move"][0] == row:
            # the row moves to a new delay in the payload of one superframe
            _, sf, old = cfg["move"]
            idx = np.where(n < cfg["start"] + old + sf * sfs + sfs // 2, n - old - cfg["start"], idx)
        sym = np.where((idx >= 0) & (idx < len(tx[src])), tx[src][np.clip(idx, 0, len(tx[src]) - 1)], 0)
        sym = sym * np.exp(2j * np.pi * cfg["fo"] * n)
        sym = sym + sigma * (rng.standard_normal(len(n)) + 1j * rng.standard_normal(len(n)))
        if conj:
            sym = np.conj(sym)
        eq.append(quantize(sym))
    for row in range(2):
        re, im = eq[row]
        vals = pack(re, im)
        with open(os.path.join(out, "%s_eq%d.hex" % (name, row)), "w") as f:
            for w in range(words):
                f.write(word_hex(vals[w * S:(w + 1) * S]) + "\n")
    # expected aligned outputs, X then Y, whole superframes
    for pol in range(2):
        row = [r for r in range(2) if cfg["rows"][r][0] == pol][0]
        src, conj, delay = cfg["rows"][row]
        if cfg["move_locked"] and cfg["move"][0] == row:
            # checked only while the lock taken before the move holds
            delay = cfg["move"][2]
        re, im = eq[row]
        if conj:
            im = -im
        vals = pack(re, im)
        exp = []
        for j in range(n_sf):
            base = j * sfs + delay + cfg["start"]
            seg = np.zeros(sfs, dtype=np.int64)
            ok = (base >= 0) and (base + sfs <= len(vals))
            if ok:
                seg = vals[base:base + sfs]
            exp.append(seg)
        with open(os.path.join(out, "%s_exp%d.hex" % (name, pol)), "w") as f:
            for v in np.concatenate(exp):
                f.write("%06x\n" % v)
    with open(os.path.join(out, "%s_tag.hex" % name), "w") as f:
        for t, rx, ry in zip(tag, ref_x, ref_y):
            f.write("%02x\n" % (t | (rx << 2) | (ry << 4)))
    swap = int(cfg["rows"][0][0] == 1)
    conj_x = cfg["rows"][swap][1]
    conj_y = cfg["rows"][1 - swap][1]
    # lock must hold through the training of loss_sf and drop within the next superframe
    late = max(cfg["rows"][0][2], cfg["rows"][1][2]) + cfg["start"]
    loss_lo = (late + cfg["loss_sf"] * sfs) // S if cfg["loss_sf"] else 0
    loss_hi = loss_lo + sf_words + 24 if cfg["loss_sf"] else 0
    # no lock before both streams have shown cfg_fs_hits trainings in a row and the
    # correlation window of the last one has entered
    lock_lo = 0
    for row in range(2):
        src, _, delay = cfg["rows"][row]
        good = [j not in cfg["blank"] and not (src == 1 and j in cfg["blank_y"]) for j in range(n_sf)]
        if cfg["move"] and cfg["move"][0] == row and cfg["move_locked"]:
            delay = cfg["move"][2]
        elif cfg["move"] and cfg["move"][0] == row:
            good[:cfg["move"][1] + 1] = [False] * (cfg["move"][1] + 1)
        first = next(j for j in range(n_sf) if all(good[j:j + cfg["hits"]]))
        last = cfg["start"] + delay + (first + cfg["hits"] - 1) * sfs + 32
        lock_lo = max(lock_lo, last // S + 1)
    # delay of the eq_x row less that of the eq_y row when the lock is taken
    delays = [r[2] for r in cfg["rows"]]
    if cfg["move"] and cfg["move_locked"]:
        delays[cfg["move"][0]] = cfg["move"][2]
    params = [sf_words, train_words, pilot_k, words, n_sf, swap, conj_x, conj_y,
              cfg["hits"], cfg["miss"], cfg["thresh"], loss_lo, loss_hi, cfg["reset_word"],
              cfg["enable"], cfg["gap"], lock_lo, (delays[0] - delays[1]) & 0xFFFFFFFF]
    with open(os.path.join(out, "%s_param.hex" % name), "w") as f:
        for p in params:
            f.write("%08x\n" % p)


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(1234)
    base = dict(sf_words=64, train_words=2, pilot_k=16, superframes=9, words=9 * 64 + 40,
                snr_db=20.0, fo=0.15, start=700, hits=2, miss=3, thresh=128, blank=(),
                blank_y=(), loss_sf=0, reset_word=0, enable=1, gap=0, move=None,
                move_locked=False)
    cases = [
        dict(base, rows=[(0, 0, 0), (1, 0, 5)]),
        dict(base, rows=[(1, 0, 29), (0, 1, 35)], pilot_k=256, fo=-0.2, train_words=3, gap=37),
        dict(base, rows=[(1, 1, 40), (0, 1, 33)], pilot_k=31, fo=0.05, snr_db=7.3, thresh=150),
        dict(base, rows=[(0, 0, 12), (1, 0, 3)], pilot_k=16, blank=(4, 5, 7, 8, 9), miss=3,
             loss_sf=9, superframes=12, words=12 * 64 + 40),
        dict(base, rows=[(0, 1, 61), (1, 0, 70)], pilot_k=100, reset_word=200, hits=3),
        dict(base, rows=[(0, 0, 0), (1, 0, 0)], enable=0),
        dict(base, rows=[(1, 0, 17), (0, 0, 2)], snr_db=7.3, fo=-0.1, pilot_k=64),
        # training on lane 0 of the first word, which is already on the bus during reset
        dict(base, rows=[(0, 0, 0), (1, 0, 0)], start=0, words=9 * 64),
        # the Y training is missing once, so stream B locks a superframe after stream A
        dict(base, rows=[(0, 0, 10), (1, 0, 3)], blank_y=(0,)),
        # X moves by one symbol between two of its trainings, where the old
        # lane still holds a sidelobe above the threshold, inside a word and
        # across both word edges
        dict(base, rows=[(0, 0, 11), (1, 0, 3)], move=(0, 0, 12)),
        dict(base, rows=[(0, 0, 3), (1, 0, 20)], move=(0, 1, 4), hits=3),
        dict(base, rows=[(0, 0, 4), (1, 0, 20)], move=(0, 0, 3)),
        # the same move while locked must drop the lock on the third training
        # after it
        dict(base, rows=[(0, 0, 11), (1, 0, 3)], move=(0, 4, 12), move_locked=True, loss_sf=7,
             superframes=12, words=12 * 64 + 40),
    ]
    for i, cfg in enumerate(cases):
        make_case(rng, out, "case%d" % i, cfg)
    with open(os.path.join(out, "cases.hex"), "w") as f:
        f.write("%08x\n" % len(cases))


if __name__ == "__main__":
    main()
