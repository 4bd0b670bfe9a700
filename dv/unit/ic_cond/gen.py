import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from adc_words import write_adc_words  # noqa: E402

S = 32
SPC = 2 * S
WORDS = 3000
TONES = 16
SKEW = [(15, 255), (0, 0), (3, 128), (12, 1)]
DC = [6.0, -4.0, -5.0, 3.0]
RMS = 24.0
# phase in degrees and q/i gain in dB per polarization
IMBALANCE = [(10.0, 3.0), (-10.0, -3.0)]


def tone_set(rng):
    freq = rng.uniform(-0.2, 0.2, TONES)
    amp = rng.uniform(0.5, 1.0, TONES) * np.exp(2j * np.pi * rng.uniform(size=TONES))
    amp /= np.sqrt(np.sum(np.abs(amp) ** 2))
    return freq, amp


def field(tones, t):
    freq, amp = tones
    return np.exp(2j * np.pi * np.outer(t, freq)) @ amp


def main(out):
    rng = np.random.default_rng(5)
    n = np.arange(WORDS * SPC)
    pols = [tone_set(rng), tone_set(rng)]
    lanes = []
    for lane in range(4):
        pol = pols[lane // 2]
        phase, gain_db = IMBALANCE[lane // 2]
        di, frac = SKEW[lane]
        # advance each lane by its deskew setting so the outputs line up
        s = field(pol, n + di + frac / 256.0)
        if lane % 2 == 0:
            v = s.real
        else:
            ph = np.deg2rad(phase)
            v = 10 ** (gain_db / 20) * (np.cos(ph) * s.imag + np.sin(ph) * s.real)
        v = np.clip(np.round(RMS * np.sqrt(2) * v + DC[lane]), -128, 127).astype(int)
        lanes.append(v)
    with open(f"{out}/adc.hex", "w") as f:
        write_adc_words(f, lanes, WORDS, SPC)
    skew_int = sum(di << (4 * lane) for lane, (di, _) in enumerate(SKEW))
    skew_frac = sum(fr << (8 * lane) for lane, (_, fr) in enumerate(SKEW))
    with open(f"{out}/cfg.txt", "w") as f:
        f.write(f"{WORDS} {skew_int:04x} {skew_frac:08x}\n")
    # the ideal output lags the input by one sample
    ideal = np.stack([field(p, n - 1) for p in pols])
    np.save(f"{out}/ideal.npy", ideal)


if __name__ == "__main__":
    main(sys.argv[1])
