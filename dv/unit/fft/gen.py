#!/usr/bin/env python3
import itertools
import json
import sys
from pathlib import Path

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))

import fft_model  # noqa: E402

W = 16
FULL = 2 ** (W - 1) - 1
# size, direction and kept bins of each engine in the testbench
CONFIGS = ((64, 0, None), (64, 1, None), (128, 0, None), (128, 1, None), (64, 1, (16, 48)), (8, 0, None))
SCALINGS = ("all", "none", "even", "odd")
# the driver holds at most this many blocks per engine
MAX_BLOCKS = 96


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
    """Input blocks as (kind, scale, samples)."""
    stages = npts.bit_length() - 1
    blocks = []
    for scaling in SCALINGS:
        scale = scale_bits(scaling, stages)

        # random blocks keep every stage below 5.5 sigma of full scale
        sigma = FULL / 5.5 / stage_gains(scale, stages, np.sqrt(2))
        for _ in range(3):
            samples = rng.normal(0, sigma, npts) + 1j * rng.normal(0, sigma, npts)
            blocks.append(("random", scale, quantize(samples)))

        for position in (0, int(rng.integers(1, npts))):
            samples = np.zeros(npts, dtype=complex)
            samples[position] = 0.9 * FULL * np.exp(1j * rng.uniform(0, 2 * np.pi))
            blocks.append(("impulse", scale, quantize(samples)))

        # a tone can add coherently in every unscaled stage
        level = 0.9 * FULL / stage_gains(scale, stages, 2.0)
        for tone in (int(rng.integers(1, npts // 2)), npts - 3):
            phase = 2 * np.pi * tone * np.arange(npts) / npts + rng.uniform(0, 2 * np.pi)
            blocks.append(("tone", scale, quantize(level * np.exp(1j * phase))))

    # full scale with no scaling overflows in the first stages
    blocks.append(("full", 0, np.full(npts, FULL + 1j * FULL)))
    signs = rng.choice([-FULL - 1, FULL], (2, npts))
    blocks.append(("full", 0, signs[0] + 1j * signs[1]))
    return blocks


def tone(npts, frequency, phase, amplitude):
    """A tone whose components are clipped to plus or minus FULL."""
    values = amplitude * np.exp(1j * (2 * np.pi * frequency * np.arange(npts) / npts + phase))
    re = np.clip(np.round(values.real), -FULL, FULL)
    im = np.clip(np.round(values.imag), -FULL, FULL)
    return re.astype(np.int64) + 1j * im.astype(np.int64)


def saturation_points(samples, inverse, scale, keep):
    _, _, events = fft_model.transform(samples.real.astype(np.int64), samples.imag.astype(np.int64), bool(inverse),
                                       scale, keep)
    return {(kind, stage) for kind, stage, _ in events}


def edge_pair(npts, inverse, scale, keep, frequency, phase, target, high):
    """Bisect a tone's amplitude to the last level without saturation and the first with it."""
    low = 0.0
    for _ in range(24):
        middle = (low + high) / 2
        hit = saturation_points(tone(npts, frequency, phase, middle), inverse, scale, keep)
        if hit:
            high = middle
        else:
            low = middle
    below = tone(npts, frequency, phase, low)
    above = tone(npts, frequency, phase, high)
    if saturation_points(below, inverse, scale, keep) or saturation_points(above, inverse, scale, keep) != {target}:
        return None
    return below, above


def butterfly_blocks(npts, inverse, keep, rng):
    """For each stage, a tone that saturates that stage alone, and the same tone just below it."""
    stages = npts.bit_length() - 1
    full = (1 << stages) - 1
    blocks = []
    for stage in range(stages):
        scale = full & ~(1 << stage)
        for _ in range(2000):
            frequency = int(rng.integers(0, npts))
            phase = rng.uniform(0, 2 * np.pi)
            if saturation_points(tone(npts, frequency, phase, 1.5 * FULL), inverse, scale, keep) != {
                    ("butterfly", stage)}:
                continue
            pair = edge_pair(npts, inverse, scale, keep, frequency, phase, ("butterfly", stage), 1.5 * FULL)
            if pair:
                blocks.append((f"edge_butterfly{stage}", scale, pair[0]))
                blocks.append((f"sat_butterfly{stage}", scale, pair[1]))
                break
        else:
            raise RuntimeError(f"no tone saturates butterfly stage {stage} of {npts} points alone")
    return blocks


def multiplier_blocks(npts, inverse, keep, rng):
    """For each twiddle stage, a clipped tone that saturates one of its products alone."""
    stages = npts.bit_length() - 1
    full = (1 << stages) - 1
    blocks = []
    for stage in fft_model.twiddle_stages(npts):
        for _ in range(5000):
            frequency = int(rng.integers(0, npts))
            phase = rng.uniform(0, 2 * np.pi)
            amplitude = rng.uniform(1.0, 1.5) * FULL
            samples = tone(npts, frequency, phase, amplitude)
            if saturation_points(samples, inverse, full, keep) == {("multiplier", stage)}:
                blocks.append((f"sat_multiplier{stage}", full, samples))
                break
        else:
            raise RuntimeError(f"no tone saturates a product of twiddle stage {stage} of {npts} points alone")
    return blocks


def halved_preimage(out_re, out_im, npts, stage):
    """Input of a halved butterfly stage that gives the wanted output, or None."""
    top, bottom, folded = fft_model.pairs(npts, stage)
    in_re = np.zeros(npts, dtype=np.int64)
    in_im = np.zeros(npts, dtype=np.int64)
    for t, b, fold in zip(top, bottom, folded):
        solved = []
        for part in ((out_re[t], out_re[b]), (out_im[t], out_im[b])):
            found = None
            # sums that the round half to even takes back to each wanted value
            sums = [[2 * o] + ([2 * o - 1, 2 * o + 1] if o % 2 == 0 else []) for o in part]
            for first, second in itertools.product(*sums):
                if (first + second) % 2:
                    continue
                upper, v = (first + second) // 2, (first - second) // 2
                if fft_model.LEAST <= upper <= fft_model.MOST and fft_model.LEAST <= v <= fft_model.MOST:
                    found = (upper, v)
                    break
            if found is None:
                return None
            solved.append(found)
        (upper_re, v_re), (upper_im, v_im) = solved
        in_re[t], in_im[t] = upper_re, upper_im
        if fold:
            # v = -j * in(b), so in(b) = j * v
            if v_re == fft_model.LEAST:
                return None
            in_re[b], in_im[b] = -v_im, v_re
        else:
            in_re[b], in_im[b] = v_re, v_im
    return in_re, in_im


def twiddle_preimage(out_re, out_im, npts, stage):
    kind, _, _, _ = fft_model.twiddle_table(npts, stage)
    if np.any((kind == 2) & ((out_re != 0) | (out_im != 0))):
        return None
    in_re = out_re.copy()
    in_im = out_im.copy()
    minus = kind == 1
    if np.any(out_im[minus] == fft_model.LEAST):
        return None
    in_re[minus] = -out_im[minus]
    in_im[minus] = out_re[minus]
    return in_re, in_im


def minus_j_blocks(npts, inverse, keep):
    """For each twiddle stage, an all-halved block whose only large point is a -j point with re = -2^15.

    No tone gives exactly -2^15 at such a point, so the input is worked back
    from the wanted stage output through the halved stages before it.
    """
    stages = npts.bit_length() - 1
    full = (1 << stages) - 1
    exponents = {s: fft_model.twiddle_exponents(npts, s) for s in fft_model.twiddle_stages(npts)}
    blocks = []
    for stage in fft_model.twiddle_stages(npts):
        exponent, span = exponents[stage]
        made = None
        for point in np.flatnonzero(exponent == span // 4):
            for value_im in (0, 1000, -1000):
                out_re = np.zeros(npts, dtype=np.int64)
                out_im = np.zeros(npts, dtype=np.int64)
                out_re[point] = fft_model.LEAST
                out_im[point] = value_im
                values = (out_re, out_im)
                for back in range(stage, -1, -1):
                    if back < stage and back in exponents:
                        values = twiddle_preimage(*values, npts, back)
                        if values is None:
                            break
                    values = halved_preimage(*values, npts, back)
                    if values is None:
                        break
                if values is None:
                    continue
                in_re, in_im = values
                samples = in_im + 1j * in_re if inverse else in_re + 1j * in_im
                if saturation_points(samples, inverse, full, keep) == {("minus_j", stage)}:
                    made = samples
                    break
            if made is not None:
                break
        if made is None:
            raise RuntimeError(f"no block saturates only the -j points of stage {stage} of {npts} points")
        blocks.append((f"sat_minus_j{stage}", full, made))
    return blocks


def dropped_blocks(npts, inverse, keep, rng):
    """A tone that saturates the last stage only in bins outside the kept range."""
    stages = npts.bit_length() - 1
    scale = ((1 << stages) - 1) & ~(1 << (stages - 1))
    for _ in range(2000):
        frequency = int(rng.integers(0, npts))
        phase = rng.uniform(0, 2 * np.pi)
        samples = tone(npts, frequency, phase, 1.5 * FULL)
        everywhere = saturation_points(samples, inverse, scale, None)
        if everywhere == {("butterfly", stages - 1)} and not saturation_points(samples, inverse, scale, keep):
            return [("dropped_butterfly", scale, samples)]
    raise RuntimeError(f"no tone saturates only dropped bins of {npts} points")


def halving_blocks(npts, inverse, keep):
    """Every stage halved, with one first-stage pair of FULL and -FULL - 1.

    Their difference of 2^W - 1 halves to 2^(W-1) under round half to even,
    one more than the largest word. The transform chapter holds that a halved
    result never saturates, so the model clamps it to the largest word and
    expects sat, and these blocks form a test of their own.
    """
    stages = npts.bit_length() - 1
    full = (1 << stages) - 1
    samples = np.zeros(npts, dtype=complex)
    samples[0] = FULL if not inverse else 1j * FULL
    samples[npts // 2] = -FULL - 1 if not inverse else 1j * (-FULL - 1)
    if saturation_points(samples, inverse, full, keep) != {("halving", 0)}:
        raise RuntimeError(f"the halving block of {npts} points does not reach its corner")
    return [("halving0", full, samples)]


def expected(samples, inverse):
    # the inverse is N times the inverse DFT
    if inverse:
        return np.conj(np.fft.fft(np.conj(samples)))
    return np.fft.fft(samples)


def engine_name(npts, inverse, keep):
    name = f"fft{npts}_{'inv' if inverse else 'fwd'}"
    return name + "_keep" if keep else name


def write_engine(out, rng, npts, inverse, keep, corner):
    name = engine_name(npts, inverse, keep)
    if corner:
        blocks = halving_blocks(npts, inverse, keep)
    else:
        blocks = blocks_for(npts, rng)

        # Saturation points come from their own generator so that the blocks
        # above stay the same.
        edge_rng = np.random.default_rng([npts, inverse, 0 if keep is None else 1])
        blocks += butterfly_blocks(npts, inverse, keep, edge_rng)
        blocks += multiplier_blocks(npts, inverse, keep, edge_rng)
        blocks += minus_j_blocks(npts, inverse, keep)
        if keep:
            blocks += dropped_blocks(npts, inverse, keep, edge_rng)
    if len(blocks) > MAX_BLOCKS:
        raise RuntimeError(f"{name}: {len(blocks)} blocks, the driver holds {MAX_BLOCKS}")
    blocks = [blocks[k] for k in rng.permutation(len(blocks))]

    entries = []
    for kind, scale, samples in blocks:
        points = saturation_points(samples, inverse, scale, keep)
        saturates = bool(points)
        if kind == "full" and not saturates:
            raise RuntimeError(f"{name}: a full-scale block does not saturate")
        # a block that clamps only outputs outside the kept bins has no sat but no exact result either
        clamped = saturates or bool(saturation_points(samples, inverse, scale, None))
        entries.append({"kind": kind, "scale": scale, "saturates": saturates, "clamped": clamped,
                        "points": sorted(f"{point}{stage}" for point, stage in points)})

    # per block: scale bits, and bit 16 set where the block must saturate
    with open(out / f"{name}_in.hex", "w") as data, open(out / f"{name}_cfg.hex", "w") as cfg:
        for (kind, scale, samples), entry in zip(blocks, entries):
            cfg.write(f"{scale | int(entry['saturates']) << 16:05x}\n")
            for value in samples:
                data.write(f"{int(value.imag) & 0xFFFF:04x}{int(value.real) & 0xFFFF:04x}\n")
    with open(out / f"{name}_count.hex", "w") as count:
        count.write(f"{len(blocks):x}\n")

    results = [expected(samples, inverse) / 2.0 ** bin(scale).count("1") for _, scale, samples in blocks]
    np.save(out / f"{name}_expect.npy", np.array(results))
    np.save(out / f"{name}_samples.npy", np.array([samples for _, _, samples in blocks]))
    return {"name": name, "npts": npts, "inverse": inverse, "keep": keep, "blocks": entries}


def main(configs=CONFIGS, corner=False):
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(2026)
    manifest = [write_engine(out, rng, npts, inverse, keep, corner) for npts, inverse, keep in configs]
    with open(out / "fft_manifest.json", "w") as handle:
        json.dump(manifest, handle, indent=1)


if __name__ == "__main__":
    main()
