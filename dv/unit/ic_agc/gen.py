import sys
import numpy as np

S = 32
SPC = 2 * S
WORDS = 12000
# lane rms in LSB per polarization, one above and one far below the reset gain
RMS = (24.0, 6.0)
# reset values of the shift fields
SHIFTS = (10, 10, 10)


def main(out):
    rng = np.random.default_rng(11)
    n = WORDS * SPC
    lanes = []
    for lane in range(4):
        v = rng.standard_normal(n) * RMS[lane // 2]
        lanes.append(np.clip(np.round(v), -128, 127).astype(int))
    with open(f"{out}/adc.hex", "w") as f:
        for w in range(WORDS):
            for lane in range(4):
                word = 0
                for j in range(SPC):
                    word |= (int(lanes[lane][w * SPC + j]) & 0xFF) << (8 * j)
                f.write(f"{word:0{SPC * 2}x}\n")
    with open(f"{out}/cfg.txt", "w") as f:
        f.write(f"{WORDS} 0000 00000000 {SHIFTS[0]} {SHIFTS[1]} {SHIFTS[2]}\n")


if __name__ == "__main__":
    main(sys.argv[1])
