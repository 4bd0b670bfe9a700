import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from adc_words import write_adc_words  # noqa: E402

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
        write_adc_words(f, lanes, WORDS, SPC)
    with open(f"{out}/cfg.txt", "w") as f:
        f.write(f"{WORDS} 0000 00000000 {SHIFTS[0]} {SHIFTS[1]} {SHIFTS[2]}\n")


if __name__ == "__main__":
    main(sys.argv[1])
