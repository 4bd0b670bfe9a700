#!/usr/bin/env python3
"""End-to-end check of the back-end models (dv/model/rx_back.cpp) against a
double-precision NumPy receiver on the same symbols and against theory."""

import argparse
import ctypes
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
import kbmodel as km  # noqa: E402

NAMES = ["DP-QPSK", "DP-16QAM", "DP-64QAM"]
SYMS = 32
SF_WORDS = 64
TRAIN_WORDS = 2
PILOT_K = 32
ANGLES = 32
WINDOW = 32
# 0.01 turn per symbol is 123 MHz at 12.288 GBd, and 5.1e-5 rad^2 per symbol
# is a combined linewidth of 100 kHz
FREQ_OFFSET = 0.01
PHASE_VAR = 5.1e-5
# the fixed-point target of the receiver, applied to the back-end model
BOUND_DB = 0.2


def build(out_dir):
    os.makedirs(out_dir, exist_ok=True)
    lib = os.path.join(out_dir, "libkb_back.so")
    sources = [os.path.join(ROOT, "dv", "model", name) for name in ("rx_back.cpp", "kb_model.cpp")]
    subprocess.check_call(["g++", "-std=c++17", "-O2", "-shared", "-fPIC",
                           "-I" + os.path.join(ROOT, "dv", "model"), "-o", lib] + sources)
    return ctypes.CDLL(lib)


def run_model(lib, fmt, esn0, superframes, seed):
    setup = np.array([SYMS, fmt, SF_WORDS, TRAIN_WORDS, PILOT_K, superframes, ANGLES, WINDOW, seed, 13],
                     dtype=np.int64)
    channel = np.array([esn0, FREQ_OFFSET, PHASE_VAR])
    stats = np.zeros(8)
    count = superframes * SF_WORDS * SYMS
    rx = np.zeros(4 * count)
    tx = np.zeros(4 * count)
    pointer = ctypes.c_void_p
    lib.kb_back_chain(setup.ctypes.data_as(pointer), channel.ctypes.data_as(pointer),
                      stats.ctypes.data_as(pointer), rx.ctypes.data_as(pointer), tx.ctypes.data_as(pointer))
    rx = rx.reshape(count, 2, 2)
    tx = tx.reshape(count, 2, 2)
    return stats, (rx[..., 0] + 1j * rx[..., 1]).T, (tx[..., 0] + 1j * tx[..., 1]).T


def known_mask(frame, superframes):
    tags = np.tile(frame.tags(), superframes)
    return tags


def numpy_receiver(frame, rx, tx, superframes, skip):
    """Training and pilot frequency estimate, 64-angle phase search with
    unwrap, anchoring on groups of four pilots and nearest-point decisions."""
    tags = known_mask(frame, superframes)
    known = tags != 0
    n = rx.shape[1]
    ref = np.where(known, tx, 0)

    # frequency from the known symbols, at lag 1 and then at lag 16
    z = rx * np.conj(ref)
    freq = 0.0
    for lag in (1, 16):
        zz = z * np.exp(-2j * np.pi * freq * np.arange(n))
        both = known[lag:] & known[:-lag]
        product = np.sum(zz[:, lag:][:, both] * np.conj(zz[:, :-lag][:, both]))
        freq += np.angle(product) / (2 * np.pi * lag)
    y = rx * np.exp(-2j * np.pi * freq * np.arange(n))

    bpd = frame.format + 1
    levels = km.LEVELS[bpd] * km.NORM[bpd]
    qpsk = km.LEVELS[1] * km.NORM[1]
    angles = (np.arange(64) - 32) * np.pi / 128
    out = np.empty_like(y)
    for pol in range(2):
        rot = y[pol][None, :] * np.exp(-1j * angles)[:, None]
        cost = np.zeros(rot.shape)
        for value in (rot.real, rot.imag):
            data = np.min(np.abs(value[..., None] - levels), axis=-1)
            train = np.min(np.abs(value[..., None] - qpsk), axis=-1)
            cost += np.where(known[None, :], train, data) ** 2
        kernel = np.ones(WINDOW)
        score = np.array([np.convolve(c, kernel, mode="same") for c in cost])
        phase = angles[np.argmin(score, axis=0)]
        phase = np.unwrap(4 * phase) / 4
        derot = y[pol] * np.exp(-1j * phase)

        # anchor each stretch on the mean of the four pilots around it
        idx = np.flatnonzero(tags == 1)
        w = derot[idx] * np.conj(tx[pol][idx])
        mean = np.convolve(w, np.ones(4), mode="same")
        quarter = np.round(np.angle(mean) / (np.pi / 2))
        turn = np.interp(np.arange(n), idx, quarter, left=quarter[0], right=quarter[-1])
        out[pol] = derot * np.exp(-1j * np.pi / 2 * np.round(turn))

    data = (tags == 0)
    data[: skip * frame.length] = False
    errors = 0
    bits = 0
    for pol in range(2):
        got = km.hard_bits(bpd, out[pol][data])
        sent = km.hard_bits(bpd, tx[pol][data])
        errors += int(np.sum(got != sent))
        bits += got.size
    return errors, bits


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "py"))
    parser.add_argument("--superframes", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    lib = build(args.build)

    failures = []
    print("%-9s %8s %10s %10s %10s %10s %10s" % ("format", "Es/N0", "model BER", "model gap", "NumPy BER",
                                                 "NumPy gap", "difference"))
    for fmt in range(3):
        esn0 = km.theory_esn0_db(fmt, 1e-2)
        stats, rx, tx = run_model(lib, fmt, esn0, args.superframes, args.seed + fmt)
        frame = km.Frame(syms=SYMS, sf_words=SF_WORDS, train_words=TRAIN_WORDS, pilot_k=PILOT_K, format=fmt)
        model_ber = stats[1] / max(stats[0], 1)
        skip = args.superframes - int(stats[2])
        errors, bits = numpy_receiver(frame, rx, tx, args.superframes, skip)
        numpy_ber = errors / bits
        model_gap = esn0 - km.theory_esn0_db(fmt, model_ber) if model_ber > 0 else float("-inf")
        numpy_gap = esn0 - km.theory_esn0_db(fmt, numpy_ber) if numpy_ber > 0 else float("-inf")
        print("%-9s %8.2f %10.3e %10.2f %10.3e %10.2f %10.2f" % (NAMES[fmt], esn0, model_ber, model_gap, numpy_ber,
                                                                   numpy_gap, model_gap - numpy_gap))
        if stats[2] < args.superframes // 2:
            failures.append("%s: %d of %d superframes decoded" % (NAMES[fmt], stats[2], args.superframes))
        if not model_gap - numpy_gap <= BOUND_DB:
            failures.append("%s: model %.2f dB behind NumPy" % (NAMES[fmt], model_gap - numpy_gap))
    for failure in failures:
        print("FAIL " + failure)
    if not failures:
        print("PASS back-end model within %.1f dB of the NumPy receiver at every format" % BOUND_DB)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
