#!/usr/bin/env python3
"""NumPy model against theoretical BER curves. With --long, the DP-16QAM and
DP-64QAM runs of the design's own algorithms are added."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kbmodel as km  # noqa: E402

NAMES = ["DP-QPSK", "DP-16QAM", "DP-64QAM"]
BOUND = [0.3, 0.6, 0.6]
failures = []


def check(ok, what):
    print(("ok   " if ok else "FAIL ") + what)
    if not ok:
        failures.append(what)


def symbol_level(rng):
    for fmt in range(3):
        bpd = fmt + 1
        for target in (1e-2, 1e-3):
            esn0 = km.theory_esn0_db(fmt, target)
            n = 400000 // bpd
            bits = rng.integers(0, 2, (n, 2 * bpd)).astype(np.uint8)
            sym = km.map_bits(bpd, bits)
            noise = np.sqrt(0.5 * 10 ** (-esn0 / 10)) * (rng.normal(size=n) + 1j * rng.normal(size=n))
            llr = km.maxlog_llr(bpd, sym + noise)
            errors = np.sum((llr < 0) != (bits == 1))
            expected = target * bits.size
            check(abs(errors - expected) < 4 * np.sqrt(expected) + 1,
                  "%s symbol level at %.2f dB: %d errors, theory %.0f" % (NAMES[fmt], esn0, errors, expected))


def chain(fmt, rng, nframes, same_algorithms):
    frame = km.Frame(syms=32, sf_words=64, train_words=4, pilot_k=32, format=fmt)
    baud = 32 * 384e6
    esn0 = km.theory_esn0_db(fmt, 1e-2)
    bits = rng.integers(0, 2, (nframes, frame.data_bits)).astype(np.uint8)
    sym = np.concatenate([km.superframe(frame, b) for b in bits], axis=1)
    field = km.transmit(sym)
    field = km.fiber(field, baud, 2000.0, 0.5, km.random_unitary(rng), km.random_unitary(rng))
    field = km.laser(field, baud, 0.1e9)
    count = 2 * (sym.shape[1] - 400)
    lanes, _, _ = km.adc(field, 1024.0, count, esn0_db=esn0, rng=rng)
    if same_algorithms:
        rx = km.Receiver(frame, baud, 2000.0)
    else:
        rx = km.Receiver(frame, baud, 2000.0, angles=64, window=32, matched=True)
    z, starts, w = rx.run(lanes, dd_passes=2)
    results = km.frame_bits(frame, z, starts, bits)
    errors = sum(r[1] for r in results)
    total = sum(r[2] for r in results)
    ber = errors / total
    return ber, esn0 - km.theory_esn0_db(fmt, ber), total


def main():
    rng = np.random.default_rng(2026)
    symbol_level(rng)
    frames = [16, 12, 10]
    for fmt in range(3):
        ber, penalty, total = chain(fmt, rng, frames[fmt], False)
        check(-0.1 < penalty < BOUND[fmt], "%s matched-filter chain at the 1e-2 point: ber %.3e over %d bits, "
              "penalty %.2f dB" % (NAMES[fmt], ber, total, penalty))
    for fmt in range(3 if "--long" in sys.argv else 1):
        ber, penalty, total = chain(fmt, rng, 2 * frames[fmt], True)
        check(penalty < BOUND[fmt] + 0.4, "%s same-algorithm chain at the 1e-2 point: ber %.3e over %d bits, "
              "penalty %.2f dB" % (NAMES[fmt], ber, total, penalty))
    if failures:
        print("FAIL %d checks" % len(failures))
        return 1
    print("PASS py_ber")
    return 0


if __name__ == "__main__":
    sys.exit(main())
