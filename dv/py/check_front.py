#!/usr/bin/env python3
import sys

import numpy as np
from scipy.interpolate import lagrange

CD_BETA = 162411

# rms and largest error of the block fft chapter, by size and scaling
FFT_BOUNDS = {
    "all": {64: (1.0, 4), 128: (1.0, 4), 256: (1.0, 4), 512: (1.0, 4)},
    "none": {64: (1.5, 6), 128: (2.0, 10), 256: (3.0, 14), 512: (4.0, 20)},
    "alternate": {64: (1.25, 6), 128: (1.5, 8), 256: (2.0, 12), 512: (2.0, 16)},
}

CMA_RADIUS = [262144, 346030, 362008]
RINGS = {
    1: [471859, 262144, 52429],
    2: [611669, 461873, 362008, 312076, 212212, 162280, 112347, 62415, 12483],
}

failures = []


def load(path):
    vectors = {}
    for line in open(path):
        fields = line.split()
        values = np.array(fields[2:], dtype=np.int64).reshape(-1, 2)
        vectors[fields[0]] = values[:, 0] + 1j * values[:, 1]
    return vectors


def check(name, value, bound, unit="LSB"):
    verdict = "ok" if value <= bound else "FAIL"
    print(f"{verdict:4} {name}: {value:.3f} {unit}, bound {bound} {unit}")
    if value > bound:
        failures.append(name)


def scaling_kind(scale, stages):
    used = scale & ((1 << stages) - 1)
    if used == (1 << stages) - 1:
        return "all"
    if used in (0x155 & ((1 << stages) - 1), 0x0AA & ((1 << stages) - 1)):
        return "alternate"
    return "none"


def reference_fft(x, scale, inverse):
    stages = int(np.log2(len(x)))
    gain = 2.0 ** -bin(scale & ((1 << stages) - 1)).count("1")
    if inverse:
        return np.fft.ifft(x) * len(x) * gain
    return np.fft.fft(x) * gain


def check_fft(v, syms):
    points = 4 * syms
    for size in (points, points // 2):
        stages = int(np.log2(size))
        for inverse in (0, 1):
            for scale in (0x1FF, 0x000, 0x0AA, 0x155):
                errors = []
                for trial in range(4):
                    tag = f"fft_{size}_{inverse}_{scale}_{trial}"
                    ideal = reference_fft(v[tag + "_in"], scale, inverse)
                    errors.append(v[tag + "_out"] - ideal)
                errors = np.concatenate(errors)
                parts = np.concatenate([errors.real, errors.imag])
                rms_bound, max_bound = FFT_BOUNDS[scaling_kind(scale, stages)][size]
                name = f"fft {size} {'inverse' if inverse else 'forward'} scale 0x{scale:03x}"
                check(name + " rms", np.sqrt(np.mean(parts**2)), rms_bound)
                check(name + " max", np.max(np.abs(parts)), max_bound)


def exact_coefficients(psnm, negate, points):
    d_eff = -psnm if negate else psnm
    k = np.arange(points)
    ks = np.where(k < points // 2, k, k - points).astype(object)
    phase = np.array([(d_eff * CD_BETA * int(q) * int(q)) % (1 << 40) for q in ks], dtype=np.float64)
    return 16384 * np.exp(-2j * np.pi * phase / 2.0**40)


def check_dispersion(v, syms):
    points = 4 * syms
    worst = 0
    for psnm in (0, 1, -1, 5000, -12000, 131071):
        error = v[f"coef_{psnm}"] - exact_coefficients(psnm, False, points)
        worst = max(worst, np.max(np.abs(np.concatenate([error.real, error.imag]))))
    check("dispersion coefficients against exp(-j 2 pi phi)", worst, 2)

    h = exact_coefficients(5000, True, points)
    errors = []
    for word in (1, 2):
        for pol in "xy":
            block = 2 * np.concatenate([v[f"cd_in_{pol}_{word - 1}"], v[f"cd_in_{pol}_{word}"]])
            ideal = reference_fft(block, 0x0AA, 0) * h / 16384
            errors.append(v[f"cd_out_{pol}_{word}"] - ideal)
    parts = np.concatenate([np.concatenate([e.real, e.imag]) for e in errors])
    check("dispersion path rms", np.sqrt(np.mean(parts**2)), FFT_BOUNDS["alternate"][points][0] + 0.5)
    check("dispersion path max", np.max(np.abs(parts)), FFT_BOUNDS["alternate"][points][1] + 1)


def check_interpolator(v, syms):
    samples = 2 * syms
    worst = 0
    for word in range(1, 7):
        mu = int(v[f"farrow_mu_{word}"][0].real)
        d = mu + 32768
        p, frac = d >> 14, (d & 16383) / 16384.0
        history = np.concatenate([v[f"farrow_in_x_{word - 1}"], v[f"farrow_in_x_{word}"]])
        polynomial_re = [None] * samples
        ideal = np.zeros(samples, dtype=complex)
        for n in range(samples):
            nodes = np.array([history[samples + n - p + 1 - i] for i in range(4)])
            # nodes at delays 0..3, evaluated at delay 1 + frac
            re = lagrange(np.arange(4), nodes.real)(1 + frac)
            im = lagrange(np.arange(4), nodes.imag)(1 + frac)
            ideal[n] = re + 1j * im
            polynomial_re[n] = re
        error = v[f"farrow_out_x_{word}"] - ideal
        worst = max(worst, np.max(np.abs(np.concatenate([error.real, error.imag]))))
    check("interpolator against lagrange", worst, 2)


def check_detector(v, syms):
    points = 4 * syms
    worst = 0
    for block in range(4):
        x, y = v[f"det_x_{block}"], v[f"det_y_{block}"]
        spectra = [x, y]
        tone = []
        for pair in range(4):
            a, b = spectra[pair >> 1], spectra[pair & 1]
            tone.append(np.sum(a[: points // 2] * np.conj(b[points // 2 :])) / 4096)
        det = (tone[0] * tone[3] - tone[1] * tone[2]) / 16
        worst = max(worst, abs(v[f"det_det_{block}"][0] - det) / abs(det))
    check("determinant relative error", worst, 1e-2, "")


def check_butterfly(v, syms):
    points = 4 * syms
    half = points // 2
    worst = 0
    for block in range(3):
        tag = f"eq_{block}"
        w = v[tag + "_w"].reshape(4, points) / 8192
        spectra = [v[tag + "_x"], v[tag + "_y"]]
        for row, pol in enumerate("xy"):
            product = w[2 * row] * spectra[0] + w[2 * row + 1] * spectra[1]
            folded = product[:half] + product[half:]
            time = reference_fft(folded, 0x055, 1)
            ideal = time[syms // 2 : syms // 2 + syms] / 4
            error = v[f"{tag}_out_{pol}"] - ideal
            worst = max(worst, np.max(np.abs(np.concatenate([error.real, error.imag]))))
    check("butterfly, fold and inverse transform", worst, 3)


def check_blind_error(v):
    y = v["blind_in"] / 512
    power = np.abs(y) ** 2
    for fmt in range(3):
        for rde in (0, 1):
            if rde and fmt:
                rings = np.array(RINGS[fmt]) / 2.0**18
                # nearest ring on the squared radius, away from the decision levels
                index = np.argmin(np.abs(power[:, None] - rings[None, :]), axis=1)
                radius = rings[index]
                gaps = np.abs(power[:, None] - (rings[1:] + rings[:-1])[None, :] / 2)
                clear = np.min(gaps, axis=1) > 0.05
            else:
                radius = np.full(len(y), CMA_RADIUS[fmt] / 2.0**18)
                clear = np.ones(len(y), dtype=bool)
            ideal = y * (radius - power) * 2048
            keep = clear & (np.abs(ideal.real) < 32000) & (np.abs(ideal.imag) < 32000)
            error = (v[f"blind_{fmt}_{rde}"] - ideal)[keep]
            bound = 1 + np.abs(y[keep]) * 2
            excess = np.max(np.abs(np.concatenate([error.real, error.imag])) - np.concatenate([bound, bound]))
            check(f"blind error format {fmt} {'rde' if rde else 'cma'} excess", max(excess, 0.0), 0)


def check_gradient(v, syms):
    points = 4 * syms
    half = points // 2
    spectra = []
    for e in (v["grad_ex"], v["grad_ey"]):
        block = np.zeros(half, dtype=complex)
        block[syms // 2 : syms // 2 + syms] = e
        spectra.append(np.tile(reference_fft(block, 0x055, 0), 2))
    stored = [np.floor(s.real / 64 + 0.5) + 1j * np.floor(s.imag / 64 + 0.5) for s in (v["grad_sx"], v["grad_sy"])]
    # the direct sets start at a half-sample delay up to 9N/32 bins, rounded to 13 fraction bits
    bins = np.fft.fftfreq(points) * points
    delay = np.where(np.abs(bins) <= 9 * points // 32, np.exp(-1j * np.pi * bins / points), 0) * 8192
    seed = (np.floor(delay.real + 0.5) + 1j * np.floor(delay.imag + 0.5)) / 8192
    w = np.zeros((4, points), dtype=complex)
    for a in range(2):
        for b in range(2):
            gradient = spectra[a] * np.conj(stored[b]) / 2.0**15
            w[2 * a + b] = (seed if a == b else 0.0) + gradient * 2.0**-8
    error = v["grad_w"] - w.reshape(-1) * 8192
    check("coefficient update", np.max(np.abs(np.concatenate([error.real, error.imag]))), 1.5)


def check_constraint(v, syms):
    points = 4 * syms
    tap = np.where(np.arange(points) < points // 2, np.arange(points), np.arange(points) - points)
    for case in range(3):
        tag = f"cons_{case}"
        span = int(v[tag + "_span"][0].real)
        shift = int(v[tag + "_shift"][0].real)
        w_in = v[tag + "_w_in"].reshape(4, points) / 8192
        w_out = v[tag + "_w_out"].reshape(4, points) / 8192
        taps = np.fft.ifft(w_in, axis=1)
        read = v[tag + "_taps"].reshape(4, points) / 8192
        check(f"constraint span {span} shift {shift} tap read", np.max(np.abs(read - taps)) * 8192, 4)

        # taps moved by two per shift step, then cut to the span
        inside = (tap >= -(span // 2)) & (tap <= span - 1 - span // 2)
        wanted = np.where(inside[None, :], np.roll(taps, -2 * shift, axis=1), 0)
        after = np.fft.ifft(w_out, axis=1)
        check(f"constraint span {span} shift {shift} outside the span", np.max(np.abs(after[:, ~inside])) * 1024, 1)
        check(f"constraint span {span} shift {shift} inside the span",
              np.max(np.abs((after - wanted)[:, inside])) * 1024, 1)

        energy = np.sum(np.abs(taps) ** 2, axis=0)
        window = inside & (tap >= -16) & (tap < 16)
        centroid = np.sum(tap[window] * energy[window]) / np.sum(energy[window])
        moments = v[tag + "_moments"]
        model = moments[0].imag / moments[0].real
        check(f"constraint span {span} centroid", abs(model - centroid), 0.05, "taps")


def check_singular(v, syms):
    points = 4 * syms
    bins = [(j - 4) * points // 32 % points for j in range(8)]
    for case in range(5):
        tag = f"sing_{case}"
        w = v[tag + "_w"].reshape(4, points) / 8192
        a, b, c, d = (w[s, bins] for s in range(4))
        det = np.sum(np.abs(a * d - b * c) ** 2)
        norm = np.sum(((np.abs(a) ** 2 + np.abs(b) ** 2 + np.abs(c) ** 2 + np.abs(d) ** 2) / 2) ** 2)
        expected = np.sqrt(det / norm) < 32 / 256
        model = bool(v[tag + "_singular"][0].real)
        after = v[tag + "_after"].reshape(4, points)
        rows = v[tag + "_w"].reshape(4, points)
        if model:
            error = max(np.max(np.abs(after[2] + np.conj(rows[1]))), np.max(np.abs(after[3] - np.conj(rows[0]))))
        else:
            error = np.max(np.abs(after - rows))
        check(f"singular case {case} decision {model} against {expected}", 0 if model == expected else 1, 0, "")
        check(f"singular case {case} y row after the decision", error, 0)


def check_conditioner(v):
    # the deskew delays every lane by one sample at a zero skew
    out = v["ic_out_x"][1:] / 512
    ideal = v["ic_ideal_x"][:-1] / 4096
    # the loops fix power and orthogonality, not the common phase
    gain = np.vdot(ideal, out) / np.vdot(ideal, ideal)
    evm = np.sqrt(np.mean(np.abs(out - gain * ideal) ** 2) / np.mean(np.abs(gain * ideal) ** 2))
    check("conditioner EVM after 1,500 words", evm * 100, 3, "%")
    check("conditioner power error", abs(np.mean(np.abs(out) ** 2) - 1) * 100, 3, "%")


def main():
    path, syms = sys.argv[1], int(sys.argv[2])
    v = load(path)
    check_fft(v, syms)
    check_dispersion(v, syms)
    check_interpolator(v, syms)
    check_detector(v, syms)
    check_butterfly(v, syms)
    check_blind_error(v)
    check_gradient(v, syms)
    check_constraint(v, syms)
    check_singular(v, syms)
    check_conditioner(v)
    if failures:
        print(f"FAIL front model: {len(failures)} checks over their bound")
        return 1
    print("PASS front model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
