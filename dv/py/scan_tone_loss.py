#!/usr/bin/env python3
"""Loss of the timing tone against the dispersion compensated on overlap-save
blocks, with the residual held at zero, for the tone model of the ctl_scan
testbench and the loss term of the scan. Prints log2 of the loss at each
build, averaged over six link seeds, the fitted term and its net share."""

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


# share of the block loss seen in the tone at the top level, where a floor from noise and data loses
# less than the signal (fitted to the fine-pass tones of the cd_scan logs)
NET = 0.89


def loss_term(value, linear, square):
    return (linear * value + square * ((value * value) >> 12)) >> 16


def main():
    seeds = 6
    for name, rate, block, step, points in (("small", 12.288e9, 128, 1000, 18), ("large", 49.152e9, 512, 250, 23)):
        values = np.array([step * k for k in range(points)])
        loss = np.zeros(points)
        for seed in range(seeds):
            rng = np.random.default_rng(seed + 1)
            spectrum, freq = shaped_symbols(rate, 0.1, 1 << 16, rng)
            tones = np.array([matched_tone(spectrum, freq, rate, block, v) for v in values])
            loss += np.log2(tones / tones[0]) / seeds
        print("%s build, every %d ps/nm: %s" % (name, step, " ".join("%.3f" % v for v in loss)))

        # least-squares linear and square term, in 1/256 of log2, as the scan adds it back
        fit = np.linalg.lstsq(np.stack([values, values**2], 1).astype(float), -256 * loss, rcond=None)[0]
        linear = int(round(fit[0] * 2**16))
        square = int(round(fit[1] * 2**28))
        worst = max(abs(loss_term(int(v), linear, square) / 256 + x) for v, x in zip(values, loss))
        print("%s build term: A = %d, B = %d, largest difference %.3f" % (name, linear, square, worst))
        print("%s build net term: A = %d, B = %d" % (name, round(NET * fit[0] * 2**16), round(NET * fit[1] * 2**28)))


if __name__ == "__main__":
    main()
