#!/usr/bin/env python3
"""Penalty of the double-precision receiver against theory on the AWGN links
of the awgn_* cases, one line per format, at the theoretical BER 1e-2 point
or at the Es/N0 given for the format."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kbmodel as km  # noqa: E402

FORMATS = {"qpsk": 0, "16qam": 1, "64qam": 2}


def penalty(fmt, frames, seed, esn0):
    rng = np.random.default_rng(seed)
    frame = km.Frame(syms=32, sf_words=128, train_words=4, pilot_k=32, format=fmt)
    baud = 32 * 384e6
    bits = rng.integers(0, 2, (frames, frame.data_bits)).astype(np.uint8)
    sym = np.concatenate([km.superframe(frame, b) for b in bits], axis=1)
    field = km.fiber(km.transmit(sym), baud)
    count = 2 * (sym.shape[1] - 400)
    lanes, _, _ = km.adc(field, 1024.0, count, esn0_db=esn0, rng=rng)
    z, starts, _ = km.Receiver(frame, baud, 0.0).run(lanes, dd_passes=2)
    results = km.frame_bits(frame, z, starts, bits)
    errors = sum(r[1] for r in results)
    total = sum(r[2] for r in results)
    return esn0, errors, total


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--formats", default="qpsk,16qam,64qam")
    parser.add_argument("--frames", type=int, default=20)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--esn0", action="append", default=[], help="format=dB")
    args = parser.parse_args()
    points = dict(item.split("=") for item in args.esn0)

    lines = []
    for name in args.formats.split(","):
        fmt = FORMATS[name]
        esn0 = float(points[name]) if name in points else km.theory_esn0_db(fmt, 1e-2)
        esn0, errors, total = penalty(fmt, args.frames, args.seed + fmt, esn0)

        # a record that lost sync or never converged has no penalty to compare with
        if total == 0 or errors == 0 or errors > 0.2 * total:
            print("FAIL %s: %d errors in %d bits" % (name, errors, total))
            continue
        ber = errors / total
        pen = esn0 - km.theory_esn0_db(fmt, ber)
        print("%s: Es/N0 %.2f dB, ber %.3e over %d bits, penalty %.3f dB" % (name, esn0, ber, total, pen))
        lines.append("%s %.4f %.4e %d\n" % (name, pen, ber, total))
    with open(args.out, "w") as f:
        f.writelines(lines)
    return 0 if len(lines) == len(args.formats.split(",")) else 1


if __name__ == "__main__":
    sys.exit(main())
