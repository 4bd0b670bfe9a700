#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from dm_model import BITS, GRAY, gain_of, level_scale_of, symbol_llrs  # noqa: E402
from dm_vectors import NORM, check_monitor  # noqa: E402

def maxlog_error(rng):
    """Largest gap, in LSB, between the fixed-point LLRs and a floating max-log demapper."""
    worst = 0.0
    for fmt in (0, 1, 2):
        levels = np.array(sorted(GRAY[fmt].values())) / NORM[fmt]
        labels = {v / NORM[fmt]: k for k, v in GRAY[fmt].items()}
        for noise in (3000, 12000, 700):
            gain = gain_of(noise, fmt)
            scale = level_scale_of(noise, fmt)
            n0 = (1 << 24) / NORM[fmt] ** 2 / gain / 256 / 256
            for _ in range(300):
                y = rng.uniform(-1.3, 1.3)
                code = int(np.clip(np.round(y * 512), -2048, 2047))
                got = symbol_llrs(code, 0, fmt, gain, scale)[: BITS[fmt]]
                yq = code / 512 * (1 + noise / 65536)
                for b in range(BITS[fmt]):
                    d = {0: [], 1: []}
                    for lv in levels:
                        d[(labels[lv] >> (BITS[fmt] - 1 - b)) & 1].append((yq - lv) ** 2)
                    want = 4 * (min(d[1]) - min(d[0])) / n0
                    if abs(want) < 120:
                        worst = max(worst, abs(got[b] - want))
    return worst


def main():
    out = Path(sys.argv[1])
    model = np.load(out / "model.npz")
    rows = [list(map(int, l.split())) for l in (out / "monitor.txt").read_text().split("\n") if l]
    mon = np.array(rows)
    errors = check_monitor(mon, model)
    print(f"final dm_snr {mon[-1, 0]}, pilot bit errors {model['errs'].sum()} of {model['bits'].sum()}")

    # after the enable rises on a clean link the estimate follows that link within a superframe
    for line in (out / "rises.txt").read_text().split("\n"):
        if not line:
            continue
        first, last, esn0 = line.split()
        link = 65536 * 10 ** (-float(esn0) / 10)
        window = mon[int(first) + 24:int(last), 0]
        worst = np.max(np.abs(10 * np.log10(np.maximum(window, 1) / link)))
        print(f"dm_snr after the enable rose at clock {first}: at most {worst:.2f} dB from the link")
        if worst > 3.0:
            errors += 1

    # After the rise the LLRs carry the gain of the clean link at once: no zero LLR in the 64QAM payload, whose
    # parts lie far from every decision boundary, and the mean |LLR| of the first superframe within 10 % of
    # the second.
    words = [l.split()[1] for l in (out / "llr_out.hex").read_text().split("\n") if l]
    zeros = 0
    checked = 0
    magnitude = {}
    for line in (out / "clean_words.txt").read_text().split("\n"):
        if not line:
            continue
        index, used, frame, fmt = map(int, line.split())
        if index >= len(words):
            continue
        value = int(words[index], 16)
        llrs = [(value >> (8 * k) & 0xFF) - ((value >> (8 * k) & 0x80) << 1) for k in range(used)]
        total, count = magnitude.get(frame, (0, 0))
        magnitude[frame] = (total + sum(abs(v) for v in llrs), count + used)
        if fmt == 2:
            zeros += llrs.count(0)
            checked += used
    print(f"zero LLRs in the clean 64QAM payload: {zeros} of {checked}")
    if zeros or not checked:
        errors += 1
    frames = sorted(magnitude)
    for first, second in zip(frames[0::2], frames[1::2]):
        means = [magnitude[f][0] / magnitude[f][1] for f in (first, second)]
        print(f"mean |LLR| of the first two superframes after a rise: {means[0]:.1f} and {means[1]:.1f}")
        if abs(means[0] - means[1]) > 0.1 * means[1]:
            errors += 1

    # the model's arithmetic against a floating-point max-log demapper
    worst = maxlog_error(np.random.default_rng(3))
    print(f"fixed-point LLR against floating max-log: worst {worst:.2f} LSB")
    if worst > 2.0:
        errors += 1
    print("PASS" if errors == 0 else "FAIL")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
