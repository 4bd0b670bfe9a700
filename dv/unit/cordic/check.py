#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

W = 16
PW = 16
FULL = 2 ** (W - 1)

# bounds in output LSB, angle in LSB of the PW-bit turn, looser below ANGLE_RADIUS
ROT_MAX = 1.25
ROT_RMS = 0.4
MAG_MAX = 1.0
ANGLE_MAX = 1.0
ANGLE_RADIUS = 4096


def signed(values, width):
    values = np.asarray(values, dtype=np.int64)
    return np.where(values >= 2 ** (width - 1), values - 2 ** width, values)


def load(path):
    rows = [line.split() for line in open(path) if line.strip()]
    return np.array([[int(v, 16) for v in row] for row in rows], dtype=np.int64)


def check_rotation(out):
    inputs = load(out / "cordic_rot_in.txt")
    results = load(out / "cordic_rot_out.txt")
    index = results[:, 0]
    x, y = signed(inputs[index, 0], W), signed(inputs[index, 1], W)
    phase = inputs[index, 2] * 2 * np.pi / 2 ** PW
    exact = (x + 1j * y) * np.exp(1j * phase)
    expect_x = np.clip(exact.real, -FULL, FULL - 1)
    expect_y = np.clip(exact.imag, -FULL, FULL - 1)
    error = np.concatenate([signed(results[:, 1], W) - expect_x, signed(results[:, 2], W) - expect_y])
    worst = np.max(np.abs(error))
    rms = np.sqrt(np.mean(error ** 2))
    print(f"rotation: {index.size} vectors, error max {worst:.3f} LSB, rms {rms:.3f} LSB")
    return worst <= ROT_MAX and rms <= ROT_RMS and index.size > 0


def check_vectoring(out):
    inputs = load(out / "cordic_vec_in.txt")
    results = load(out / "cordic_vec_out.txt")
    index = results[:, 0]
    x, y = signed(inputs[index, 0], W), signed(inputs[index, 1], W)
    z_in = inputs[index, 2]
    magnitude = np.minimum(np.hypot(x, y), FULL - 1)
    mag_error = signed(results[:, 1], W) - magnitude
    angle = np.arctan2(y, x) / (2 * np.pi) * 2 ** PW + z_in
    angle_error = (results[:, 3] - angle + 2 ** (PW - 1)) % 2 ** PW - 2 ** (PW - 1)
    radius = np.hypot(x, y)
    nonzero = radius > 0
    bound = np.maximum(ANGLE_MAX, ANGLE_RADIUS / np.maximum(radius, 1))
    over = np.sum(nonzero & (np.abs(angle_error) > bound))
    large = radius >= ANGLE_RADIUS
    worst_mag = np.max(np.abs(mag_error))
    worst_angle = np.max(np.abs(angle_error[large]))
    rms_angle = np.sqrt(np.mean(angle_error[large] ** 2))
    print(f"vectoring: {index.size} vectors, magnitude error max {worst_mag:.3f} LSB")
    print(f"vectoring: angle error max {worst_angle:.3f} LSB, rms {rms_angle:.3f} LSB "
          f"at radius {ANGLE_RADIUS} and above, {over} vectors over the bound")
    return worst_mag <= MAG_MAX and over == 0 and index.size > 0


def main():
    out = Path(sys.argv[1])
    ok = check_rotation(out)
    ok = check_vectoring(out) and ok
    print("PASS cordic numbers" if ok else "FAIL cordic numbers")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
