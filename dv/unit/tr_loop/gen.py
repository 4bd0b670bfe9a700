import sys
import numpy as np

S = 32
N = 4 * S
BLOCKS = 64
ROLLOFF = 0.1
# sampling-clock offset in ppm, dgd in samples (T/2 is one sample), gain set (0 defaults, 1 all
# tracking shifts 2, 2 defaults without the acquisition gains, 3 every tracking and acquisition
# shift at its minimum) and clocks added to the plant delay
SCENARIOS = [(20, 0.0, 0, 0), (20, 1.0, 0, 0), (20, 3.0, 0, 0), (100, 0.0, 0, 0), (100, 1.0, 0, 0),
             (-100, 3.0, 0, 0), (20, 1.0, 1, 2), (-100, 1.0, 2, 0)]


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


def waveform(rng, nsym, dgd, sop):
    length = 2 * nsym
    f = np.fft.fftfreq(length)
    h = rrc_spectrum(length)
    spectra = []
    for _ in range(2):
        u = np.zeros(length, dtype=complex)
        u[::2] = (rng.choice([-1, 1], nsym) + 1j * rng.choice([-1, 1], nsym)) / np.sqrt(2)
        spectra.append(np.fft.fft(u) * h)
    x = spectra[0] * np.exp(-1j * np.pi * f * dgd)
    y = spectra[1] * np.exp(1j * np.pi * f * dgd)
    x, y = sop[0, 0] * x + sop[0, 1] * y, sop[1, 0] * x + sop[1, 1] * y
    x = np.fft.ifft(x)
    y = np.fft.ifft(y)
    p = np.sqrt(np.mean(np.abs(x) ** 2 + np.abs(y) ** 2) / 2)
    return x / p, y / p


def main(out, syms=S, scenarios=SCENARIOS):
    rng = np.random.default_rng(8)
    points = 4 * syms
    with open(f"{out}/scenarios.txt", "w") as f:
        f.write(f"{len(scenarios)} {BLOCKS}\n")
        for ppm, dgd, gains, extra in scenarios:
            f.write(f"{ppm} {dgd} {gains} {extra}\n")
    with open(f"{out}/spectra.txt", "w") as f:
        for ppm, dgd, _, _ in scenarios:
            x, y = waveform(rng, syms * (BLOCKS + 2), dgd, random_sop(rng))
            for b in range(BLOCKS):
                start = 2 * syms * b
                for sig in (x, y):
                    # the scale of kb_cd at the default forward scaling, bins at power 2 for unit input
                    spec = np.fft.fft(np.round(sig[start:start + points] * 512) * 2) / np.sqrt(points / 2)
                    f.write(" ".join(f"{v.real:.2f} {v.imag:.2f}" for v in spec) + "\n")


if __name__ == "__main__":
    main(sys.argv[1])
