import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from adc_words import write_adc_words  # noqa: E402

S = 32
SPC = 2 * S
LOG2_SPC = 6

# two orthogonal sign patterns, each summing to zero over a word
EVEN_ODD = np.array([1 if j % 2 == 0 else -1 for j in range(SPC)])
PAIRS = np.array([1 if (j >> 1) % 2 == 0 else -1 for j in range(SPC)])
# one sample up and one down, so the DC estimate stays at zero
SPARSE = np.zeros(SPC, dtype=int)
SPARSE[0] = 1
SPARSE[SPC // 2] = -1
# two levels with a large mean, in ADC steps
DC_HIGH = 127
DC_LOW = 0
DC_PATTERN = np.where(EVEN_ODD > 0, DC_HIGH, DC_LOW)

ZERO = np.zeros(SPC, dtype=int)

# The probe freezes the Gram-Schmidt loops, so that orthogonal lanes show q and
# k apart. A new shift reaches the loops before the words still in the pipeline,
# so the last words of the probe are not read.
PROBE_WORDS = 40
PROBE_SKIP = 4
PROBE_CHECK = 28

# The DC estimate cannot pass the input mean at any shift of the register range,
# so the dc phase runs the unit at DC shift 0, where the loop is unstable and
# swings between its limits.

# name, words, (dc, agc, gs) shifts, lane patterns XI, XQ, YI, YQ
PHASES = [
    ("coef", 600, (15, 4, 4), (64 * EVEN_ODD, 64 * EVEN_ODD, 64 * EVEN_ODD, -64 * EVEN_ODD)),
    ("coef_probe", PROBE_WORDS, (15, 4, 15), (64 * EVEN_ODD, 64 * PAIRS, 64 * EVEN_ODD, 64 * PAIRS)),
    ("qgain", 600, (15, 4, 4), (64 * EVEN_ODD, 8 * PAIRS, 8 * EVEN_ODD, 64 * PAIRS)),
    ("gain_max", 500, (15, 4, 4), (SPARSE, ZERO, ZERO, ZERO)),
    ("gain_min", 300, (15, 4, 4), (127 * EVEN_ODD, 127 * PAIRS, ZERO, ZERO)),
    ("dc", 300, (0, 4, 15), (64 * EVEN_ODD, 64 * PAIRS, DC_PATTERN, ZERO)),
]
# the last HOLD words of a phase are checked against the held limits
HOLD = 200


def phase_words(name):
    return next(phase[1] for phase in PHASES if phase[0] == name)


def phase_start(name):
    start = 0
    for phase in PHASES:
        if phase[0] == name:
            return start
        start += phase[1]
    raise KeyError(name)


def stimulus():
    lanes = [[] for _ in range(4)]
    shifts = []
    for _, words, shift, patterns in PHASES:
        for lane in range(4):
            lanes[lane].append(np.tile(patterns[lane], words))
        shifts += [shift] * words
    return [np.concatenate(lane) for lane in lanes], shifts


# DC estimate of one lane per word in 1/16 ADC step. The update made from word n
# is first seen by word n + delay, the DC loop delay of the small build.
def dc_model(samples, shifts, delay=5):
    acc_max = (1 << 28) - 1
    acc_min = -(1 << 28)
    words = len(shifts)
    acc = 0
    pending = [0] * delay
    used = []
    for w in range(words):
        acc = max(acc_min, min(acc_max, acc + pending.pop(0)))
        dc = acc >> 16
        used.append(dc)
        v = 16 * samples[w * SPC:(w + 1) * SPC] - dc
        pending.append((int(np.sum(v)) << 16) >> (LOG2_SPC + shifts[w][0]))
    return np.array(used)


def main(out):
    lanes, shifts = stimulus()
    words = len(shifts)
    with open(f"{out}/adc.hex", "w") as f:
        write_adc_words(f, lanes, words, SPC)
    with open(f"{out}/shift.hex", "w") as f:
        for dc, agc, gs in shifts:
            f.write(f"{gs:x}{agc:x}{dc:x}\n")
    with open(f"{out}/cfg.txt", "w") as f:
        f.write(f"{words}\n")


if __name__ == "__main__":
    main(sys.argv[1])
