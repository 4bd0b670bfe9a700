#!/usr/bin/env python3
import json
import sys
from pathlib import Path

import numpy as np

W = 16
FULL = 2 ** (W - 1) - 1
# size and direction of each engine in the testbench, and the outputs counted in sat where not all
CONFIGS = ((64, 0), (64, 1), (128, 0), (128, 1), (64, 0, (16, 32)))
SCALINGS = ("all", "none", "even", "odd")


def scale_bits(name, stages):
    if name == "all":
        return (1 << stages) - 1
    if name == "none":
        return 0
    pattern = sum(1 << k for k in range(0, stages, 2))
    return pattern if name == "even" else pattern << 1 & ((1 << stages) - 1)


def quantize(values):
    re = np.clip(np.round(values.real), -FULL - 1, FULL)
    im = np.clip(np.round(values.imag), -FULL - 1, FULL)
    return re.astype(np.int64) + 1j * im.astype(np.int64)


def stage_gains(scale, stages, step):
    """Largest gain that any stage output sees, with step per unscaled stage."""
    gain, worst = 1.0, 1.0
    for k in range(stages):
        gain *= step / 2 if scale >> k & 1 else step
        worst = max(worst, gain)
    return worst


def blocks_for(npts, rng):
    """Input blocks as (kind, scaling, samples, saturates)."""
    stages = npts.bit_length() - 1
    blocks = []
    for scaling in SCALINGS:
        scale = scale_bits(scaling, stages)

        # random blocks keep every stage below 5.5 sigma of full scale
        sigma = FULL / 5.5 / stage_gains(scale, stages, np.sqrt(2))
        for _ in range(3):
            samples = rng.normal(0, sigma, npts) + 1j * rng.normal(0, sigma, npts)
            blocks.append(("random", scaling, quantize(samples), False))

        for position in (0, int(rng.integers(1, npts))):
            samples = np.zeros(npts, dtype=complex)
            samples[position] = 0.9 * FULL * np.exp(1j * rng.uniform(0, 2 * np.pi))
            blocks.append(("impulse", scaling, quantize(samples), False))

        # a tone can add coherently in every unscaled stage
        level = 0.9 * FULL / stage_gains(scale, stages, 2.0)
        for tone in (int(rng.integers(1, npts // 2)), npts - 3):
            phase = 2 * np.pi * tone * np.arange(npts) / npts + rng.uniform(0, 2 * np.pi)
            blocks.append(("tone", scaling, quantize(level * np.exp(1j * phase)), False))

    # full scale with no scaling overflows in the first stages
    blocks.append(("full", "none", np.full(npts, FULL + 1j * FULL), True))
    signs = rng.choice([-FULL - 1, FULL], (2, npts))
    blocks.append(("full", "none", signs[0] + 1j * signs[1], True))
    return blocks


def keep_blocks(npts, keep):
    """Tones that overflow only the last stage, at bins inside and outside the kept range.

    Every stage but the last is halved, so a tone of amplitude A stays within A
    up to the last stage and leaves it at 2A in its own bin and near 0 in the
    bin N/2 away, which shares its butterfly. At A = 0.75 full scale the block
    must set sat exactly when the tone bin is kept.
    """
    stages = npts.bit_length() - 1
    first, count = keep
    blocks = []
    for tone in (3, 10, first, first + count // 2, first + count - 1, first + count, npts - 4):
        samples = 0.75 * FULL * np.exp(2j * np.pi * tone * np.arange(npts) / npts)
        blocks.append(("last", "last", quantize(samples), first <= tone < first + count))
    return blocks, (1 << stages - 1) - 1


def expected(samples, inverse):
    # the inverse is N times the inverse DFT
    if inverse:
        return np.conj(np.fft.fft(np.conj(samples)))
    return np.fft.fft(samples)


def write_engine(out, rng, npts, inverse, keep=None):
    stages = npts.bit_length() - 1
    name = f"fft{npts}_{'inv' if inverse else 'fwd'}"
    blocks = blocks_for(npts, rng)
    last_scale = 0
    if keep:
        name = f"fft{npts}_keep"
        extra, last_scale = keep_blocks(npts, keep)
        blocks += extra
    blocks = [blocks[k] for k in rng.permutation(len(blocks))]

    # per block: scale bits, and bit 16 set where the block must saturate
    def scale_of(scaling):
        return last_scale if scaling == "last" else scale_bits(scaling, stages)

    with open(out / f"{name}_in.hex", "w") as data, open(out / f"{name}_cfg.hex", "w") as cfg:
        for kind, scaling, samples, saturates in blocks:
            cfg.write(f"{scale_of(scaling) | int(saturates) << 16:05x}\n")
            for value in samples:
                data.write(f"{int(value.imag) & 0xFFFF:04x}{int(value.real) & 0xFFFF:04x}\n")

    results = []
    entries = []
    for kind, scaling, samples, saturates in blocks:
        shift = bin(scale_of(scaling)).count("1")
        results.append(expected(samples, inverse) / 2.0 ** shift)
        entries.append({"kind": kind, "scaling": scaling, "saturates": saturates})
    np.save(out / f"{name}_expect.npy", np.array(results))
    return {"name": name, "npts": npts, "inverse": inverse, "blocks": entries}


def main(configs=CONFIGS):
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(2026)
    manifest = [write_engine(out, rng, *config) for config in configs]
    with open(out / "fft_manifest.json", "w") as handle:
        json.dump(manifest, handle, indent=1)


if __name__ == "__main__":
    main()
