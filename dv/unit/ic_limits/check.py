import os
import sys
import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen  # noqa: E402

SPC = gen.SPC
SAMP_W = 12
SAMP_MAX = (1 << (SAMP_W - 1)) - 1
ONE = 1 << 9
# limits of the conditioner chapter, as real values
GAIN_MAX = ((1 << 18) - 1) / 2 ** 16
GAIN_MIN = 16 / 2 ** 16
Q_MAX = 4.0
Q_MIN = 0.25
K_LIMIT = 1.0
DC_MAX = (1 << 12) - 1
DC_MIN = -(1 << 12)
POWER_LIMIT = 0.03
COEF_LIMIT = 0.01


# the deskew delays every lane by one sample at zero skew, so each output word
# starts with the last sample of the word before
def delayed(pattern):
    return np.roll(pattern, 1)


EVEN_ODD = delayed(gen.EVEN_ODD)
PAIRS = delayed(gen.PAIRS)
SPARSE = delayed(gen.SPARSE)

# difference of the two outputs of a Gram-Schmidt pair, in output LSB
PAIR_LSB = 4
# DC estimate read back from the outputs, in 1/16 ADC step
DC_TOL = 48
DC_HOLD_WORDS = 3
# the first words of the phase still carry the estimate of the phase before
DC_SKIP = 5
DC_MIN_HELD = 20


def signed(v, w):
    return v - (1 << w) if v >= 1 << (w - 1) else v


def unpack(hexword):
    v = int(hexword, 16)
    re = np.zeros(SPC, dtype=int)
    im = np.zeros(SPC, dtype=int)
    for j in range(SPC):
        re[j] = signed((v >> (2 * SAMP_W * j)) & 0xFFF, SAMP_W)
        im[j] = signed((v >> (2 * SAMP_W * j + SAMP_W)) & 0xFFF, SAMP_W)
    return re, im


class Result:
    def __init__(self):
        self.fail = False

    def report(self, ok, text):
        self.fail |= not ok
        print(f"{text} {'ok' if ok else 'FAIL'}")


def longest_run(flags):
    best = run = 0
    for flag in flags:
        run = run + 1 if flag else 0
        best = max(best, run)
    return best


def words(pol, start, count):
    re = np.array([pol[w][0] for w in range(start, start + count)])
    im = np.array([pol[w][1] for w in range(start, start + count)])
    return re, im


def project(re, im, pattern_i, pattern_q):
    # q and k read from orthogonal lanes, each row one word
    scale_i = np.sum(re * pattern_i, axis=1)
    k = -np.sum(im * pattern_i, axis=1) / scale_i
    q = np.sum(im * pattern_q, axis=1) / scale_i
    return q, k


def check_coef(pols, result):
    start = gen.phase_start("coef") + gen.phase_words("coef") - gen.HOLD
    for name, pol, sign in (("x", pols[0], 1), ("y", pols[1], -1)):
        re, im = words(pol, start, gen.HOLD)
        power = np.mean(re.astype(float) ** 2 + im.astype(float) ** 2) / ONE ** 2
        pair = np.max(np.abs(im - sign * re))
        result.report(abs(power - 1) <= POWER_LIMIT and pair <= PAIR_LSB,
                      f"coef {name}: power {power:.4f}, largest |Q {'-' if sign > 0 else '+'} I| {pair} LSB")

    start = gen.phase_start("coef_probe") + gen.PROBE_SKIP
    count = gen.PROBE_CHECK
    for name, pol, limit in (("x", pols[0], K_LIMIT), ("y", pols[1], -K_LIMIT)):
        re, im = words(pol, start, count)
        q, k = project(re, im, EVEN_ODD, PAIRS)
        # Q equal to I balances at q = 1 + |k|
        error = max(np.max(np.abs(k - limit)), np.max(np.abs(q - 1 - K_LIMIT)) / (1 + K_LIMIT))
        result.report(error <= COEF_LIMIT,
                      f"k {name} at {limit:+.0f}: read {k.min():.4f} to {k.max():.4f}, q {q.min():.4f} to {q.max():.4f}")


def check_qgain(pols, result):
    start = gen.phase_start("qgain") + gen.phase_words("qgain") - gen.HOLD
    cases = (("x", pols[0], Q_MAX, 64 / 8), ("y", pols[1], Q_MIN, 8 / 64))
    for name, pol, limit, amplitude_ratio in cases:
        re, im = words(pol, start, gen.HOLD)
        q, k = project(re, im, EVEN_ODD, PAIRS)
        q *= amplitude_ratio
        power = np.mean(re.astype(float) ** 2 + im.astype(float) ** 2) / ONE ** 2
        error = np.max(np.abs(q / limit - 1))
        result.report(error <= COEF_LIMIT and abs(power - 1) <= POWER_LIMIT,
                      f"q {name} at {limit}: read {q.min():.4f} to {q.max():.4f}, k within {np.max(np.abs(k)):.4f}, "
                      f"power {power:.4f}")


def check_gain_max(pols, result):
    start = gen.phase_start("gain_max") + gen.phase_words("gain_max") - gen.HOLD
    re, im = words(pols[0], start, gen.HOLD)
    # one ADC step times the largest gain saturates the output
    expect = np.clip(np.round(SPARSE * GAIN_MAX * ONE), -SAMP_MAX - 1, SAMP_MAX).astype(int)
    errors = np.sum(re != expect) + np.sum(np.abs(im) > 1)
    result.report(errors == 0, f"gain x at maximum: {errors} samples off in {gen.HOLD} words")
    re, im = words(pols[1], start, gen.HOLD)
    errors = np.count_nonzero(re) + np.count_nonzero(im)
    result.report(errors == 0, f"y without input: {errors} nonzero samples")


def check_gain_min(pols, result):
    # the first word still holds the last sample of the phase before
    start = gen.phase_start("gain_min") + 1
    re, _ = words(pols[0], start, gen.phase_words("gain_min") - 1)
    level = np.abs(re).min(axis=1)
    # 127 ADC steps at a gain of 16 LSB give 15.875, rounded to 16
    expect = int(np.floor(127 * GAIN_MIN * ONE + 0.5))
    held = level == expect
    longest = longest_run(held)
    result.report(level.min() == expect and longest >= 2,
                  f"gain x at minimum: smallest output {level.min()} LSB (expected {expect}), "
                  f"{int(held.sum())} words at it, longest hold {longest} words")


def check_dc(pols, result, lanes, shifts):
    start = gen.phase_start("dc")
    count = gen.phase_words("dc")
    model = gen.dc_model(lanes[2], shifts)[start:start + count]
    re, _ = words(pols[1], start, count)
    high = re[:, EVEN_ODD > 0]
    low = re[:, EVEN_ODD < 0]
    usable = (np.abs(high).max(axis=1) < SAMP_MAX) & (np.abs(low).max(axis=1) < SAMP_MAX)
    usable &= np.abs(high[:, 0] - low[:, 0]) >= 64
    usable[:DC_SKIP] = False
    # both levels see the same gain and estimate, so their outputs give the estimate
    level_high = 16 * gen.DC_HIGH
    level_low = 16 * gen.DC_LOW
    span = np.where(usable, low[:, 0] - high[:, 0], 1)
    dc = np.where(usable, (low[:, 0] * level_high - high[:, 0] * level_low) / span, 0.0)
    beyond = np.sum(usable & ((dc > DC_MAX + DC_TOL) | (dc < DC_MIN - DC_TOL)))
    at_max = usable & (np.abs(dc - DC_MAX) <= DC_TOL)
    at_min = usable & (np.abs(dc - DC_MIN) <= DC_TOL)

    model_max = int(np.sum(model == DC_MAX))
    model_min = int(np.sum(model == DC_MIN))
    agree = np.sum(usable & (np.abs(dc - model) <= DC_TOL))
    print(f"dc model: {model_max} words at the upper limit, {model_min} at the lower, "
          f"longest holds {longest_run(model == DC_MAX)} and {longest_run(model == DC_MIN)} words")
    print(f"dc read back: {int(usable.sum())} usable words, {agree} within {DC_TOL} of the model word by word")
    ok = (beyond == 0 and agree == usable.sum() and at_max.sum() >= DC_MIN_HELD and at_min.sum() >= DC_MIN_HELD
          and longest_run(at_max) >= DC_HOLD_WORDS and longest_run(at_min) >= DC_HOLD_WORDS)
    result.report(ok, f"dc yi: {int(at_max.sum())} words at {DC_MAX} (longest {longest_run(at_max)}), "
                      f"{int(at_min.sum())} at {DC_MIN} (longest {longest_run(at_min)}), {beyond} beyond the range")


def main(out):
    lanes, shifts = gen.stimulus()
    lines = open(f"{out}/out.hex").read().split()
    total = len(lines) // 2
    result = Result()
    result.report(total == len(shifts), f"output words {total} of {len(shifts)}")
    if total != len(shifts):
        print("FAIL ic_limits check")
        sys.exit(1)
    pols = [[unpack(lines[2 * w + p]) for w in range(total)] for p in range(2)]

    check_coef(pols, result)
    check_qgain(pols, result)
    check_gain_max(pols, result)
    check_gain_min(pols, result)
    check_dc(pols, result, lanes, shifts)

    print("FAIL ic_limits check" if result.fail else "PASS ic_limits check")
    sys.exit(1 if result.fail else 0)


if __name__ == "__main__":
    main(sys.argv[1])
