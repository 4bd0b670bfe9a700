#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

LANES = 32
LEVELS = {0: [362], 1: [162, 486], 2: [79, 237, 395, 553]}
EDGES = {0: [], 1: [324], 2: [158, 316, 474]}


def unpack(line):
    v = int(line, 16)
    out = np.zeros(LANES, dtype=complex)
    for i in range(LANES):
        re = (v >> (24 * i)) & 0xFFF
        im = (v >> (24 * i + 12)) & 0xFFF
        out[i] = (re - 4096 if re >= 2048 else re) + 1j * (im - 4096 if im >= 2048 else im)
    return out


def slice_axis(v, fmt, known):
    mag = np.abs(v)
    idx = np.zeros(v.shape, dtype=int)
    for e in EDGES[fmt]:
        idx += mag >= e
    lev = np.array(LEVELS[fmt])[idx]
    lev = np.where(known, 362, lev)
    return np.where(v < 0, -lev, lev)


def check_pherr(cdir, m, summary, words):
    bound = int((cdir / "cfg.txt").read_text().split()[5])
    pilot = m["tag"] == 1
    expected = np.zeros(len(m["tag"]), dtype=int)
    near = np.zeros(len(m["tag"]), dtype=bool)
    for out, tx in ((m["out_x"], m["tx_x"]), (m["out_y"], m["tx_y"])):
        turns = np.round(np.angle(out * np.conj(tx)) / (2 * np.pi) * 65536)
        expected += np.sum(pilot & (np.abs(turns) > bound), axis=1)
        near |= np.any(pilot & (np.abs(np.abs(turns) - bound) < 24), axis=1)
    got = np.zeros(words + 400, dtype=int)
    for line in (cdir / "pherr.txt").read_text().split("\n"):
        if line:
            clock, num = (int(v) for v in line.split())
            got[clock] += num
    # the count follows its word by a fixed number of clocks without gaps
    span = range(10, min(words, len(expected)) - 5)
    best = max(range(20, 160), key=lambda lag: sum(got[w + lag] == expected[w] for w in span))
    bad = [w for w in span if got[w + best] != expected[w] and not near[w]]
    print(f"{cdir.name}: pilots over bound {int(summary[3])}, model {int(expected[list(span)].sum())} "
          f"in the compared words, latency {best}, mismatched words {len(bad)}")
    return 1 if bad or expected[list(span)].sum() == 0 and bound < 1024 else 0


def check_case(cdir):
    m = np.load(cdir / "model.npz")
    fmt = m["fmt"]
    known = m["tag"] != 0
    errors = 0
    lines = [l for l in (cdir / "dd_out.hex").read_text().split("\n") if l]
    worst = 0
    for pol, (rot, phase, nco) in enumerate(((m["rot_x"], m["phase_x"], m["nco_x"]),
                                             (m["rot_y"], m["phase_y"], m["nco_y"]))):
        for w, line in enumerate(lines):
            if w == 0:
                continue
            got = unpack(line.split()[pol])
            d = slice_axis(rot[w].real, int(fmt[w]), known[w]) + 1j * slice_axis(rot[w].imag, int(fmt[w]), known[w])
            want = d * np.exp(2j * np.pi * ((phase[w] + nco[w]) % 65536) / 65536)
            err = np.max(np.maximum(np.abs(got.real - want.real), np.abs(got.imag - want.imag)))
            worst = max(worst, err)
    if worst > 3:
        print(f"{cdir.name}: decision tap off by {worst:.1f} LSB")
        errors += 1

    # the search phase with its unwrapped quadrant moves by less than an
    # eighth of a turn between neighbours, across lanes and across words
    for pol in "xy":
        phi = (m[f"phase_{pol}"].astype(float) / 65536 + m[f"q_{pol}"] / 4.0)[2:]
        step = np.diff(phi.reshape(-1))
        step = np.abs(step - np.round(step))
        lane0 = step.reshape(-1)[phi.shape[1] - 1::phi.shape[1]]
        print(f"{cdir.name} pol {pol}: largest phase step {step.max():.4f} turn, "
              f"{lane0.max():.4f} across word boundaries")
        if step.max() >= 0.125:
            errors += 1

    # the corrected output against the transmitted symbols, payload only
    for pol, (out, tx) in enumerate(((m["out_x"], m["tx_x"]), (m["out_y"], m["tx_y"]))):
        rows = slice(2, len(lines) - 1)
        o = out[rows] / 512.0
        t = tx[rows]
        payload = ~known[rows]
        ang = np.angle(o[payload] * np.conj(t[payload]))
        wrong = np.mean(np.abs(ang) > np.pi / 4)
        print(f"{cdir.name} pol {pol}: symbols off by more than 45 degrees {wrong:.4f}")
        if wrong > 0.02:
            errors += 1
        # nearest-point errors in the words around a format switch
        if int(m["switch"]) > 0:
            around = slice(int(m["switch"]) - 8, int(m["switch"]) + 8)
            levels = np.where(fmt[around, None] == 1, 3, 1)
            scale = np.where(fmt[around, None] == 1, np.sqrt(10.0), np.sqrt(2.0))
            o = out[around] / 512.0 * scale
            t = tx[around] * scale
            near = np.clip(2 * np.floor(o.real / 2) + 1, -levels, levels) + 1j * np.clip(
                2 * np.floor(o.imag / 2) + 1, -levels, levels)
            wrong = np.sum((np.abs(near - t) > 0.5) & ~known[around])
            print(f"{cdir.name} pol {pol}: {wrong} payload symbol errors in the 16 words around the format switch")
            if wrong > 2:
                errors += 1
    summary = (cdir / "summary.txt").read_text().split()
    print(f"{cdir.name}: decision tap worst {worst:.2f} LSB, slips {summary[2]}, lock {summary[5]}")
    lock = int(m["lock"])
    if int(summary[2]) != int(m["slips"].sum()) or int(summary[5]) != lock:
        errors += 1
    # pilots over the bound, counted per pilot, against the model output angles
    if not (cdir / "gap.hex").read_text().strip("0\n"):
        errors += check_pherr(cdir, m, summary, len(lines))
    # a bound below the noise must keep the lock low throughout
    if lock == 0 and int(summary[4]) != 0:
        print(f"{cdir.name}: lock seen with every block out of bound")
        errors += 1
    return errors


def main():
    out = Path(sys.argv[1])
    errors = sum(check_case(c) for c in sorted(out.glob("case*")))
    print("PASS" if errors == 0 else "FAIL")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
