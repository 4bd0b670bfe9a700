import os
import sys
import numpy as np

import importlib.util  # noqa: E402

_spec = importlib.util.spec_from_file_location(
    "tr_det_gen", os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tr_det", "gen.py"))
_tr_det = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(_tr_det)
random_sop = _tr_det.random_sop
rrc_spectrum = _tr_det.rrc_spectrum
spectrum_word = _tr_det.spectrum_word

N = 128
HALF = N // 2
GROUP_BLOCKS = 8
DUMPS = 6
CD_BETA = 162411
LEVELS = (1.2, 2.0)


def saturate(v, width):
    lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip(v, lo, hi)


def round_sat(v, shift, width):
    return saturate((v + (1 << (shift - 1))) >> shift if shift else v, width)


def waveform(rng, nsym, psnm, dgd, sop, level):
    length = 2 * nsym
    f = np.fft.fftfreq(length)
    h = rrc_spectrum(length)
    # dispersion phase per 192 MHz bin squared, in 2^-40 turn per ps/nm
    bins = f * N
    chirp = np.exp(2j * np.pi * CD_BETA * psnm * bins**2 / 2.0**40)
    spectra = []
    for _ in range(2):
        u = np.zeros(length, dtype=complex)
        u[::2] = (rng.choice([-1, 1], nsym) + 1j * rng.choice([-1, 1], nsym)) / np.sqrt(2)
        spectra.append(np.fft.fft(u) * h * chirp)
    x = spectra[0] * np.exp(-1j * np.pi * f * dgd)
    y = spectra[1] * np.exp(1j * np.pi * f * dgd)
    x, y = sop[0, 0] * x + sop[0, 1] * y, sop[1, 0] * x + sop[1, 1] * y
    x = np.fft.ifft(x)
    y = np.fft.ifft(y)
    p = np.sqrt(np.mean(np.abs(x) ** 2 + np.abs(y) ** 2) / 2)
    return x * level / p, y * level / p


def to_spectrum(block, points):
    # bins at the scale of kb_cd at the default forward scaling, power 2 for unit input
    spec = np.fft.fft(np.round(block * 512) * 2) / np.sqrt(points / 2)
    re = np.clip(np.round(spec.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(spec.imag), -32768, 32767).astype(np.int64)
    return re + 1j * im


def slope(blocks):
    # 24-bit products, 27-bit sums of 8 blocks, determinant >> 6 into 28 bits,
    # neighbour products >> 24 into 32 bits, their sum saturated to 32 bits
    sums = {p: np.zeros(HALF, dtype=np.int64) for p in ("xx", "xy", "yx", "yy")}
    sums = {p: [np.zeros(HALF, dtype=np.int64), np.zeros(HALF, dtype=np.int64)] for p in sums}
    for sx, sy in blocks:
        a = {"x": sx, "y": sy}
        for pair in sums:
            lo = a[pair[0]][:HALF]
            hi = a[pair[1]][HALF:]
            ar, ai = lo.real.astype(np.int64), lo.imag.astype(np.int64)
            br, bi = hi.real.astype(np.int64), -hi.imag.astype(np.int64)
            pr = round_sat(ar * br - ai * bi, 12, 24)
            pi = round_sat(ar * bi + ai * br, 12, 24)
            sums[pair][0] = saturate(sums[pair][0] + pr, 27)
            sums[pair][1] = saturate(sums[pair][1] + pi, 27)
    (t0r, t0i), (t1r, t1i), (t2r, t2i), (t3r, t3i) = (sums[p] for p in ("xx", "xy", "yx", "yy"))
    det_r = round_sat((t0r * t3r - t0i * t3i) - (t1r * t2r - t1i * t2i), 6, 28)
    det_i = round_sat((t0r * t3i + t0i * t3r) - (t1r * t2i + t1i * t2r), 6, 28)
    nr = round_sat(det_r[1:] * det_r[:-1] + det_i[1:] * det_i[:-1], 24, 32)
    ni = round_sat(det_i[1:] * det_r[:-1] - det_r[1:] * det_i[:-1], 24, 32)
    return int(saturate(int(nr.sum()), 32)), int(saturate(int(ni.sum()), 32))


def main(out, syms=32):
    global N, HALF
    N = 4 * syms
    HALF = N // 2
    rng = np.random.default_rng(27)
    cases = []
    for psnm in (0, 2000, -2000):
        for dgd in (0.0, 1.0):
            cases.append((psnm, dgd, rng.uniform(*LEVELS)))
    # weak input, where most neighbour products round to zero, and strong input near the output limit
    cases.append((1000, 0.5, 0.5))
    cases.append((0, 0.5, 4.0))
    stim = open(f"{out}/stim.hex", "w")
    expect = open(f"{out}/expect.txt", "w")
    labels = open(f"{out}/cases.txt", "w")
    nblocks = 0
    for psnm, dgd, level in cases:
        sop = random_sop(rng)
        nsym = syms * (GROUP_BLOCKS * DUMPS + 2)
        x, y = waveform(rng, nsym, psnm, dgd, sop, level)
        blocks = []
        for b in range(GROUP_BLOCKS * DUMPS):
            start = 2 * syms * (b + 1)
            sx = to_spectrum(x[start:start + N], N)
            sy = to_spectrum(y[start:start + N], N)
            blocks.append((sx, sy))
            stim.write(f"{spectrum_word(sx)} {spectrum_word(sy)}\n")
            nblocks += 1
        for d in range(DUMPS):
            re, im = slope(blocks[GROUP_BLOCKS * d:GROUP_BLOCKS * (d + 1)])
            expect.write(f"{re} {im}\n")
            labels.write(f"{psnm} {dgd} {level:.3f}\n")
    for f in (stim, expect, labels):
        f.close()
    with open(f"{out}/count.txt", "w") as f:
        f.write(f"{nblocks}\n")


if __name__ == "__main__":
    main(sys.argv[1])
