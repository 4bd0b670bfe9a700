#!/usr/bin/env python3
"""Loss of the timing tone against the dispersion compensated on overlap-save
blocks, with the residual held at zero, for the tone model of the ctl_scan
testbench. Prints log2 of the loss at each build."""

import numpy as np

LAMBDA = 1550e-9
LIGHT = 299792458.0
SPS = 2


def dispersion_phase(psnm, freq):
    return np.pi * LAMBDA**2 * psnm * 1e-3 * freq**2 / LIGHT


def shaped_symbols(rate, rolloff, symbols, rng):
    samples = symbols * SPS
    freq = np.fft.fftfreq(samples, 1 / (rate * SPS))
    edge_low = (1 - rolloff) * rate / 2
    edge_high = (1 + rolloff) * rate / 2
    magnitude = np.abs(freq)
    shape = np.where(magnitude <= edge_low, 1.0, 0.0)
    band = (magnitude > edge_low) & (magnitude <= edge_high)
    shape[band] = np.sqrt(0.5 * (1 + np.cos(np.pi / (rolloff * rate) * (magnitude[band] - edge_low))))
    qpsk = (rng.choice([-1, 1], symbols) + 1j * rng.choice([-1, 1], symbols)) / np.sqrt(2)
    upsampled = np.zeros(samples, complex)
    upsampled[::SPS] = qpsk
    return np.fft.fft(upsampled) * shape, freq


def matched_tone(spectrum, freq, rate, block, psnm):
    received = np.fft.ifft(spectrum * np.exp(1j * dispersion_phase(psnm, freq)))
    bins = np.fft.fftfreq(block, 1 / (rate * SPS))
    compensation = np.exp(-1j * dispersion_phase(psnm, bins))
    total = 0
    for start in range(0, len(received) - block, block // 2):
        spec = np.fft.fft(received[start:start + block]) * compensation
        total += np.sum(spec[:block // 2] * np.conj(spec[block // 2:]))
    return abs(total)**2


def main():
    rng = np.random.default_rng(1)
    for name, rate, block, step in (("small", 12.288e9, 128, 1000), ("large", 49.152e9, 512, 500)):
        spectrum, freq = shaped_symbols(rate, 0.1, 1 << 15, rng)
        values = [step * k for k in range(13)]
        tones = [matched_tone(spectrum, freq, rate, block, v) for v in values]
        text = " ".join("%.3f" % np.log2(t / tones[0]) for t in tones)
        print("%s build, every %d ps/nm: %s" % (name, step, text))


if __name__ == "__main__":
    main()
