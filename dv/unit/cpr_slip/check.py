#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np


def wrong_quadrant(out, tx):
    return np.abs(np.angle(out / 512.0 * np.conj(tx))) > np.pi / 4


def main():
    out = Path(sys.argv[1])
    errors = 0

    # long run: nothing declared
    m = np.load(out / "case0" / "model.npz")
    summary = (out / "case0" / "summary.txt").read_text().split()
    print(f"long run: {int(summary[0]) * 32} symbols per polarization, slips {summary[2]}, "
          f"model events {len(m['events_x']) + len(m['events_y'])}")
    if int(summary[2]) != 0 or len(m["events_x"]) or len(m["events_y"]):
        errors += 1

    # injected slips: declared on the right polarization, corrected from the
    # unwrap step onwards; case 4 slips both polarizations on one clock
    for case in ("case1", "case2", "case3", "case4"):
        m = np.load(out / case / "model.npz")
        summary = (out / case / "summary.txt").read_text().split()
        held = int(summary[0])
        slip_pol = int(m["slip_pol"]) if "slip_pol" in m else 0
        pols = ("x", "y") if slip_pol == 2 else ("xy"[slip_pol],)
        expected = [int(p in pols) for p in "xy"] + [int(slip_pol == 2)]
        pulses = [int(v) for v in summary[7:10]]
        print(f"{case}: slip pulses x {pulses[0]} y {pulses[1]} both {pulses[2]}, expected {expected}")
        if pulses != expected or int(summary[2]) != len(pols):
            errors += 1
        for pol in pols:
            start, turn = (int(v) for v in m[f"events_{pol}"][0])
            q = m[f"q_{pol}"].reshape(-1)
            steps = np.nonzero(np.diff(q) % 4)[0] + 1
            flat_out = m[f"out_{pol}"].reshape(-1)[: held * 32]
            flat_tx = m[f"tx_{pol}"].reshape(-1)[: held * 32]
            bad = wrong_quadrant(flat_out, flat_tx)
            after = bad[start:].mean()
            between = bad[int(m["jump_at"]):start].sum()
            note = f", last pilot {int(m['last_pilot'])}" if "last_pilot" in m else ""
            print(f"{case} {pol}: jump {int(m['angle'])} deg at {int(m['jump_at'])}{note}, correction from "
                  f"{start} (unwrap step: {start in steps}), quarter turns {turn}, "
                  f"wrong after {after:.4f}, uncorrected between {between}")
            if start not in steps or after > 0.01 or between > 2:
                errors += 1
            if "last_pilot" in m and not start > int(m["last_pilot"]):
                errors += 1
    # random carrier phase: more than eight events within one buffer length,
    # and every output word equal to the model, whose queue has no limit
    m = np.load(out / "case5" / "model.npz")
    summary = (out / "case5" / "summary.txt").read_text().split()
    span = 72 * 32
    for pol in "xy":
        starts = np.sort(m[f"events_{pol}"][:, 0])
        crowd = max(np.searchsorted(starts, s + span) - i for i, s in enumerate(starts)) if len(starts) else 0
        print(f"case5 {pol}: {len(starts)} events, at most {crowd} within 72 words, output errors {summary[6]}")
        if crowd <= 8 or int(summary[6]) != 0:
            errors += 1
    print("PASS" if errors == 0 else "FAIL")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
