#!/usr/bin/env python3
import os
import sys

import numpy as np

S = int(os.environ.get("KB_SYMS", "32"))
SYM_W = 12
SYM_FRAC = 9

# worst-lane bounds in dB: against the ideal inverse, per run, and against the double-precision model
# with an identity W the full-band coefficients leak past the kept samples, more so at the large build
EDGE_BOUND = -28.0 if S == 32 else -22.0
IDEAL_BOUND = {"zero": -45.0, "cdmax": EDGE_BOUND, "mimo": -45.0, "mimo_neg": -45.0, "mimo_zero": -45.0,
               "span8": -30.0 if S == 32 else -26.0, "switch": EDGE_BOUND}
MODEL_BOUND = -45.0
# clocks from the multiplier to the equalizer output, with margin
PATH_DEPTH = 64


def block_error_db(out, ref):
    err = np.mean(abs(out - ref) ** 2, axis=(0, 2))
    return 10 * np.log10(np.maximum(err, 1e-30) / np.mean(abs(ref) ** 2))


def split_switch(vec, r, out, ref):
    """Every block must come from one bank, old before new, with the swap where cd_ready says."""
    with open(os.path.join(vec, "switch%d.txt" % r)) as f:
        change_block, ready_block = (int(v) for v in f.read().split())
    old = block_error_db(out, ref["first%d" % r]) <= MODEL_BOUND
    new = block_error_db(out, ref["model%d" % r]) <= MODEL_BOUND
    if not np.all(old | new):
        print("FAIL switch: blocks %s match neither bank" % np.flatnonzero(~(old | new)))
        return None
    first_new = int(np.argmax(new))
    if not new[first_new] or np.any(new[:first_new]) or not np.all(new[first_new:]):
        print("FAIL switch: blocks are not old then new")
        return None
    if not change_block < first_new <= ready_block + PATH_DEPTH:
        print("FAIL switch: new bank from block %d, change at %d, ready at %d" % (first_new, change_block,
                                                                                  ready_block))
        return None
    print("switch: change at block %d, new bank from block %d, cd_ready at block %d" % (change_block, first_new,
                                                                                       ready_block))
    return first_new


def lanes(word):
    v = int(word, 16)
    out = np.empty(S, complex)
    for p in range(S):
        re = (v >> (2 * SYM_W * p)) & (2 ** SYM_W - 1)
        im = (v >> (2 * SYM_W * p + SYM_W)) & (2 ** SYM_W - 1)
        re -= (re >> (SYM_W - 1)) << SYM_W
        im -= (im >> (SYM_W - 1)) << SYM_W
        out[p] = (re + 1j * im) / 2 ** SYM_FRAC
    return out


def lane_error_db(out, ref):
    err = np.mean(abs(out - ref) ** 2, axis=(0, 1))
    return 10 * np.log10(np.maximum(err, 1e-30) / np.mean(abs(ref) ** 2))


def join_shift(out, ideal):
    """Symbol shift that best aligns the output stream with the ideal stream, blocks joined in order."""
    a = out.reshape(2, -1)
    b = ideal.reshape(2, -1)
    err = {}
    for shift in range(-2, 3):
        lo, hi = 2, a.shape[1] - 2
        err[shift] = np.mean(abs(a[:, lo:hi] - b[:, lo + shift:hi + shift]) ** 2)
    return min(err, key=err.get)


def main():
    vec = sys.argv[1]
    ref = np.load(os.path.join(vec, "ref.npz"))
    ok = True
    print("run         worst lane vs ideal (dB)   worst lane vs model (dB)   power")
    for r, name in enumerate(ref["names"]):
        name = str(name)
        with open(os.path.join(vec, "out%d.hex" % r)) as f:
            rows = [line.split() for line in f if line.strip()]
        out = np.array([[lanes(x) for x, _ in rows], [lanes(y) for _, y in rows]])
        ideal = ref["ideal%d" % r]
        model = ref["model%d" % r]
        if out.shape != ideal.shape:
            print("FAIL %s: %s outputs, %s expected" % (name, out.shape, ideal.shape))
            ok = False
            continue
        if "first%d" % r in ref:
            first_new = split_switch(vec, r, out, ref)
            if first_new is None:
                ok = False
                continue
            out, ideal, model = out[:, first_new:], ideal[:, first_new:], model[:, first_new:]
        # kept outputs of consecutive blocks must join without a gap or an overlap
        shift = join_shift(out, ideal)
        if shift != 0:
            print("FAIL %s: output stream best aligned %+d symbols from the ideal" % (name, shift))
            ok = False
        e_ideal = lane_error_db(out, ideal)
        e_model = lane_error_db(out, model)
        power = np.mean(abs(out) ** 2)
        print("%-10s  %6.1f at lane %2d             %6.1f at lane %2d             %.3f" % (
            name, e_ideal.max(), e_ideal.argmax(), e_model.max(), e_model.argmax(), power))
        if e_ideal.max() > IDEAL_BOUND[name] or e_model.max() > MODEL_BOUND:
            print("FAIL %s exceeds its bound" % name)
            ok = False
    print("PASS check" if ok else "FAIL check")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
