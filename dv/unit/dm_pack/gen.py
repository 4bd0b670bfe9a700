#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from dm_model import FMT_QAM16, FMT_QAM64, FMT_QPSK, TAG_PAYLOAD, Stream, simulate  # noqa: E402
from dm_vectors import HEX_FILES, add_word, draw_parts, quantize, word_tags, write_vectors  # noqa: E402

LANES = 32

# superframes: format, pilot spacing, Es/N0 dB, acquisition; words per superframe and training words fixed
# Acquisition superframes have the enable low and the pilots a quarter turn from their reference, as before
# the phase anchor. In the last one the phase is anchored from word 32 on and the enable rises at word 48, as
# at the start of tracking, and the link then stays clean.
PLAN = [
    (FMT_QPSK, 16, 8.0, False), (FMT_QPSK, 16, 8.0, False), (FMT_QPSK, 256, 8.0, False),
    (FMT_QAM16, 256, 15.0, False), (FMT_QAM16, 16, 15.0, False), (FMT_QAM16, 37, 15.0, False),
    (FMT_QAM64, 16, 21.0, False), (FMT_QAM64, 256, 21.0, False), (FMT_QAM64, 100, 21.0, False),
    (FMT_QPSK, 16, 8.0, False), (FMT_QAM64, 16, 21.0, False), (FMT_QAM16, 256, 15.0, False),
    (FMT_QAM64, 16, 30.0, True), (FMT_QAM64, 16, 30.0, True), (FMT_QAM64, 16, 30.0, False),
    (FMT_QAM64, 100, 30.0, False), (FMT_QPSK, 32, 12.0, True), (FMT_QPSK, 32, 12.0, True),
    (FMT_QPSK, 32, 12.0, False), (FMT_QPSK, 32, 12.0, False),
]
SF_WORDS = 64
TRAIN_WORDS = 2
FORMAT_LEAD = 30
ANCHOR_WORD = 32
RISE_WORD = 48


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(7)
    stream = Stream(LANES)
    lines = {k: [] for k in HEX_FILES}
    ctl = []
    epoch = 0
    fmt_prev = None
    clock = 0
    en_off = (3 * SF_WORDS + 20, 5 * SF_WORDS + 7)
    en_first = 25
    rises = []
    for sf, (fmt, pilot_k, esn0, acquiring) in enumerate(PLAN):
        last_acquiring = acquiring and not PLAN[sf + 1][3]
        if fmt != fmt_prev:
            epoch ^= 1
            fmt_prev = fmt
        sigma = np.sqrt(10 ** (-esn0 / 10) / 2)
        for w in range(SF_WORDS):
            tag = word_tags(w, LANES, TRAIN_WORDS, pilot_k)
            syms = []
            refs = []
            for _ in range(2):
                data, known, ref = draw_parts(rng, fmt, LANES)
                if acquiring and not (last_acquiring and w >= ANCHOR_WORD):
                    known = known * 1j
                v = np.where(tag == TAG_PAYLOAD, data, known)
                v = v + sigma * (rng.normal(size=LANES) + 1j * rng.normal(size=LANES))
                syms.append(quantize(v))
                refs.append(np.where(tag == TAG_PAYLOAD, 0, ref))
            rising = last_acquiring and w >= RISE_WORD
            en = int(clock >= en_first and not (en_off[0] <= clock < en_off[1]) and (rising or not acquiring))
            if rising and w == RISE_WORD:
                rises.append((clock, clock + SF_WORDS, esn0))
            sof = int(w == 0)
            # a few idle clocks inside the payload
            valid = int(not (w in (20, 41) and sf % 3 == 1))
            stream.add(valid=valid, sof=sof, fmt=fmt, x=syms[0], y=syms[1], tag=tag, ref_x=refs[0],
                       ref_y=refs[1], en=en, frame=sf)
            add_word(lines, syms, tag, refs)
            ctl.append((valid | sof << 1 | epoch << 2 | en << 5, fmt))
            clock += 1
    result = simulate(stream)
    write_vectors(out, lines, ctl, result, clock, FORMAT_LEAD)
    # words of the first two superframes after the enable rose, with their LLR count and format
    clean = {sf + k for sf, plan in enumerate(PLAN) if sf > 0 and PLAN[sf - 1][3] and not plan[3] for k in (0, 1)}
    (out / "clean_words.txt").write_text("".join(
        f"{i} {used} {sf} {PLAN[sf][0]}\n" for i, (sf, used) in enumerate(result["origin"]) if sf in clean))
    (out / "rises.txt").write_text("".join(f"{a} {b} {e}\n" for a, b, e in rises))
    np.savez(out / "model.npz", noise=result["noise"], bits=np.array(result["bits"]), errs=np.array(result["errs"]))


if __name__ == "__main__":
    main()
