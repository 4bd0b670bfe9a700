#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "cpr_bps"))
from cpr_model import Config, FMT_QPSK, TAG_PILOT, run  # noqa: E402
from stimulus import framing, pack, pack_complex, quantize, symbols  # noqa: E402

LANES = 32
SF_WORDS = 64
TRAIN_WORDS = 2


def make(rng, words, esn0, pilot_k, jump_at=None, jump=0.0, pols=(0,), same=False, scramble=None):
    tag, sof = framing(words, LANES, sf_words=SF_WORDS, train_words=TRAIN_WORDS, pilot_k=pilot_k)
    tx_x, ref_x = symbols(rng, FMT_QPSK, tag)
    tx_y, ref_y = symbols(rng, FMT_QPSK, tag)
    n = tx_x.size
    theta = [np.full(n, 0.2), np.full(n, 0.2)]
    if jump_at is not None:
        for pol in pols:
            theta[pol][jump_at:] += jump
    if scramble is not None:
        first, last = scramble
        for pol in (0, 1):
            theta[pol][first:last] = rng.uniform(-np.pi, np.pi, last - first)
    sigma = np.sqrt(10 ** (-esn0 / 10) / 2)
    noise_x = sigma * (rng.normal(size=n) + 1j * rng.normal(size=n))
    noise_y = sigma * (rng.normal(size=n) + 1j * rng.normal(size=n))
    # identical polarizations make both declare a slip on the same clock
    if same:
        tx_y, ref_y, noise_y = tx_x, ref_x, noise_x
    rx_x = tx_x.reshape(-1) * np.exp(1j * theta[0]) + noise_x
    rx_y = tx_y.reshape(-1) * np.exp(1j * theta[1]) + noise_y
    rx_x = rx_x.reshape(tx_x.shape)
    rx_y = rx_y.reshape(tx_y.shape)
    rx_x[0] = 0
    rx_y[0] = 0
    xr, xi = quantize(rx_x)
    yr, yi = quantize(rx_y)
    return dict(tag=tag, sof=sof, tx_x=tx_x, tx_y=tx_y, ref_x=ref_x, ref_y=ref_y, xr=xr, xi=xi, yr=yr, yi=yi)


def write(out, index, d, res, extra):
    cdir = out / f"case{index}"
    cdir.mkdir(parents=True, exist_ok=True)
    words = d["tag"].shape[0]
    zeros = np.zeros((words, LANES), dtype=np.int64)
    window = int(extra.get("window", 16))
    (cdir / "cfg.txt").write_text(f"{words} {FMT_QPSK} 16 {window} 4 4096 1\n")
    (cdir / "x.hex").write_text("\n".join(pack_complex(d["xr"], d["xi"], 12)) + "\n")
    (cdir / "y.hex").write_text("\n".join(pack_complex(d["yr"], d["yi"], 12)) + "\n")
    (cdir / "tag.hex").write_text("\n".join(pack(d["tag"], 2)) + "\n")
    (cdir / "refx.hex").write_text("\n".join(pack(d["ref_x"], 2)) + "\n")
    (cdir / "refy.hex").write_text("\n".join(pack(d["ref_y"], 2)) + "\n")
    (cdir / "ncox.hex").write_text("\n".join(pack(zeros, 16)) + "\n")
    (cdir / "ncoy.hex").write_text("\n".join(pack(zeros, 16)) + "\n")
    (cdir / "sof.hex").write_text("\n".join(format(int(v), "x") for v in d["sof"]) + "\n")
    (cdir / "gap.hex").write_text("\n".join("0" for _ in range(words)) + "\n")
    (cdir / "ctl.hex").write_text("\n".join(format(FMT_QPSK, "x") for _ in range(words)) + "\n")
    for pol, name in ((0, "expx"), (1, "expy")):
        r = res[pol]
        (cdir / f"{name}.hex").write_text("\n".join(pack_complex(r["out_re"], r["out_im"], 12)) + "\n")
    np.savez(cdir / "model.npz", tx_x=d["tx_x"], tx_y=d["tx_y"], tag=d["tag"],
             out_x=res[0]["out_re"] + 1j * res[0]["out_im"], out_y=res[1]["out_re"] + 1j * res[1]["out_im"],
             events_x=np.array(res[0]["events"]).reshape(-1, 2), events_y=np.array(res[1]["events"]).reshape(-1, 2),
             slips=np.array([res[0]["slips"], res[1]["slips"]]), q_x=res[0]["q"], q_y=res[1]["q"], **extra)


def main():
    out = Path(sys.argv[1])
    rng = np.random.default_rng(61)
    cfg = Config(LANES, FMT_QPSK, 16, 16, slip_m=4)

    # long run at the QPSK BER 1e-2 point, no phase noise, widest window
    long_cfg = Config(LANES, FMT_QPSK, 16, 32, slip_m=4)
    d = make(rng, 3000, 7.3, 32)
    write(out, 0, d, run(long_cfg, d["xr"], d["xi"], d["yr"], d["yi"], d["tag"], d["ref_x"], d["ref_y"]),
          dict(jump_at=-1, window=32))

    # a phase jump in the payload that the unwrap follows the wrong way; the
    # angle is picked from the model so that an unwrap step causes the slip
    chosen = None
    for angle in np.arange(46, 60, 2):
        for offset in range(0, 4):
            jump_at = 20 * LANES + 13 + offset
            d = make(np.random.default_rng(400 + offset), 80, 12.0, 32, jump_at, np.deg2rad(angle))
            res = run(cfg, d["xr"], d["xi"], d["yr"], d["yi"], d["tag"], d["ref_x"], d["ref_y"])
            ev = res[0]["events"]
            steps = np.nonzero(np.diff(res[0]["q"].reshape(-1)) % 4)[0] + 1
            if len(ev) == 1 and res[0]["slips"] == 1 and ev[0][0] in steps and abs(ev[0][0] - jump_at) < 24:
                chosen = (angle, offset, jump_at, d, res)
                break
        if chosen:
            break
    angle, offset, jump_at, d, res = chosen
    chosen_payload = (angle, offset, jump_at)
    write(out, 1, d, res, dict(jump_at=jump_at, angle=angle))

    # the same kind of slip just after the last pilot of a superframe, so that
    # only the next training can reveal it
    tag, _ = framing(140, LANES, sf_words=SF_WORDS, train_words=TRAIN_WORDS, pilot_k=48)
    flat = tag.reshape(-1)
    sf_end = (1 + SF_WORDS) * LANES
    last_pilot = max(i for i in range(LANES, sf_end) if flat[i] == TAG_PILOT)
    chosen = None
    for angle in np.arange(46, 60, 2):
        for offset in range(1, 5):
            jump_at = last_pilot + offset
            d = make(np.random.default_rng(700 + offset), 140, 12.0, 48, jump_at, np.deg2rad(angle))
            res = run(cfg, d["xr"], d["xi"], d["yr"], d["yi"], d["tag"], d["ref_x"], d["ref_y"])
            ev = res[0]["events"]
            steps = np.nonzero(np.diff(res[0]["q"].reshape(-1)) % 4)[0] + 1
            if len(ev) == 1 and res[0]["slips"] == 1 and ev[0][0] in steps and last_pilot < ev[0][0] < sf_end:
                chosen = (angle, jump_at, d, res)
                break
        if chosen:
            break
    angle, jump_at, d, res = chosen
    write(out, 2, d, res, dict(jump_at=jump_at, angle=angle, last_pilot=last_pilot))

    # the case 1 slip moved to Y by swapping the streams, then on both
    # polarizations in the same clock
    angle, offset, jump_at = chosen_payload
    for index, pols, same in ((3, (0,), False), (4, (0, 1), True)):
        d = make(np.random.default_rng(400 + offset), 80, 12.0, 32, jump_at, np.deg2rad(angle), pols, same)
        if index == 3:
            d["xr"], d["xi"], d["yr"], d["yi"] = d["yr"], d["yi"], d["xr"], d["xi"]
            d["tx_x"], d["tx_y"] = d["tx_y"], d["tx_x"]
            d["ref_x"], d["ref_y"] = d["ref_y"], d["ref_x"]
        res = run(cfg, d["xr"], d["xi"], d["yr"], d["yi"], d["tag"], d["ref_x"], d["ref_y"])
        write(out, index, d, res, dict(jump_at=jump_at, angle=angle, slip_pol=1 if index == 3 else 2))

    # a stretch of random carrier phase with a pilot every 16 symbols, where
    # nearly every decision of the anchor is an event
    first, last = 40 * LANES, 160 * LANES
    d = make(np.random.default_rng(901), 200, 12.0, 16, scramble=(first, last))
    res = run(cfg, d["xr"], d["xi"], d["yr"], d["yi"], d["tag"], d["ref_x"], d["ref_y"])
    write(out, 5, d, res, dict(scramble_first=first, scramble_last=last, window=16))


if __name__ == "__main__":
    main()
