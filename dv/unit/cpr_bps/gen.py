#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from cpr_model import Config, FMT_QAM16, FMT_QAM64, FMT_QPSK, run  # noqa: E402
from stimulus import channel, framing, pack, pack_complex, quantize, symbols  # noqa: E402

LANES = 32

# format, angles, window, words, Es/N0 dB, phase ramp per symbol, phase noise step, pilot K, gaps,
# phase error bound, lock expected at the end
CASES = [
    (FMT_QPSK, 32, 16, 420, 12.0, 2.0e-3, 4.0e-3, 32, True, 4096, 1),
    (FMT_QPSK, 8, 32, 420, 12.0, -3.0e-3, 4.0e-3, 48, False, 4096, 1),
    (FMT_QAM16, 24, 20, 420, 20.0, 1.0e-3, 1.5e-3, 16, True, 4096, 1),
    (FMT_QAM64, 31, 32, 420, 26.0, 5.0e-4, 5.0e-4, 64, False, 4096, 1),
    (FMT_QPSK, 32, 16, 160, 12.0, 1.0e-3, 2.0e-3, 32, False, 512, 0),
]
# a change from QPSK to 16QAM at the superframe start of word SWITCH_WORD, with
# the new format presented FORMAT_LEAD words ahead of its epoch
SWITCH_CASE = (FMT_QPSK, 16, 24, 320, 20.0, 1.0e-3, 1.5e-3, 32, True, 4096, 1)
SWITCH_WORD = 193
FORMAT_LEAD = 40


def write_case(out, index, case, rng, switch=False):
    fmt, angles, win, words, esn0, ramp, step, pilot_k, gaps, bound, lock = case
    cdir = out / f"case{index}"
    cdir.mkdir(parents=True, exist_ok=True)
    tag, sof = framing(words, LANES, sf_words=64, train_words=2, pilot_k=pilot_k)
    tx_x, ref_x = symbols(rng, fmt, tag)
    tx_y, ref_y = symbols(rng, fmt, tag)
    word_fmt = np.full(words, fmt)
    epoch = np.zeros(words, dtype=np.int64)
    shown = np.full(words, fmt)
    if switch:
        assert sof[SWITCH_WORD] and (tag[SWITCH_WORD] == 2).all()
        new_x, _ = symbols(rng, FMT_QAM16, tag)
        new_y, _ = symbols(rng, FMT_QAM16, tag)
        later = (np.arange(words) >= SWITCH_WORD)[:, None] & (tag == 0)
        tx_x = np.where(later, new_x, tx_x)
        tx_y = np.where(later, new_y, tx_y)
        word_fmt[SWITCH_WORD:] = FMT_QAM16
        epoch[SWITCH_WORD:] = 1
        shown[SWITCH_WORD - FORMAT_LEAD:] = FMT_QAM16
    rx_x, theta_x = channel(rng, tx_x, esn0, ramp, step, 0.3)
    rx_y, theta_y = channel(rng, tx_y, esn0, -ramp, step, -1.1)
    rx_x[0] = 0
    rx_y[0] = 0
    xr, xi = quantize(rx_x)
    yr, yi = quantize(rx_y)
    nco_x = rng.integers(0, 1 << 16, (words, LANES))
    nco_y = rng.integers(0, 1 << 16, (words, LANES))
    gap = np.zeros(words, dtype=np.int64)
    if gaps:
        gap[rng.integers(2, words - 2, 12)] = rng.integers(1, 4, 12)

    cfg = Config(LANES, word_fmt if switch else fmt, angles, win, slip_m=4)
    res = run(cfg, xr, xi, yr, yi, tag, ref_x, ref_y)

    (cdir / "cfg.txt").write_text(f"{words} {fmt} {angles} {win} 4 {bound} 1\n")
    (cdir / "x.hex").write_text("\n".join(pack_complex(xr, xi, 12)) + "\n")
    (cdir / "y.hex").write_text("\n".join(pack_complex(yr, yi, 12)) + "\n")
    (cdir / "tag.hex").write_text("\n".join(pack(tag, 2)) + "\n")
    (cdir / "refx.hex").write_text("\n".join(pack(ref_x, 2)) + "\n")
    (cdir / "refy.hex").write_text("\n".join(pack(ref_y, 2)) + "\n")
    (cdir / "ncox.hex").write_text("\n".join(pack(nco_x, 16)) + "\n")
    (cdir / "ncoy.hex").write_text("\n".join(pack(nco_y, 16)) + "\n")
    (cdir / "sof.hex").write_text("\n".join(format(int(v), "x") for v in sof) + "\n")
    (cdir / "gap.hex").write_text("\n".join(format(int(v), "x") for v in gap) + "\n")
    (cdir / "ctl.hex").write_text("\n".join(format(int(f | e << 2), "x") for f, e in zip(shown, epoch)) + "\n")
    for pol, name in ((0, "expx"), (1, "expy")):
        r = res[pol]
        (cdir / f"{name}.hex").write_text("\n".join(pack_complex(r["out_re"], r["out_im"], 12)) + "\n")
    np.savez(cdir / "model.npz", tx_x=tx_x, tx_y=tx_y, theta_x=theta_x, theta_y=theta_y, tag=tag,
             nco_x=nco_x, nco_y=nco_y, fmt=word_fmt, lock=lock, switch=SWITCH_WORD if switch else -1,
             rot_x=res[0]["rot_re"] + 1j * res[0]["rot_im"], rot_y=res[1]["rot_re"] + 1j * res[1]["rot_im"],
             phase_x=res[0]["phase"], phase_y=res[1]["phase"], q_x=res[0]["q"], q_y=res[1]["q"],
             out_x=res[0]["out_re"] + 1j * res[0]["out_im"], out_y=res[1]["out_re"] + 1j * res[1]["out_im"],
             slips=np.array([res[0]["slips"], res[1]["slips"]]),
             events=np.array([len(res[0]["events"]), len(res[1]["events"])]))


def main():
    out = Path(sys.argv[1])
    rng = np.random.default_rng(20261220)
    for index, case in enumerate(CASES):
        write_case(out, index, case, rng)
    write_case(out, len(CASES), SWITCH_CASE, rng, switch=True)


if __name__ == "__main__":
    main()
