#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "dm_pack"))
from dm_model import FMT_QAM16, FMT_QAM64, FMT_QPSK, LEVELS, TAG_PAYLOAD, ZERO_METRICS, Stream, simulate  # noqa: E402
from dm_vectors import (HEX_FILES, NORM, add_word, draw_parts, pack, quantize, word_tags,  # noqa: E402
                        write_vectors)

LANES = 32
SF_WORDS = 64
TRAIN_WORDS = 2

# superframes of one format and link each: Es/N0 dB, pilot spacing, MMSE gain on the symbols, payload
# parts placed around the decision boundaries
PLAN = [
    (FMT_QAM64, 30.0, 16, False, True), (FMT_QAM64, 30.0, 16, False, True), (FMT_QAM64, 30.0, 16, False, True),
    (FMT_QAM16, 30.0, 16, False, True), (FMT_QAM16, 30.0, 16, False, True),
    (FMT_QPSK, 30.0, 16, False, True), (FMT_QPSK, 30.0, 16, False, True),
    *[(FMT_QPSK, 9.0, 16, True, False)] * 16, *[(FMT_QPSK, 8.0, 16, True, False)] * 16,
    (FMT_QAM16, 15.0, 16, True, False), (FMT_QAM16, 15.0, 16, True, False), (FMT_QAM16, 15.0, 16, True, False),
    (FMT_QAM64, 21.0, 16, True, False), (FMT_QAM64, 21.0, 16, True, False), (FMT_QAM64, 21.0, 16, True, False),
]
EN_FIRST = 8
FORMAT_LEAD = 30


def boundary_parts(fmt, rng, count):
    """Parts within 3 LSB of a decision boundary of the format (even multiples of a), in 2^-9."""
    edges = np.arange(-(LEVELS[fmt] - 2), LEVELS[fmt] - 1, 2) / NORM[fmt]
    return np.round(rng.choice(edges, count) * 512) + rng.integers(-3, 4, count)


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(11)
    stream = Stream(LANES)
    clean = Stream(LANES)
    lines = {k: [] for k in HEX_FILES}
    ctl = []
    epoch = 0
    fmt_prev = None
    clock = 0
    for sf, (fmt, esn0, pilot_k, mmse, edges) in enumerate(PLAN):
        if fmt != fmt_prev:
            epoch ^= 1
            fmt_prev = fmt
        noise = 10 ** (-esn0 / 10)
        sigma = np.sqrt(noise / 2)
        scale = 1 / (1 + noise) if mmse else 1.0
        new_link = sf == 0 or PLAN[sf - 1][:4] != PLAN[sf][:4]
        for w in range(SF_WORDS):
            tag = word_tags(w, LANES, TRAIN_WORDS, pilot_k)
            syms = []
            levels = []
            refs = []
            for _ in range(2):
                data, known, ref = draw_parts(rng, fmt, LANES)
                v = np.where(tag == TAG_PAYLOAD, data, known)
                v = scale * (v + sigma * (rng.normal(size=LANES) + 1j * rng.normal(size=LANES)))
                q = quantize(v)
                if edges and w >= TRAIN_WORDS:
                    # every fourth payload symbol has its in-phase part on or next to a boundary
                    pick = (tag == TAG_PAYLOAD) & (np.arange(LANES) % 4 == 1)
                    q = np.where(pick, boundary_parts(fmt, rng, LANES) + 1j * q.imag, q)
                syms.append(q)
                exact = np.where(tag == TAG_PAYLOAD, data, known)
                levels.append(np.round(exact.real * 512) + 1j * np.round(exact.imag * 512))
                refs.append(np.where(tag == TAG_PAYLOAD, 0, ref))
            # the enable drops at the start of each link, which restarts the estimate
            en = int(clock >= EN_FIRST and not (new_link and w < 4))
            sof = int(w == 0)
            row = dict(valid=1, sof=sof, fmt=fmt, tag=tag, ref_x=refs[0], ref_y=refs[1], en=en, frame=sf)
            stream.add(x=syms[0], y=syms[1], **row)
            clean.add(x=levels[0], y=levels[1], **row)
            add_word(lines, syms, tag, refs)
            ctl.append((1 | sof << 1 | epoch << 2 | en << 5, fmt))
            clock += 1
    result = simulate(stream)
    ties = list(ZERO_METRICS)
    sent = simulate(clean)
    write_vectors(out, lines, ctl, result, clock, FORMAT_LEAD)
    # per word: superframe, LLRs used, and the sent bits as signs of the noiseless LLRs
    (out / "words.txt").write_text("".join(
        f"{sf} {used} {pack([int(v < 0) for v in sw[1]], 1)}\n"
        for (sf, used), sw in zip(result["origin"], sent["words"])))
    (out / "plan.txt").write_text("".join(f"{f} {e} {int(m)} {int(b)}\n" for f, e, _, m, b in PLAN))
    (out / "sf_start.txt").write_text("".join(f"{sf * SF_WORDS}\n" for sf in range(len(PLAN))))
    np.savez(out / "model.npz", noise=result["noise"], power=result["power"], bits=np.array(result["bits"]),
             errs=np.array(result["errs"]), ties=np.array(ties))


if __name__ == "__main__":
    main()
