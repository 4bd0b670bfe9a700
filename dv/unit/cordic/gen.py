#!/usr/bin/env python3
import sys
from pathlib import Path

import numpy as np

W = 16
PW = 16
COUNT = 20000


def rotation_inputs(rng):
    full = 2 ** (W - 1) - 1
    x = np.full(COUNT, full, dtype=np.int64)
    y = np.zeros(COUNT, dtype=np.int64)
    z = rng.integers(0, 2 ** PW, COUNT)

    # phases on and next to the quadrant and octant boundaries
    edges = np.arange(16) * 2 ** (PW - 4)
    edge_z = np.concatenate([edges - 1, edges, edges + 1]) % 2 ** PW
    z[: edge_z.size] = edge_z

    # random vectors inside the circle of full-scale radius
    count = COUNT // 2
    radius = rng.uniform(0, full, count)
    angle = rng.uniform(0, 2 * np.pi, count)
    x[-count:] = np.round(radius * np.cos(angle))
    y[-count:] = np.round(radius * np.sin(angle))
    return x, y, z


def vectoring_inputs(rng):
    full = 2 ** (W - 1)
    x = rng.integers(-full, full, COUNT)
    y = rng.integers(-full, full, COUNT)
    z = np.zeros(COUNT, dtype=np.int64)

    # axes, diagonals and the most negative corner
    corners = [(-full, 0), (0, -full), (-full, -full), (full - 1, 0), (0, full - 1),
               (-full, full - 1), (1, 0), (0, 1), (-1, 0), (0, -1), (-1, -1), (0, 0)]
    for i, (cx, cy) in enumerate(corners):
        x[i], y[i] = cx, cy

    # small vectors and a few offsets on the angle input
    x[1000:2000] = rng.integers(-64, 64, 1000)
    y[1000:2000] = rng.integers(-64, 64, 1000)
    z[2000:3000] = rng.integers(0, 2 ** PW, 1000)
    return x, y, z


def write(path, x, y, z):
    with open(path, "w") as out:
        for a, b, c in zip(x, y, z):
            out.write(f"{int(a) & 0xFFFF:04x} {int(b) & 0xFFFF:04x} {int(c) & 0xFFFF:04x}\n")


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(7)
    write(out / "cordic_rot_in.txt", *rotation_inputs(rng))
    write(out / "cordic_vec_in.txt", *vectoring_inputs(rng))


if __name__ == "__main__":
    main()
