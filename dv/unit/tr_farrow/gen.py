import sys
import numpy as np

S = 32
SPC = 2 * S
SAMP_W = 12
MU_FRAC = 14
STATIC = [-16384, -12000, -8192, -1, 0, 1, 4097, 8192, 16383, 16384]
WORDS_STATIC = 6
WORDS_RANDOM = 40
WORDS_SAT = 12


def lagrange(mu, mu_w):
    m2 = (mu * mu) >> mu_w
    m6 = (mu * 10923) >> 16
    m36 = (m2 * m6) >> mu_w
    c = [(m2 >> 1) - m36 - 2 * m6,
         3 * m36 - m2 - (mu >> 1) + (1 << mu_w),
         (m2 >> 1) + mu - 3 * m36,
         m36 - m6]
    return [v << (14 - mu_w) for v in c]


def round_sat(v, shift, width):
    r = (v + (1 << (shift - 1))) >> shift
    lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return int(min(max(r, lo), hi)), int(r < lo or r > hi)


def main(out):
    rng = np.random.default_rng(3)
    delays = []
    for d in STATIC:
        delays += [d] * WORDS_STATIC
    delays += list(rng.integers(-16384, 16385, WORDS_RANDOM))
    # a full-scale step overshoots and saturates near mid-sample delays
    nsat_start = len(delays)
    delays += [8192] * WORDS_SAT
    nwords = len(delays)
    planes = rng.integers(-1600, 1600, size=(4, nwords * SPC))
    for p in range(4):
        seg = np.arange(nsat_start * SPC, nwords * SPC)
        planes[p, seg] = np.where(seg % 4 == 0, -2048, 2047)
    exp = np.zeros((4, nwords * SPC), dtype=np.int64)
    sat = np.zeros(nwords, dtype=int)
    for w, d in enumerate(delays):
        total = d + 2 * (1 << MU_FRAC)
        di, mu = total >> MU_FRAC, total & ((1 << MU_FRAC) - 1)
        c = lagrange(mu, MU_FRAC)
        for p in range(4):
            for j in range(SPC):
                n = w * SPC + j
                acc = sum(c[i] * int(planes[p, n - (di - 1) - i]) for i in range(4))
                exp[p, n], s = round_sat(acc, 14, SAMP_W)
                sat[w] |= s

    def pack(word_planes, w):
        x = 0
        y = 0
        for j in range(SPC):
            x |= (int(word_planes[0][w * SPC + j]) & 0xFFF) << (24 * j)
            x |= (int(word_planes[1][w * SPC + j]) & 0xFFF) << (24 * j + 12)
            y |= (int(word_planes[2][w * SPC + j]) & 0xFFF) << (24 * j)
            y |= (int(word_planes[3][w * SPC + j]) & 0xFFF) << (24 * j + 12)
        return x, y

    with open(f"{out}/stim.hex", "w") as f:
        for w in range(nwords):
            x, y = pack(planes, w)
            f.write(f"{delays[w] & 0xFFFF:04x} {x:0{SPC * 6}x} {y:0{SPC * 6}x}\n")
    with open(f"{out}/expect.hex", "w") as f:
        for w in range(nwords):
            x, y = pack(exp, w)
            # the first word has no history
            f.write(f"{int(w > 0)} {sat[w]} {x:0{SPC * 6}x} {y:0{SPC * 6}x}\n")
    with open(f"{out}/count.txt", "w") as f:
        f.write(f"{nwords}\n")
    assert sat[nsat_start:].any() and not sat[1:nsat_start].any()


if __name__ == "__main__":
    main(sys.argv[1])
