#!/usr/bin/env python3
"""Usage: check_model.py VECDIR, with VECDIR written by kb_vectors."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kbmodel as km  # noqa: E402

failures = []


def check(ok, what):
    print(("ok   " if ok else "FAIL ") + what)
    if not ok:
        failures.append(what)


def load(vecdir, name, dtype):
    return np.fromfile(os.path.join(vecdir, name), dtype=dtype)


def framing_and_packer(vecdir, meta):
    for fmt in range(3):
        frame = km.Frame(**meta["frame%d" % fmt])
        sym = load(vecdir, "frame_sym_%d.bin" % fmt, np.complex128).reshape(2, 2, frame.length)
        bits = load(vecdir, "frame_bits_%d.bin" % fmt, np.uint8).reshape(2, frame.data_bits)
        for n in range(2):
            ref = km.superframe(frame, bits[n])
            err = np.max(np.abs(ref - sym[n]))
            check(err < 1e-12, "format %d superframe %d symbols, framing and mapping (max error %.1e)" % (fmt, n, err))
        power = np.mean(np.abs(sym) ** 2)
        check(abs(power - 1) < 0.05, "format %d average symbol power %.3f" % (fmt, power))

        llr_in = load(vecdir, "pack_in_%d.bin" % fmt, np.int8).reshape(2, frame.data_bits)
        words = load(vecdir, "pack_words_%d.bin" % fmt, np.int8)
        sof = load(vecdir, "pack_sof_%d.bin" % fmt, np.uint8)
        ref_words, ref_sof = [], []
        for n in range(2):
            w, s = km.pack(frame, llr_in[n])
            ref_words.append(w.reshape(-1))
            ref_sof.append(s)
        check(np.array_equal(np.concatenate(ref_words), words) and np.array_equal(np.concatenate(ref_sof), sof),
              "format %d llr packing, %d words per superframe" % (fmt, len(ref_sof[0])))

    theory = load(vecdir, "theory.bin", np.float64).reshape(3, 25)
    ref = np.array([[km.theory_ber(fmt, db) for db in range(25)] for fmt in range(3)])
    mask = ref > 1e-12
    rel = np.max(np.abs(theory[mask] - ref[mask]) / ref[mask])
    check(rel < 1e-6, "theoretical ber of both models agree (largest relative difference %.1e)" % rel)


def channel(vecdir, meta, name):
    p = meta[name]
    frame = km.Frame(**p)
    sym = load(vecdir, name + "_sym.bin", np.complex128).reshape(-1, 2).T
    adc = load(vecdir, name + "_adc.bin", np.int8).reshape(-1, 4).T.astype(float)
    sop = load(vecdir, name + "_sop.bin", np.float64)
    u1 = (sop[0:8:2] + 1j * sop[1:8:2]).reshape(2, 2)
    u2 = (sop[8:16:2] + 1j * sop[9:16:2]).reshape(2, 2)
    axis = sop[16:19]
    field = km.transmit(sym, p["rolloff"])
    field = km.fiber(field, p["baud"], p["cd_psnm"], p["dgd_symbols"], u1, u2)
    if p["sop_rate"]:
        field = km.sop_rotate(field, p["baud"], p["sop_rate"], axis)
    field = km.laser(field, p["baud"], p["fo_hz"])
    return frame, sym, adc, field


def clean_channel(vecdir, meta):
    p = meta["clean"]
    frame, sym, adc, field = channel(vecdir, meta, "clean")
    raw = load(vecdir, "clean_raw.bin", np.float64).reshape(-1, 4).T
    _, ref, _ = km.adc(field, p["t0"], raw.shape[1], p["sco_ppm"], p["skew"], gain=p["gain"])
    nmse = 10 * np.log10(np.sum((raw - ref) ** 2) / np.sum(ref ** 2))
    check(nmse < -45, "noiseless adc samples against the NumPy channel, error %.1f dB" % nmse)
    quant = np.max(np.abs(adc - np.clip(np.round(raw), -128, 127)))
    check(quant <= 1, "8-bit quantization within one step of rounding (largest difference %d)" % quant)
    rms = np.sqrt(np.mean(raw ** 2))
    check(abs(rms - 24 * np.sqrt(0.5 + 1e-6) / np.sqrt(0.5 + 1e-6)) < 3, "adc lane rms %.1f LSB" % rms)


def noisy_channel(vecdir, meta):
    p = meta["noisy"]
    frame = km.Frame(**p)
    adc = load(vecdir, "noisy_adc.bin", np.int8).reshape(-1, 4).T.astype(float)
    bits = load(vecdir, "noisy_bits.bin", np.uint8).reshape(-1, frame.data_bits)
    rx = km.Receiver(frame, p["baud"], p["cd_psnm"])
    z, starts, w = rx.run(adc)
    results = km.frame_bits(frame, z, starts, bits)
    indices = [r[0] for r in results]
    errors = sum(r[1] for r in results)
    total = sum(r[2] for r in results)
    ber = errors / total
    theory = km.theory_ber(0, p["esn0_db"])
    penalty = p["esn0_db"] - km.theory_esn0_db(0, ber)
    fo = w / (2 * np.pi) * p["baud"]
    print("noisy channel: %d superframes, %d bits, ber %.4e, theory %.4e, penalty %.2f dB, fo %.3f GHz"
          % (len(results), total, ber, theory, penalty, fo * 1e-9))
    check(indices == list(range(indices[0], indices[0] + len(indices))), "superframes found in order")
    check(abs(fo - p["fo_hz"]) < 5e6, "frequency offset recovered within 5 MHz")
    check(-0.25 < penalty < 0.5, "DP-QPSK through the C++ channel at the ber 1e-2 point, penalty %.2f dB "
          "within -0.25 to 0.5 dB" % penalty)


def main():
    vecdir = sys.argv[1]
    meta = {}
    with open(os.path.join(vecdir, "meta.py")) as f:
        exec(f.read(), {}, meta)
    framing_and_packer(vecdir, meta)
    clean_channel(vecdir, meta)
    noisy_channel(vecdir, meta)
    if failures:
        print("FAIL %d checks" % len(failures))
        return 1
    print("PASS model_check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
