import sys
import numpy as np

S = 32
N = 4 * S
HALF = N // 2
BLOCKS = 16
# tone matrices averaged before the determinant
WINDOW = 8
PHASES = np.arange(-8, 8) / 16.0
FO_PHASES = [-0.25, 0.0, 0.25]
# 2.5 GHz at 24.576 GS/s
FO = 2.5 / 24.576
# tone averages of each case spread over this many octaves around the block magnitude
SPREAD = (-6.0, 4.0)
ROLLOFF = 0.1


def rrc_spectrum(length):
    f = np.abs(np.fft.fftfreq(length) * 2.0)
    h = np.zeros(length)
    h[f <= (1 - ROLLOFF) / 2] = 1.0
    edge = (f > (1 - ROLLOFF) / 2) & (f <= (1 + ROLLOFF) / 2)
    h[edge] = np.sqrt(0.5 * (1 + np.cos(np.pi / ROLLOFF * (f[edge] - (1 - ROLLOFF) / 2))))
    return h


def random_sop(rng):
    a = rng.normal(size=4)
    a /= np.linalg.norm(a)
    return np.array([[a[0] + 1j * a[1], a[2] + 1j * a[3]], [-a[2] + 1j * a[3], a[0] - 1j * a[1]]])


def waveform(rng, nsym, tau, dgd, sop, fo):
    length = 2 * nsym
    f = np.fft.fftfreq(length)
    h = rrc_spectrum(length)
    spectra = []
    for _ in range(2):
        u = np.zeros(length, dtype=complex)
        u[::2] = (rng.choice([-1, 1], nsym) + 1j * rng.choice([-1, 1], nsym)) / np.sqrt(2)
        spectra.append(np.fft.fft(u) * h * np.exp(-2j * np.pi * f * tau))
    x = spectra[0] * np.exp(-1j * np.pi * f * dgd)
    y = spectra[1] * np.exp(1j * np.pi * f * dgd)
    x, y = sop[0, 0] * x + sop[0, 1] * y, sop[1, 0] * x + sop[1, 1] * y
    n = np.arange(length)
    rot = np.exp(2j * np.pi * fo * n)
    x = np.fft.ifft(x) * rot
    y = np.fft.ifft(y) * rot
    p = np.sqrt(np.mean(np.abs(x) ** 2 + np.abs(y) ** 2) / 2)
    return x / p, y / p


def to_spectrum(block):
    # bins as kb_cd delivers them: 12-bit samples at unit power with one spare bit, 3 of 7 stages halved
    s = np.round(block * 512) * 2
    spec = np.fft.fft(s) / 8
    return np.clip(np.round(spec.real), -32768, 32767).astype(np.int64) + 1j * np.clip(np.round(spec.imag), -32768, 32767).astype(np.int64)


def spectrum_word(spec):
    # one hex word per block, bin 0 in the low 32 bits, real part below imaginary
    v = 0
    for k in range(len(spec)):
        v |= (int(spec[k].real) & 0xFFFF) << (32 * k)
        v |= (int(spec[k].imag) & 0xFFFF) << (32 * k + 16)
    return f"{v:0{len(spec) * 8}x}"


def round_sat(v, shift, width):
    v = np.asarray(v, dtype=object)
    r = (v + (1 << (shift - 1))) >> shift if shift else v
    lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.array([min(max(int(e), lo), hi) for e in np.atleast_1d(r)], dtype=object)


def cmul(ar, ai, br, bi, shift, width):
    return round_sat(ar * br - ai * bi, shift, width), round_sat(ar * bi + ai * br, shift, width)


def detector(sx, sy, history):
    a = {"x": sx, "y": sy}
    tones = {}
    for pair in ("xx", "xy", "yx", "yy"):
        lo = a[pair[0]][:HALF]
        hi = a[pair[1]][HALF:]
        ar = np.array([int(v) for v in lo.real], dtype=object)
        ai = np.array([int(v) for v in lo.imag], dtype=object)
        br = np.array([int(v) for v in hi.real], dtype=object)
        bi = -np.array([int(v) for v in hi.imag], dtype=object)
        pr, pi = cmul(ar, ai, br, bi, 12, 24)
        tones[pair] = (round_sat([sum(pr)], 0, 18)[0], round_sat([sum(pi)], 0, 18)[0])
    history.append(dict(tones))
    del history[:-WINDOW]
    for pair in tones:
        # floor of the mean, the window being empty (zero) after reset
        tones[pair] = tuple(sum(int(h[pair][part]) for h in history) // WINDOW for part in (0, 1))
    mr, mi = cmul(tones["xx"][0], tones["xx"][1], tones["yy"][0], tones["yy"][1], 4, 32)
    cr, ci = cmul(tones["xy"][0], tones["xy"][1], tones["yx"][0], tones["yx"][1], 4, 32)
    det_re = int(mr[0]) - int(cr[0])
    det_im = int(mi[0]) - int(ci[0])
    return det_re, det_im


def magnitude(det_re, det_im):
    hi = max(abs(det_re), abs(det_im))
    lo = min(abs(det_re), abs(det_im))
    return hi + (lo >> 2) + (lo >> 3)


def normalization(average):
    # leading one of max(A, 2^14), the four bits below it and floor(4096 / (17 + f))
    clamped = max(average, 1 << 14)
    lead = clamped.bit_length() - 1
    frac = (clamped >> (lead - 4)) & 15
    return lead - 14, 4096 // (17 + frac), frac


def saturate(value, width):
    return min(max(value, -(1 << (width - 1))), (1 << (width - 1)) - 1)


def normalize(det_im, shift, recip):
    return saturate((saturate(det_im >> shift, 18) * recip) >> 8, 16)


def main(out):
    rng = np.random.default_rng(21)
    cases = []
    for dgd in (0.0, 1.0, 3.0):
        for tau in PHASES:
            cases.append((dgd, tau, 0.0))
    for dgd in (1.0, 3.0):
        for tau in FO_PHASES:
            cases.append((dgd, tau, FO))
    stim = open(f"{out}/stim.hex", "w")
    expect = open(f"{out}/expect.txt", "w")
    labels = open(f"{out}/cases.txt", "w")
    norms = open(f"{out}/norm.txt", "w")
    nblocks = 0
    history = []
    for dgd, tau, fo in cases:
        sop = random_sop(rng)
        scale = 2.0 ** rng.uniform(*SPREAD)
        x, y = waveform(rng, 64 * (BLOCKS + 2), tau, dgd, sop, fo)
        for b in range(BLOCKS):
            start = 64 * (b + 1)
            sx = to_spectrum(x[start:start + N])
            sy = to_spectrum(y[start:start + N])
            stim.write(f"{spectrum_word(sx)} {spectrum_word(sy)}\n")
            det_re, det_im = detector(sx, sy, history)
            average = int(magnitude(det_re, det_im) * scale)
            shift, recip, frac = normalization(average)
            err = normalize(det_im, shift, recip)
            expect.write(f"{det_re} {det_im} {err}\n")
            norms.write(f"{shift} {recip} {frac}\n")
            labels.write(f"{dgd} {tau} {fo}\n")
            nblocks += 1
    for f in (stim, expect, labels, norms):
        f.close()
    with open(f"{out}/count.txt", "w") as f:
        f.write(f"{nblocks}\n")


if __name__ == "__main__":
    main(sys.argv[1])
