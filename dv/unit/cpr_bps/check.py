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


def check_case(cdir):
    m = np.load(cdir / "model.npz")
    fmt = int(m["fmt"])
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
            d = slice_axis(rot[w].real, fmt, known[w]) + 1j * slice_axis(rot[w].imag, fmt, known[w])
            want = d * np.exp(2j * np.pi * ((phase[w] + nco[w]) % 65536) / 65536)
            err = np.max(np.maximum(np.abs(got.real - want.real), np.abs(got.imag - want.imag)))
            worst = max(worst, err)
    if worst > 3:
        print(f"{cdir.name}: decision tap off by {worst:.1f} LSB")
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
    summary = (cdir / "summary.txt").read_text().split()
    print(f"{cdir.name}: decision tap worst {worst:.2f} LSB, slips {summary[2]}, lock {summary[5]}")
    lock = int(m["lock"])
    if int(summary[2]) != int(m["slips"].sum()) or int(summary[5]) != lock:
        errors += 1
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
