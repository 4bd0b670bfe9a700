#!/usr/bin/env python3
import json
import sys
from pathlib import Path

import numpy as np

W = 16

# error bounds in output LSB as (rms, max), per size and scaling
BOUNDS = {
    64: {"all": (1.0, 4.0), "none": (1.5, 6.0), "even": (1.25, 6.0), "odd": (1.25, 6.0)},
    128: {"all": (1.0, 4.0), "none": (2.0, 10.0), "even": (1.5, 8.0), "odd": (1.5, 8.0)},
    256: {"all": (1.0, 4.0), "none": (3.0, 14.0), "even": (2.0, 12.0), "odd": (2.0, 12.0)},
    512: {"all": (1.0, 4.0), "none": (4.0, 20.0), "even": (2.0, 16.0), "odd": (2.0, 16.0)},
}

# Largest mean error of one component, in output LSB. The adaptation adds
# transform outputs into its coefficients on every constraint pass, so a
# rounding bias accumulates there without limit.
MEAN_BOUND = 0.1


def signed(values):
    return np.where(values >= 2 ** (W - 1), values - 2 ** W, values)


def read_outputs(path, npts):
    blocks = {}
    lines = open(path).read().split("\n")
    row = 0
    while row < len(lines) and lines[row].startswith("block"):
        _, index, _ = lines[row].split()
        words = np.array([int(v, 16) for v in lines[row + 1 : row + 1 + npts]], dtype=np.int64)
        blocks[int(index)] = signed(words & 0xFFFF) + 1j * signed(words >> 16)
        row += 1 + npts
    return blocks


def main(out=None):
    out = Path(out or sys.argv[1])
    manifest = json.load(open(out / "fft_manifest.json"))
    ok = True
    print(f"{'engine':12} {'scaling':8} {'blocks':>6} {'rms':>8} {'max':>8} {'mean':>8} {'rms bound':>10} "
          f"{'max bound':>10}")
    for engine in manifest:
        npts = engine["npts"]
        expect = np.load(out / f"{engine['name']}_expect.npy")
        outputs = read_outputs(out / f"{engine['name']}_out.txt", npts)
        if len(outputs) != len(engine["blocks"]):
            print(f"FAIL {engine['name']}: {len(outputs)} blocks of {len(engine['blocks'])}")
            ok = False
            continue
        for scaling, (rms_bound, max_bound) in BOUNDS[npts].items():
            errors = []
            for index, block in enumerate(engine["blocks"]):
                if block["scaling"] == scaling and not block["saturates"]:
                    difference = outputs[index] - expect[index]
                    errors.append(np.concatenate([difference.real, difference.imag]))
            if not errors:
                continue
            errors = np.concatenate(errors)
            rms = np.sqrt(np.mean(errors ** 2))
            worst = np.max(np.abs(errors))
            mean = np.mean(errors)
            passed = rms <= rms_bound and worst <= max_bound and abs(mean) <= MEAN_BOUND
            ok = ok and passed
            print(f"{engine['name']:12} {scaling:8} {len(errors) // (2 * npts):6d} {rms:8.3f} {worst:8.3f} "
                  f"{mean:8.3f} {rms_bound:10.2f} {max_bound:10.2f}{'' if passed else '  over bound'}")
    print("PASS fft numbers" if ok else "FAIL fft numbers")
    return ok


if __name__ == "__main__":
    sys.exit(0 if main() else 1)
