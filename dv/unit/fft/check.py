#!/usr/bin/env python3
import json
import math
import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import fft_model  # noqa: E402

W = 16
NAMES = ("all", "none", "even", "odd")

# Largest mean error of one component, in output LSB. The adaptation adds
# transform outputs into its coefficients on every constraint pass, so a
# rounding bias accumulates there without limit.
MEAN_BOUND = 0.1

# The rms of n error samples is compared with the model rms plus four
# standard deviations of its estimate, about 1 / sqrt(2 n) of it.
RMS_SIGMAS = 4.0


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


def scale_name(scale, stages):
    for name in NAMES:
        pattern = {"all": (1 << stages) - 1, "none": 0}.get(name)
        if pattern is None:
            pattern = sum(1 << k for k in range(0 if name == "even" else 1, stages, 2))
        if scale == pattern:
            return name
    return f"0x{scale:03x}"


def saturation_targets(npts):
    stages = npts.bit_length() - 1
    targets = [f"butterfly{s}" for s in range(stages)]
    for stage in fft_model.twiddle_stages(npts):
        targets += [f"minus_j{stage}", f"multiplier{stage}"]
    return targets


def check_engine(out, engine):
    name = engine["name"]
    npts = engine["npts"]
    stages = npts.bit_length() - 1
    keep = tuple(engine["keep"]) if engine.get("keep") else None
    blocks = engine["blocks"]
    ok = True

    expect = np.load(out / f"{name}_expect.npy")
    samples = np.load(out / f"{name}_samples.npy")
    outputs = read_outputs(out / f"{name}_out.txt", npts)
    if sorted(outputs) != list(range(len(blocks))):
        print(f"FAIL {name}: {len(outputs)} blocks of {len(blocks)}")
        return False

    # every bin of every block against the arithmetic of the transform chapter
    differing = []
    for index, block in enumerate(blocks):
        block_samples = samples[index]
        model_re, model_im, _ = fft_model.transform(block_samples.real.astype(np.int64),
                                                    block_samples.imag.astype(np.int64),
                                                    bool(engine["inverse"]), block["scale"], keep)
        if not (np.array_equal(outputs[index].real, model_re) and np.array_equal(outputs[index].imag, model_im)):
            differing.append(index)
    if differing:
        ok = False
        print(f"FAIL {name}: blocks {differing} differ from the model arithmetic")

    # each saturation point alone in at least one block
    alone = {block["points"][0] for block in blocks if len(block["points"]) == 1}
    corner = all(block["kind"].startswith("halving") for block in blocks)
    targets = ["halving0"] if corner else saturation_targets(npts)
    missing = [target for target in targets if target not in alone]
    if missing:
        ok = False
        print(f"FAIL {name}: no block saturates {', '.join(missing)} alone")
    if keep and not corner and not any(block["clamped"] and not block["saturates"] for block in blocks):
        ok = False
        print(f"FAIL {name}: no block clamps only outputs outside the kept bins")
    quiet = sum(1 for block in blocks if not block["saturates"])
    print(f"{name}: {len(blocks)} blocks, {len(blocks) - quiet} saturating, "
          f"{len(alone)} saturation points hit alone, {len(blocks) - len(differing)} blocks bit-exact")

    # a block whose only clamp is a halved result must still match numpy.fft within the peak bound
    for index, block in enumerate(blocks):
        if block["points"] and all(point.startswith("halving") for point in block["points"]):
            worst = float(np.max(np.abs(np.concatenate([(outputs[index] - expect[index]).real,
                                                         (outputs[index] - expect[index]).imag]))))
            peak_bound = fft_model.error_bound(npts, block["scale"])[2]
            passed = worst <= peak_bound
            ok = ok and passed
            print(f"{name:15} {block['kind']:8} {1:6d} {'':>8} {worst:8.3f} {'':>8} {'':>10} "
                  f"{peak_bound:10.2f}{'' if passed else '  over bound'}")

    # accuracy against numpy.fft on the blocks that clamp nowhere
    scales = sorted({block["scale"] for block in blocks if not block["clamped"]},
                    key=lambda scale: (scale_name(scale, stages).startswith("0x"), scale))
    for scale in scales:
        errors = []
        variances = []
        worst_power = 0.0
        for index, block in enumerate(blocks):
            if block["scale"] != scale or block["clamped"]:
                continue
            difference = outputs[index] - expect[index]
            errors.append(np.concatenate([difference.real, difference.imag]))
            power = float(np.mean(expect[index].real ** 2 + expect[index].imag ** 2) / 2)
            variances.append(fft_model.error_bound(npts, scale, power)[0] ** 2)
            worst_power = max(worst_power, power)
        errors = np.concatenate(errors)
        rms = math.sqrt(float(np.mean(errors ** 2)))
        worst = float(np.max(np.abs(errors)))
        mean = float(np.mean(errors))
        model_rms = math.sqrt(float(np.mean(variances)))
        rms_bound = model_rms * (1 + RMS_SIGMAS / math.sqrt(2 * len(errors)))
        peak_bound = fft_model.error_bound(npts, scale, worst_power)[2]
        passed = rms <= rms_bound and worst <= peak_bound and abs(mean) <= MEAN_BOUND
        ok = ok and passed
        print(f"{name:15} {scale_name(scale, stages):8} {len(errors) // (2 * npts):6d} {rms:8.3f} {worst:8.3f} "
              f"{mean:8.3f} {rms_bound:10.3f} {peak_bound:10.2f}{'' if passed else '  over bound'}")
    return ok


def main(out=None):
    out = Path(out or sys.argv[1])
    manifest = json.load(open(out / "fft_manifest.json"))
    ok = True
    print(f"{'engine':15} {'scaling':8} {'blocks':>6} {'rms':>8} {'max':>8} {'mean':>8} {'rms bound':>10} "
          f"{'max bound':>10}")
    for engine in manifest:
        ok = check_engine(out, engine) and ok
    print("PASS fft numbers" if ok else "FAIL fft numbers")
    return ok


if __name__ == "__main__":
    sys.exit(0 if main() else 1)
