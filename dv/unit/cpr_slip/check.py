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

    # injected slips: one declared, corrected from the unwrap step onwards
    for case in ("case1", "case2"):
        m = np.load(out / case / "model.npz")
        summary = (out / case / "summary.txt").read_text().split()
        held = int(summary[0])
        start, turn = (int(v) for v in m["events_x"][0])
        q = m["q_x"].reshape(-1)
        steps = np.nonzero(np.diff(q) % 4)[0] + 1
        flat_out = m["out_x"].reshape(-1)[: held * 32]
        flat_tx = m["tx_x"].reshape(-1)[: held * 32]
        bad = wrong_quadrant(flat_out, flat_tx)
        after = bad[start:].mean()
        between = bad[int(m["jump_at"]):start].sum()
        note = f", last pilot {int(m['last_pilot'])}" if "last_pilot" in m else ""
        print(f"{case}: jump {int(m['angle'])} deg at {int(m['jump_at'])}{note}, correction from {start} "
              f"(unwrap step: {start in steps}), quarter turns {turn}, slips {summary[2]}, "
              f"wrong after {after:.4f}, uncorrected between {between}")
        if int(summary[2]) != 1 or start not in steps or after > 0.01 or between > 2:
            errors += 1
        if "last_pilot" in m and not start > int(m["last_pilot"]):
            errors += 1
    print("PASS" if errors == 0 else "FAIL")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
