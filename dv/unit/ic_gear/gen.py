import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from adc_words import write_adc_words  # noqa: E402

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
            write_adc_words(f, lanes, WORDS, SPC)
    with open(f"{out}/cfg.txt", "w") as f:
        f.write(f"{len(LEVELS)} {WORDS}\n")


if __name__ == "__main__":
    main(sys.argv[1])
