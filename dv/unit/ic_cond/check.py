import sys
import numpy as np

S = 32
SPC = 2 * S
SAMP_W = 12
SAMP_FRAC = 9
SETTLE = 1500
LIMITS = {"evm": 0.03, "dc": 0.01, "power": 0.03, "corr": 0.01, "balance": 0.03}


def signed(v, w):
    return v - (1 << w) if v >= 1 << (w - 1) else v


def unpack(hexword):
    v = int(hexword, 16)
    out = np.zeros(SPC, dtype=complex)
    for j in range(SPC):
        re = signed((v >> (2 * SAMP_W * j)) & 0xFFF, SAMP_W)
        im = signed((v >> (2 * SAMP_W * j + SAMP_W)) & 0xFFF, SAMP_W)
        out[j] = complex(re, im) / 2 ** SAMP_FRAC
    return out


def main(out):
    ideal = np.load(f"{out}/ideal.npy")
    lines = open(f"{out}/out.hex").read().split()
    words = len(lines) // 2
    got = np.zeros((2, words * SPC), dtype=complex)
    for w in range(words):
        got[0, w * SPC:(w + 1) * SPC] = unpack(lines[2 * w])
        got[1, w * SPC:(w + 1) * SPC] = unpack(lines[2 * w + 1])
    fail = False
    for p, name in enumerate("xy"):
        g = got[p, SETTLE * SPC:]
        r = ideal[p, SETTLE * SPC:words * SPC]
        res = {
            "evm": np.sqrt(np.mean(np.abs(g - r) ** 2) / np.mean(np.abs(r) ** 2)),
            "dc": max(abs(np.mean(g.real)), abs(np.mean(g.imag))),
            "power": abs(np.mean(np.abs(g) ** 2) - 1.0),
            "corr": abs(np.mean(g.real * g.imag)),
            "balance": abs(np.mean(g.real ** 2) / np.mean(g.imag ** 2) - 1.0),
        }
        for k, v in res.items():
            ok = v <= LIMITS[k]
            fail |= not ok
            print(f"{name} {k:8s} {v:.5f} limit {LIMITS[k]} {'ok' if ok else 'FAIL'}")
    print("FAIL ic_cond check" if fail else "PASS ic_cond check")
    sys.exit(1 if fail else 0)


if __name__ == "__main__":
    main(sys.argv[1])
