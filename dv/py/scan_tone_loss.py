#!/usr/bin/env python3
"""Loss of the timing tone against the dispersion compensated on overlap-save
blocks, with the residual held at zero, for the tone model of the ctl_scan
testbench and the loss term of the scan. Prints log2 of the loss at each
build, averaged over six link seeds, the fitted term and its net share."""

import sys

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


def block_loss_fits():
    seeds = 6
    fits = {}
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
        fits[name] = fit / 256
    return fits


# scan link of the top-level tests: DP-QPSK, roll-off 0.1, DGD of one symbol, random SOP, +0.5 GHz
SUM_CLOCKS = 2048
PHASES = (0, 0.25, 0.5, 0.75)
BUILDS = (
    ("small", 12.288e9, 128, 8, 2048, 12000, 1000, 841, 34, (0, 1000, 2600, 4400, 7300, 9000, 10500, 12000)),
    ("large", 49.152e9, 512, 2, 128, 5000, 500, 3205, 774, (0, 700, 1600, 2600, 3500, 4400, 4800, 5000)),
)

# Es/N0 in dB and where the noise lies. "full" is white over the sampled band of 2 Rs with a
# complex variance of 2 / (Es/N0) per sample against unit signal power, as the testbench adds it
# at the ADC. "band" keeps the same N0 within (1 + roll-off) Rs / 2 of the offset carrier only.
NOISE = (("none", None, "full"), ("14 dB", 14, "full"), ("15 dB", 15, "full"), ("16 dB", 16, "full"),
         ("18 dB", 18, "full"), ("15 band", 15, "band"))
STATED = 2


def random_unitary(rng):
    q, r = np.linalg.qr(rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2)))
    return q * (np.diag(r) / abs(np.diag(r)))


def dual_link(rate, samples, rng):
    pols = [shaped_symbols(rate, 0.1, samples // SPS, rng) for _ in range(2)]
    freq = pols[0][1]
    spectrum = np.stack([p[0] for p in pols])
    spectrum /= np.sqrt(np.sum(abs(spectrum)**2) / (2 * samples**2))
    turn = np.pi * freq / rate
    dgd = np.stack([np.exp(1j * turn), np.exp(-1j * turn)])
    inner = np.einsum("ab,bk->ak", random_unitary(rng), spectrum) * dgd
    return np.einsum("ab,bk->ak", random_unitary(rng), inner), freq


def block_spectra(stream, block, count):
    index = np.arange(count)[:, None] * (block // 2) + np.arange(block)
    return np.fft.fft(stream[:, index], axis=2).transpose(1, 0, 2).astype(np.complex64)


class FloorLink:
    """one link seed: data, SOP and noise, with the sampling phase and the channel set per run"""

    def __init__(self, rate, block, window, offset, seed):
        rng = np.random.default_rng(1000 + seed)
        self.rate, self.block, self.window, self.offset = rate, block, window, offset
        self.count = SUM_CLOCKS + window - 1
        samples = -(-(self.count + 64) * block // 8192) * 4096
        self.spectrum, self.freq = dual_link(rate, samples, rng)
        self.bins = np.fft.fftfreq(block, 1 / (rate * SPS))

        # rows: signal, white noise, the same noise kept within the signal band
        white = (rng.normal(size=(2, samples)) + 1j * rng.normal(size=(2, samples))) / np.sqrt(2)
        band = np.abs(self.freq - offset) <= 1.1 * rate / 2
        inband = np.fft.ifft(np.fft.fft(white, axis=1) * band, axis=1)
        rows = [np.zeros((self.count, 2, block), np.complex64), block_spectra(white, block, self.count),
                block_spectra(inband, block, self.count)]
        self.low = np.concatenate([r[:, :, :block // 2] for r in rows], axis=1)
        self.high = np.concatenate([r[:, :, block // 2:] for r in rows], axis=1).conj().transpose(0, 2, 1).copy()
        self.sampling = None
        self.channel = None

    def set_channel(self, psnm, phase):
        if (psnm, phase) != (self.channel, self.sampling):
            delay = np.exp(-2j * np.pi * self.freq * phase / self.rate)
            stream = np.fft.ifft(self.spectrum * delay * np.exp(1j * dispersion_phase(psnm, self.freq)), axis=1)
            stream *= np.exp(2j * np.pi * self.offset / (self.rate * SPS) * np.arange(stream.shape[1]))
            spectra = block_spectra(stream, self.block, self.count)
            half = self.block // 2
            self.low[:, :2] = spectra[:, :, :half]
            self.high[:, :, :2] = spectra[:, :, half:].conj().transpose(0, 2, 1)
            self.channel, self.sampling = psnm, phase

    def tones(self, channel, psnm, phase):
        """tone sums of every noise case at compensation psnm, as the scan forms them and as |det|"""
        self.set_channel(channel, phase)
        bend = dispersion_phase(psnm, self.bins)
        half = self.block // 2
        turn = np.exp(-1j * (bend[:half] - bend[half:])).astype(np.complex64)
        gram = ((self.low * turn) @ self.high).astype(complex)
        sums = []
        for _, esn0, kind in NOISE:
            mix = np.zeros((2, 6))
            mix[[0, 1], [0, 1]] = 1
            if esn0 is not None:
                column = 2 if kind == "full" else 4
                mix[[0, 1], [column, column + 1]] = np.sqrt(2 * 10**(-esn0 / 10))
            matrix = mix @ gram @ mix.T

            # window mean, determinant, and the max plus 3/8 min estimate of its magnitude
            total = np.cumsum(matrix, axis=0)
            total[self.window:] -= total[:-self.window]
            mean = total[self.window - 1:] / self.window
            det = mean[:, 0, 0] * mean[:, 1, 1] - mean[:, 0, 1] * mean[:, 1, 0]
            high = np.maximum(abs(det.real), abs(det.imag))
            low = np.minimum(abs(det.real), abs(det.imag))
            sums.append([np.sum(high + 0.375 * low), np.sum(abs(det))])
        return np.array(sums).T


def vertex(logs, fine):
    steps = np.arange(-8, 9)
    first = np.sum(steps * logs, axis=-1)
    second = np.sum((steps**2 - 24) * logs, axis=-1)
    return 9.5 * first / -second * fine


def curve_bias(rate, target, middle, fine):
    """bias of the fit on the half-sine tone curve alone"""
    u = (middle + np.arange(-8, 9) * fine - target) * 1e-3 * LAMBDA**2 * 0.1 * rate**2 / LIGHT
    return middle + vertex(2 * np.log2(abs(np.cos(np.pi * u) / (1 - 4 * u * u))), fine) - target


def row(values, digits):
    return " ".join("%7.*f" % (digits, v) for v in values)


def floor_section(fits, seeds, offset):
    steps = np.arange(-8, 9)
    cases = len(NOISE)
    for name, rate, block, window, coarse, limit, stride, linear, square, values in BUILDS:
        fine = coarse // 4
        sweep = np.arange(stride, limit + 1, stride)
        centres = np.clip(np.round(np.array(values) / coarse) * coarse, -limit, limit)
        signal_loss = lambda v: -(fits[name][0] * np.abs(v) + fits[name][1] * np.square(v))
        term = np.array([[loss_term(int(abs(c + j * fine)), linear, square) / 256 for j in steps] for c in centres])

        shape = (len(PHASES), seeds, cases)
        ratio = np.zeros(shape)
        share = np.zeros(shape + (len(sweep),))
        grid = np.unique(centres[centres > 0])
        far = 2e3 * LIGHT / (LAMBDA**2 * 0.1 * rate**2)
        residual = np.zeros((seeds, len(grid), 9))
        bias = np.zeros(shape + (2, len(values)))
        scale = np.zeros(shape + (len(values),))
        for seed in range(seeds):
            link = FloorLink(rate, block, window, offset, seed)
            for p, phase in enumerate(PHASES):
                # residual zero, and the floor past the first null of the tone curve (u = 2)
                zero = link.tones(0, 0, phase)[1]
                tones = np.array([link.tones(c, c, phase)[1] for c in sweep])
                share[p, seed] = (np.log2(tones / zero) / signal_loss(sweep)[:, None]).T
                ratio[p, seed] = link.tones(far, 0, phase)[1] / zero

                # share at the fine residuals against the same residuals without compensation
                if p == 0:
                    reference = np.log2([link.tones(-j * fine, 0, phase)[1, STATED] for j in steps[::2]])
                    for index, centre in enumerate(grid):
                        candidates = centre + steps[::2] * fine
                        logs = np.log2([link.tones(centre, c, phase)[1, STATED] for c in candidates])
                        residual[seed, index] = (logs - reference) / signal_loss(candidates)

                for index, (target, centre) in enumerate(zip(values, centres)):
                    candidates = centre + steps * fine
                    sums = np.array([link.tones(target, c, phase) for c in candidates])
                    logs = np.log2(sums).transpose(1, 2, 0)
                    bias[p, seed, :, :, index] = (centre + vertex(logs + 0.89 * term[index], fine) - target).T

                    # scale of the loss term that puts the vertex on the channel value
                    offset_steps = (target - centre) / fine
                    plain = 9.5 * np.sum(steps * logs[0], 1) + offset_steps * np.sum((steps**2 - 24) * logs[0], 1)
                    added = 9.5 * np.sum(steps * term[index]) + offset_steps * np.sum((steps**2 - 24) * term[index])
                    scale[p, seed, :, index] = -plain / added

        print()
        print("%s build, window %d, sums of %d blocks, F = %d ps/nm, %+.1f GHz, %d link seeds at each phase" % (
            name, window, SUM_CLOCKS, fine, offset / 1e9, seeds))
        print("floor, |det| at u = 2 over |det| at zero, phase 0: %s" % "  ".join(
            "%s %.3f" % (NOISE[k][0], np.mean(ratio[0, :, k])) for k in range(cases)))

        print("net share at residual zero, |det|: 15 dB by sampling phase (T), spread at phase 0, "
              "noise cases at phase 0")
        print("%7s %7s %s | %s | %s" % ("|c|", "loss", row(PHASES, 2), "   mean     std     min     max",
                                        " ".join("%7s" % n[0] for n in NOISE)))
        for k, c in enumerate(sweep):
            at = share[0, :, STATED, k]
            print("%7d %7.3f %s | %s | %s" % (c, signal_loss(c), row(np.mean(share[:, :, STATED, k], 1), 3),
                                              row((np.mean(at), np.std(at), np.min(at), np.max(at)), 3),
                                              row(np.mean(share[0, :, :, k], 0), 3)))

        print("net share at the fine residuals, |det|, phase 0, 15 dB, compensation channel + j F")
        print("%7s %s" % ("channel", " ".join("%7d" % j for j in steps[::2])))
        for index, centre in enumerate(grid):
            print("%7d %s" % (centre, row(np.mean(residual[:, index], 0), 3)))

        for title, table, digits in (("vertex bias (ps/nm) with 0.89 of the block loss", bias[:, :, :, 0], 0),
                                     ("scale of the block loss that puts the vertex on the channel value", scale, 3)):
            print(title + ": 15 dB by sampling phase (T), spread at phase 0, noise cases at phase 0")
            print("%7s %7s %7s %s | %s | %s" % ("channel", "centre", "curve", row(PHASES, 2),
                                                "   mean     std     min     max",
                                                " ".join("%7s" % n[0] for n in NOISE)))
            for index, target in enumerate(values):
                if table is scale and target == centres[index] == 0:
                    continue
                at = table[0, :, STATED, index]
                print("%7d %7d %7.0f %s | %s | %s" % (
                    target, centres[index], curve_bias(rate, target, centres[index], fine),
                    row(np.mean(table[:, :, STATED, index], 1), digits),
                    row((np.mean(at), np.std(at), np.min(at), np.max(at)), digits),
                    row(np.mean(table[0, :, :, index], 0), digits)))
        print("vertex bias (ps/nm) on |det| in place of the scan's magnitude estimate, 15 dB by sampling phase")
        for index, target in enumerate(values):
            print("%7d %7d %s" % (target, centres[index], row(np.mean(bias[:, :, STATED, 1, index], 1), 0)))


def main():
    fits = block_loss_fits()
    arguments = sys.argv[1:]
    if "--floor" in arguments:
        seeds = int(arguments[arguments.index("--seeds") + 1]) if "--seeds" in arguments else 6
        offset = float(arguments[arguments.index("--offset") + 1]) * 1e9 if "--offset" in arguments else 0.5e9
        with np.errstate(divide="ignore", invalid="ignore"):
            floor_section(fits, seeds, offset)


if __name__ == "__main__":
    main()
