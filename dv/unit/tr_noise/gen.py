import os
import sys
import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tr_loop"))
from gen import N, random_sop, waveform  # noqa: E402

BLOCKS = 64
# a period prime to the signal blocks, so every block meets every noise draw
NOISE_BLOCKS = 61
# sampling-clock offset in ppm, dgd in samples and Es/N0 in dB
SCENARIOS = [(20, 4.0, 9.0), (5, 1.0, 14.0), (-20, 1.0, 7.3)]


def main(out):
    rng = np.random.default_rng(21)
    with open(f"{out}/scenarios.txt", "w") as f:
        f.write(f"{len(SCENARIOS)} {BLOCKS} {NOISE_BLOCKS}\n")
        for ppm, dgd, snr in SCENARIOS:
            f.write(f"{ppm} {dgd} {snr}\n")
    with open(f"{out}/spectra.txt", "w") as f:
        for ppm, dgd, snr in SCENARIOS:
            x, y = waveform(rng, 32 * (BLOCKS + 2), dgd, random_sop(rng))
            for b in range(BLOCKS):
                start = 64 * b
                for sig in (x, y):
                    spec = np.fft.fft(np.round(sig[start:start + N] * 512) * 2) / 8
                    f.write(" ".join(f"{v.real:.2f} {v.imag:.2f}" for v in spec) + "\n")
            # white noise at two samples per symbol, unit signal power per polarization
            sigma = np.sqrt(N / (2 * 10 ** (snr / 10)) / 2) * 1024 / 8
            for b in range(NOISE_BLOCKS):
                for _ in range(2):
                    spec = sigma * (rng.normal(size=N) + 1j * rng.normal(size=N))
                    f.write(" ".join(f"{v.real:.2f} {v.imag:.2f}" for v in spec) + "\n")


if __name__ == "__main__":
    main(sys.argv[1])
