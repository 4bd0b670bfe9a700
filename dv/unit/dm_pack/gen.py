#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from dm_model import (FMT_QAM16, FMT_QAM64, FMT_QPSK, GRAY, LEVELS, TAG_PAYLOAD, TAG_PILOT,  # noqa: E402
                      TAG_TRAIN, Stream, simulate)

LANES = 32
NORM = {FMT_QPSK: np.sqrt(2.0), FMT_QAM16: np.sqrt(10.0), FMT_QAM64: np.sqrt(42.0)}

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


def pack(values, width):
    mask = (1 << width) - 1
    acc = 0
    for i, v in enumerate(values):
        acc |= (int(v) & mask) << (width * i)
    return format(acc, "x")


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(7)
    stream = Stream(LANES)
    lines = {k: [] for k in ("x", "y", "tag", "refx", "refy", "ctl")}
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
            tag = np.full(LANES, TAG_PAYLOAD)
            if w < TRAIN_WORDS:
                tag[:] = TAG_TRAIN
            else:
                p = (w - TRAIN_WORDS) * LANES + np.arange(LANES)
                tag[p % pilot_k == 0] = TAG_PILOT
            syms = []
            refs = []
            for _ in range(2):
                lv = LEVELS[fmt]
                li = rng.integers(0, lv, LANES)
                lq = rng.integers(0, lv, LANES)
                data = ((2 * li - lv + 1) + 1j * (2 * lq - lv + 1)) / NORM[fmt]
                ref = rng.integers(0, 4, LANES)
                known = ((1 - 2 * (ref & 1)) + 1j * (1 - 2 * (ref >> 1 & 1))) / np.sqrt(2)
                if acquiring and not (last_acquiring and w >= ANCHOR_WORD):
                    known = known * 1j
                v = np.where(tag == TAG_PAYLOAD, data, known)
                v = v + sigma * (rng.normal(size=LANES) + 1j * rng.normal(size=LANES))
                q = np.clip(np.round(v.real * 512), -2048, 2047) + 1j * np.clip(np.round(v.imag * 512), -2048, 2047)
                syms.append(q)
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
            inter = lambda c: [int(c[i // 2].real) if i % 2 == 0 else int(c[i // 2].imag) for i in range(2 * LANES)]
            lines["x"].append(pack(inter(syms[0]), 12))
            lines["y"].append(pack(inter(syms[1]), 12))
            lines["tag"].append(pack(tag, 2))
            lines["refx"].append(pack(refs[0], 2))
            lines["refy"].append(pack(refs[1], 2))
            ctl.append((valid | sof << 1 | epoch << 2 | en << 5, fmt))
            clock += 1
    # the register side switches cfg_format well ahead of the word that
    # carries the new epoch, so words in flight must keep the format of theirs
    for c, (bits, fmt) in enumerate(ctl):
        shown = ctl[min(c + FORMAT_LEAD, len(ctl) - 1)][1]
        lines["ctl"].append(format(bits | shown << 3, "x"))
    result = simulate(stream)
    for k, v in lines.items():
        (out / f"{k}.hex").write_text("\n".join(v) + "\n")
    words = result["words"]
    (out / "expword.hex").write_text("\n".join(pack(w, 8) for _, w in words) + "\n")
    (out / "expsof.hex").write_text("\n".join(str(int(f)) for f, _ in words) + "\n")
    (out / "cfg.txt").write_text(f"{clock} {len(words)}\n")
    # words of the first two superframes after the enable rose, with their LLR count and format
    clean = {sf + k for sf, plan in enumerate(PLAN) if sf > 0 and PLAN[sf - 1][3] and not plan[3] for k in (0, 1)}
    (out / "clean_words.txt").write_text("".join(
        f"{i} {used} {sf} {PLAN[sf][0]}\n" for i, (sf, used) in enumerate(result["origin"]) if sf in clean))
    (out / "rises.txt").write_text("".join(f"{a} {b} {e}\n" for a, b, e in rises))
    np.savez(out / "model.npz", noise=result["noise"], bits=np.array(result["bits"]), errs=np.array(result["errs"]))


if __name__ == "__main__":
    main()
