#!/usr/bin/env python3
"""Blind scan estimators against tone curves with a noise floor that the
compensation does not lower, the block loss of the signal alone, and the sum
noise of CD_SETTLE = 64 and 8. Prints the worst error and the scatter of each
estimator per build, roll-off and CD_SETTLE, in double precision."""

import argparse

import numpy as np

# block loss of the signal alone (log2), from dv/py/scan_tone_loss.py
LOSS = {
    32: (1000, [0.0, -0.076, -0.113, -0.182, -0.234, -0.299, -0.357, -0.420, -0.477, -0.549, -0.622, -0.686,
                -0.757, -0.830, -0.899, -0.970, -1.057, -1.112]),
    128: (250, [0.0, -0.053, -0.112, -0.172, -0.238, -0.288, -0.351, -0.412, -0.482, -0.555, -0.617, -0.690,
                -0.758, -0.826, -0.901, -0.983, -1.057, -1.131, -1.214, -1.308, -1.389, -1.481, -1.569]),
}
TERM = {32: (945, 39), 128: (3601, 869)}
OLD_TERM = {32: (841, 34), 128: (3205, 774)}
BUILD = {32: (2048, 12000, 1.0), 128: (128, 5000, 16.0)}


def loss_of(size, c, scale):
    step, table = LOSS[size]
    return scale * np.interp(abs(c) / step, np.arange(len(table)), table)


def tone_shape(u, edge):
    # half-sine band product, optionally weighted by a receiver filter that is flat to edge and
    # rolls off as a Gaussian beyond, integrated numerically across the band
    x = np.linspace(0.0, 1.0, 401)
    w = np.sin(np.pi * x)
    if edge is not None:
        w = w * np.exp(-((x - 0.5) / edge) ** 2)
    phase = np.exp(2j * np.pi * np.outer(np.atleast_1d(u), x))
    g = np.abs(np.trapezoid(w * phase, x, axis=1)) / np.trapezoid(w, x)
    return g**2


class Link:
    def __init__(self, size, truth, rolloff, floor, loss_scale, edge, noise, rng):
        self.size = size
        self.truth = truth
        self.rolloff = rolloff
        self.floor = floor
        self.loss_scale = loss_scale
        self.edge = edge
        self.noise = noise
        self.rng = rng
        self.rate_squared = BUILD[size][2]

    # mean tone sum and its scatter at candidate c, with signal 1 at zero loss and residual
    def sum_at(self, c):
        u = (c - self.truth) * 1.21e-3 * self.rolloff * self.rate_squared
        signal = tone_shape(u, self.edge)[0] * 2.0 ** loss_of(self.size, c, self.loss_scale)
        mean = signal + self.floor
        return mean * (1.0 + self.noise * self.rng.standard_normal())


def log_level(value, c, size, term, floor):
    a, b = term
    v = abs(c)
    return np.log2(max(value - floor, 1e-9)) + (a * v + b * v * v / 4096.0) / 65536.0 / 256.0


def quadratic_vertex(levels, offsets):
    fit = np.polyfit(offsets, levels, 2)
    if fit[0] >= 0:
        return None
    return -fit[1] / (2 * fit[0])


def scan(link, method):
    size = link.size
    coarse, cd_max, _ = BUILD[size]
    fine = coarse // 4
    side = -(-cd_max // coarse)
    term = OLD_TERM[size] if method == "old" else TERM[size]
    cands = [max(-cd_max, min(cd_max, k * coarse)) for k in range(-side, side + 1)]
    sums = [link.sum_at(c) for c in cands]
    floor = 0.0 if method == "old" else min(sums)
    levels = [log_level(s, c, size, term, 0.0) for s, c in zip(sums, cands)]
    best = int(np.argmax(levels))
    center = cands[best]

    # coarse vertex from the best candidate and its neighbours, in whole fine steps up to two
    if method.startswith("centred") and 0 < best < len(cands) - 1:
        reach = int(method[7:] or 2)
        minus, mid, plus = levels[best - 1], levels[best], levels[best + 1]
        curve = 2 * mid - minus - plus
        shift = 2.0 * (plus - minus) / curve if curve > 0 else 0.0
        center += fine * int(np.clip(np.round(shift), -reach, reach))

    offsets = np.arange(-8, 9)
    fine_sums = np.array([link.sum_at(center + j * fine) for j in offsets])
    fine_levels = np.array([log_level(s, center + j * fine, size, term, floor) for s, j in zip(fine_sums, offsets)])
    top = int(np.argmax(fine_levels))
    fallback = center + (top - 8) * fine

    if method in ("old", "floor") or method.startswith("centred"):
        vertex = quadratic_vertex(fine_levels, offsets)
        if vertex is None or abs(vertex) > 5:
            result = fallback
        else:
            result = center + vertex * fine
    elif method.startswith("local"):
        half = int(method[5:]) // 2
        low = max(0, min(top - half, 16 - 2 * half))
        pick = slice(low, low + 2 * half + 1)
        vertex = quadratic_vertex(fine_levels[pick], offsets[pick])
        if vertex is None:
            result = fallback
        else:
            result = center + np.clip(vertex, offsets[low], offsets[low + 2 * half]) * fine
    else:
        weights = np.maximum(fine_sums - floor, 0.0)
        result = center + fine * np.sum(weights * offsets) / np.sum(weights)
    return max(-cd_max, min(cd_max, result))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--links", type=int, default=200)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--methods", default="old,floor,centred,local3,local5,centroid")
    parser.add_argument("--settles", default="64,8")
    args = parser.parse_args()
    methods = args.methods.split(",")
    print("build rolloff settle " + " ".join("%17s" % m for m in methods) + "   (worst / rms, ps/nm)")
    for size in (32, 128):
        cd_max = BUILD[size][1]
        for rolloff in (0.1, 0.2):
            for settle in [int(v) for v in args.settles.split(",")]:
                # 20% per tr_tone sample, correlated over 45 clocks, summed over 32 x CD_SETTLE clocks
                noise = 0.2 * np.sqrt(45.0 / (32 * settle))
                errors = {m: [] for m in methods}
                rng = np.random.default_rng(args.seed)
                for _ in range(args.links):
                    # Es/N0 15 to 30 dB and ADC level set the floor, a sixth to a twentieth of the peak
                    truth = rng.uniform(-cd_max, cd_max)
                    floor = rng.uniform(0.05, 0.25)
                    loss_scale = rng.uniform(0.95, 1.05)
                    edge = None if rng.uniform() < 0.5 else rng.uniform(0.4, 1.0)
                    state = rng.integers(1 << 30)
                    for m in methods:
                        link = Link(size, truth, rolloff, floor, loss_scale, edge, noise,
                                    np.random.default_rng(state))
                        errors[m].append(scan(link, m) - truth)
                cells = []
                for m in methods:
                    e = np.array(errors[m])
                    cells.append("%8.0f / %6.0f" % (np.max(np.abs(e)), np.sqrt(np.mean(e**2))))
                print("%5d %7.1f %6d %s" % (size, rolloff, settle, " ".join(cells)))


if __name__ == "__main__":
    main()
