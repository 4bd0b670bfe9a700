"""Bit-exact model of the block FFT arithmetic and its rounding-noise bound."""
import functools
import math

import numpy as np

W = 16
MOST = 2 ** (W - 1) - 1
LEAST = -(2 ** (W - 1))
TW_SHIFT = 15


def log2(npts):
    return npts.bit_length() - 1


def bit_reverse(value, bits):
    return int(f"{value:0{bits}b}"[::-1], 2)


def round_half_up(value):
    return math.floor(value + 0.5)


def twiddle_stages(npts):
    """Odd butterfly stages that are followed by a twiddle stage."""
    return [s for s in range(1, log2(npts), 2) if npts >> (s - 1) >= 8]


def twiddle_exponents(npts, stage):
    span = npts >> (stage - 1)
    q = np.arange(npts) % span
    h = q // (span // 2)
    t = (q % (span // 2)) // (span // 4)
    u = q % (span // 4)
    return u * (h + 2 * t), span


@functools.lru_cache(maxsize=None)
def twiddle_table(npts, stage):
    """Per point: kind (0 pass, 1 minus j, 2 multiplier) and the 16-bit factor."""
    exponent, span = twiddle_exponents(npts, stage)
    kind = np.where(exponent == 0, 0, np.where(exponent == span // 4, 1, 2))
    angle = 2 * np.pi * exponent * 2 ** (stage - 1) / npts
    factor_re = np.array([round_half_up(math.cos(a) * 2**TW_SHIFT) for a in angle], dtype=np.int64)
    factor_im = np.array([round_half_up(-math.sin(a) * 2**TW_SHIFT) for a in angle], dtype=np.int64)
    return kind, factor_re, factor_im, angle


@functools.lru_cache(maxsize=None)
def pairs(npts, stage):
    half = (npts >> stage) // 2
    j = np.arange(npts // 2)
    top = (j // half) * 2 * half + j % half
    folded = (stage % 2 == 1) & ((j // half) % 2 == 1)
    return top, top + half, folded


def halve_even(value):
    """Halving with round half to even, exact on integers."""
    quotient = value >> 1
    odd = (value & 1) == 1
    return quotient + (odd & ((quotient & 1) == 1))


def saturate(value):
    clipped = np.clip(value, LEAST, MOST)
    return clipped, clipped != value


def round_product(value):
    rounded = (value + (1 << (TW_SHIFT - 1))) >> TW_SHIFT
    return saturate(rounded)


def transform(samples_re, samples_im, inverse=False, scale=0, keep=None):
    """Engine output for one block.

    Returns the bins (re, im) in natural order and the list of saturation
    points hit, each as (kind, stage, point) with kind "butterfly", "minus_j"
    or "multiplier". keep is the range of bins whose last stage counts.
    """
    npts = len(samples_re)
    stages = log2(npts)
    re = np.array(samples_re, dtype=np.int64)
    im = np.array(samples_im, dtype=np.int64)
    if inverse:
        re, im = im, re
    events = []
    twiddled = twiddle_stages(npts)
    for stage in range(stages):
        top, bottom, folded = pairs(npts, stage)
        v_re = np.where(folded, im[bottom], re[bottom])
        v_im = np.where(folded, -re[bottom], im[bottom])
        sums = ((top, re[top] + v_re, im[top] + v_im), (bottom, re[top] - v_re, im[top] - v_im))
        new_re = np.empty_like(re)
        new_im = np.empty_like(im)
        for points, part_re, part_im in sums:
            if scale >> stage & 1:
                # Only a sum of 2^W - 1 rounds to 2^(W-1), which does not fit. It is
                # kept at the largest word and recorded apart from the saturation points.
                new_re[points], flag_re = saturate(halve_even(part_re))
                new_im[points], flag_im = saturate(halve_even(part_im))
                for point in points[flag_re | flag_im]:
                    events.append(("halving", stage, int(point)))
                continue
            new_re[points], flag_re = saturate(part_re)
            new_im[points], flag_im = saturate(part_im)
            for point in points[flag_re | flag_im]:
                bin_index = bit_reverse(int(point), stages)
                if stage < stages - 1 or keep is None or keep[0] <= bin_index < keep[1]:
                    events.append(("butterfly", stage, int(point)))
        re, im = new_re, new_im
        if stage in twiddled:
            kind, factor_re, factor_im, _ = twiddle_table(npts, stage)
            new_re = re.copy()
            new_im = im.copy()
            minus = kind == 1
            new_re[minus] = im[minus]
            negated, flags = saturate(-re[minus])
            new_im[minus] = negated
            for point in np.flatnonzero(minus)[flags]:
                events.append(("minus_j", stage, int(point)))
            general = kind == 2
            product_re, flag_re = round_product(re[general] * factor_re[general] - im[general] * factor_im[general])
            product_im, flag_im = round_product(re[general] * factor_im[general] + im[general] * factor_re[general])
            new_re[general] = product_re
            new_im[general] = product_im
            for point in np.flatnonzero(general)[flag_re | flag_im]:
                events.append(("multiplier", stage, int(point)))
            re, im = new_re, new_im
    order = [bit_reverse(k, stages) for k in range(npts)]
    out_re, out_im = re[order], im[order]
    if inverse:
        out_re, out_im = out_im, out_re
    return out_re, out_im, events


def noise_terms(npts, scale):
    """Per-bin output noise variance per component from the rounding model.

    Halving a sum of integers gives an error of 0 or plus or minus 1/2 with
    equal odds of an odd sum, a variance of 1/8. The product rounding of
    kb_cmul discards 15 bits, a variance of 1/12. Either error reaches every
    later stage through butterflies and unit twiddles, gaining 2 g^2 in
    power per stage, with g = 1/2 for a halved stage. Returns the variance per
    bin without the twiddle quantization, and the factor per bin that
    multiplies the output signal power for that quantization.
    """
    stages = log2(npts)
    rounding = np.zeros(npts)
    quantization = np.zeros(npts)
    twiddled = twiddle_stages(npts)
    for stage in range(stages):
        power_gain = 0.25 if scale >> stage & 1 else 1.0
        top, bottom, _ = pairs(npts, stage)
        for values in (rounding, quantization):
            merged = power_gain * (values[top] + values[bottom])
            values[top] = merged
            values[bottom] = merged
        if scale >> stage & 1:
            rounding += 1 / 8
        if stage in twiddled:
            kind, factor_re, factor_im, angle = twiddle_table(npts, stage)
            general = kind == 2
            rounding[general] += 1 / 12
            # error of the quantized twiddle relative to the exact one
            error = (factor_re + 1j * factor_im) / 2**TW_SHIFT - np.exp(-1j * angle)
            # the signal power here is the output power over the power gain of the later stages
            later = 1.0
            for after in range(stage + 1, stages):
                later *= 0.5 if scale >> after & 1 else 2.0
            quantization += np.where(general, np.abs(error) ** 2, 0.0) / later
    order = [bit_reverse(k, stages) for k in range(npts)]
    return rounding[order], quantization[order]


# Peak bound in standard deviations of the worst bin. A Gaussian error
# exceeds 5.5 sigma with a probability of 3.8e-8 per component, so about
# 4e-3 over the 100,000 components that both tests compare.
PEAK_SIGMAS = 5.5


def error_bound(npts, scale, signal_power=0.0):
    """rms over the bins, worst-bin sigma and peak in output LSB.

    signal_power is the mean square of one output component. The quantization
    term is exact only for white signals, where every point of a stage
    carries the same power, and is an average over the twiddles otherwise.
    """
    rounding, quantization = noise_terms(npts, scale)
    variance = rounding + quantization * signal_power
    rms = math.sqrt(float(np.mean(variance)))
    worst = math.sqrt(float(np.max(variance)))
    return rms, worst, PEAK_SIGMAS * worst

