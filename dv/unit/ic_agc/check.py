import sys
import numpy as np

S = 32
SPC = 2 * S
SAMP_W = 12
SAMP_FRAC = 9
# the y lanes start about 12 dB below the target level, and the loops at the
# reset shifts have a time constant of about 1,024 words
SETTLE = 8000
POWER_LIMIT = 0.03
BALANCE_LIMIT = 0.03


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
    lines = open(f"{out}/out.hex").read().split()
    words = len(lines) // 2
    fail = words <= SETTLE
    for p, name in enumerate("xy"):
        g = np.concatenate([unpack(lines[2 * w + p]) for w in range(SETTLE, words)])
        power = np.mean(np.abs(g) ** 2)
        balance = np.mean(g.real ** 2) / np.mean(g.imag ** 2)
        ok = abs(power - 1.0) <= POWER_LIMIT and abs(balance - 1.0) <= BALANCE_LIMIT
        fail |= not ok
        print(f"{name} power {power:.4f} I/Q power ratio {balance:.4f} limits {POWER_LIMIT} {BALANCE_LIMIT} "
              f"{'ok' if ok else 'FAIL'}")
    print("FAIL ic_agc check" if fail else "PASS ic_agc check")
    sys.exit(1 if fail else 0)


if __name__ == "__main__":
    main(sys.argv[1])
