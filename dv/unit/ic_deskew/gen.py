import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from adc_words import write_adc_words  # noqa: E402

S = 32
SPC = 2 * S
WORDS_PER_CASE = 24
SKIP = 4

# (integer, fraction) per lane xi, xq, yi, yq
CASES = [
    [(0, 0), (0, 0), (0, 0), (0, 0)],
    [(15, 255), (0, 0), (15, 0), (0, 255)],
    [(0, 255), (15, 255), (0, 1), (15, 128)],
    [(7, 64), (3, 192), (12, 17), (9, 230)],
]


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
    r = (v + (1 << (shift - 1))) >> shift if shift else v
    return int(np.clip(r, -(1 << (width - 1)), (1 << (width - 1)) - 1))


def main(out):
    rng = np.random.default_rng(11)
    nwords = WORDS_PER_CASE * len(CASES)
    lanes = rng.integers(-128, 128, size=(4, nwords * SPC))
    # a few full-scale runs to reach the range ends
    lanes[:, 100:140] = 127
    lanes[:, 140:180] = -128
    cfg = []
    expect = np.zeros((4, nwords * SPC), dtype=np.int64)
    check = np.zeros(nwords, dtype=int)
    for c, case in enumerate(CASES):
        for w in range(c * WORDS_PER_CASE, (c + 1) * WORDS_PER_CASE):
            cfg.append(case)
            # the configuration changes with the last word of a case
            if SKIP <= w - c * WORDS_PER_CASE < WORDS_PER_CASE - 1:
                check[w] = 1
            for lane, (di, frac) in enumerate(case):
                coef = lagrange(frac, 8)
                for j in range(SPC):
                    n = w * SPC + j
                    acc = sum(coef[i] * lanes[lane, n - di - i] for i in range(4))
                    expect[lane, n] = round_sat(acc, 10, 13)
    with open(f"{out}/adc.hex", "w") as f:
        write_adc_words(f, lanes, nwords, SPC)
    with open(f"{out}/cfg.hex", "w") as f:
        for case in cfg:
            skew_int = sum(di << (4 * lane) for lane, (di, _) in enumerate(case))
            skew_frac = sum(fr << (8 * lane) for lane, (_, fr) in enumerate(case))
            f.write(f"{skew_int:04x} {skew_frac:08x}\n")
    with open(f"{out}/expect.hex", "w") as f:
        for w in range(nwords):
            for lane in range(4):
                word = 0
                for j in range(SPC):
                    word |= (int(expect[lane, w * SPC + j]) & 0x1FFF) << (13 * j)
                f.write(f"{check[w]} {word:0{(13 * SPC + 3) // 4}x}\n")
    with open(f"{out}/count.txt", "w") as f:
        f.write(f"{nwords}\n")


if __name__ == "__main__":
    main(sys.argv[1])
