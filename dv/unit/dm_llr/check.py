#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dm_pack"))
from dm_vectors import check_monitor  # noqa: E402

SF_WORDS = 64


def expected_mean(noise):
    """Mean LLR toward the sent QPSK bit for unit symbols with noise variance noise, as the decoder model reads it."""
    scale = 8 / (max(noise, 1) / 65536)
    sigma = np.sqrt(noise / 65536)
    z = np.arange(-4000, 4001) / 500
    weight = np.exp(-0.5 * z * z)
    return np.sum(weight * np.clip(np.round(scale * (1 + sigma * z)), -128, 127)) / np.sum(weight)


def main():
    out = Path(sys.argv[1])
    model = np.load(out / "model.npz")
    mon = np.array([list(map(int, l.split())) for l in (out / "monitor.txt").read_text().split("\n") if l])
    plan = [l.split() for l in (out / "plan.txt").read_text().split("\n") if l]
    errors = check_monitor(mon, model)

    # parts on a boundary and metrics that round to zero must both occur
    exact, rounded = model["ties"]
    print(f"metrics of exactly zero {exact}, other metrics that round to zero {rounded}")
    if exact < 100 or rounded < 100:
        errors += 1

    # no payload LLR may be zero, and the signs give the bit errors
    words = [l.split()[1] for l in (out / "llr_out.hex").read_text().split("\n") if l]
    info = [l.split() for l in (out / "words.txt").read_text().split("\n") if l]
    if len(words) != len(info):
        print(f"{len(words)} words against {len(info)} expected")
        errors += 1
    per_frame = {}
    zeros = 0
    for word, (frame, used, sent) in zip(words, info):
        value = int(word, 16)
        bits = int(sent, 16)
        llrs = np.array([(value >> (8 * k) & 0xFF) - ((value >> (8 * k) & 0x80) << 1) for k in range(int(used))])
        sign = np.array([1 - 2 * (bits >> k & 1) for k in range(int(used))])
        zeros += int(np.sum(llrs == 0))
        toward, wrong, count = per_frame.get(int(frame), (0, 0, 0))
        per_frame[int(frame)] = (toward + int(np.sum(llrs * sign)), wrong + int(np.sum(llrs * sign <= 0)), count + len(llrs))
    print(f"zero payload LLRs {zeros}")
    if zeros:
        errors += 1

    # the estimate and the LLR scale on the MMSE-scaled links, over all but the first superframe of each link
    frames = {}
    for sf, (fmt, esn0, mmse, _) in enumerate(plan):
        frames.setdefault((int(fmt), float(esn0), int(mmse)), []).append(sf)
    for (fmt, esn0, mmse), sfs in frames.items():
        if not mmse:
            continue
        last = sfs[1:]
        window = mon[last[0] * SF_WORDS:(last[-1] + 1) * SF_WORDS, 0]
        estimate = 10 * np.log10(65536 / np.mean(window))
        toward = sum(per_frame.get(sf, (0, 0, 0))[0] for sf in last)
        wrong = sum(per_frame.get(sf, (0, 0, 0))[1] for sf in last)
        count = sum(per_frame.get(sf, (0, 0, 0))[2] for sf in last)
        text = f"format {fmt} at {esn0} dB with the MMSE gain: dm_snr {estimate:.2f} dB"
        if fmt == 0 and abs(estimate - esn0) > 0.25:
            errors += 1
        if fmt == 0 and count:
            measured = toward / count
            expected = np.mean([expected_mean(int(v)) for v in window])
            text += f", mean LLR toward the sent bit {measured:.1f} against {expected:.1f}"
            if abs(measured - expected) > 0.05 * expected:
                errors += 1
        print(text + f", {wrong} of {count} bits wrong")
    print("PASS" if errors == 0 else "FAIL")
    return 0 if errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
