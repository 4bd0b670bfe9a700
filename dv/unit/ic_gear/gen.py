import sys
import numpy as np

S = 32
SPC = 2 * S
# two runs from reset, lane rms in LSB for X and Y
LEVELS = ((0.5, 12.0), (36.0, 128.0))
WORDS = 3072


def main(out):
    rng = np.random.default_rng(5)
    n = WORDS * SPC
    with open(f"{out}/adc.hex", "w") as f:
        for levels in LEVELS:
            lanes = []
            for lane in range(4):
                v = rng.standard_normal(n) * levels[lane // 2]
                lanes.append(np.clip(np.round(v), -128, 127).astype(int))
            for w in range(WORDS):
                for lane in range(4):
                    word = 0
                    for j in range(SPC):
                        word |= (int(lanes[lane][w * SPC + j]) & 0xFF) << (8 * j)
                    f.write(f"{word:0{SPC * 2}x}\n")
    with open(f"{out}/cfg.txt", "w") as f:
        f.write(f"{len(LEVELS)} {WORDS}\n")


if __name__ == "__main__":
    main(sys.argv[1])
