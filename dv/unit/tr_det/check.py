import sys
import numpy as np

ANGLE_LIMIT = 0.08
MAG_RATIO = 1.5
# tr_tone range at unit input power, roll-off 0.1 and the default forward scaling
TONE_LOW = 12000
TONE_HIGH = 18000
# blocks per case, of which the first ones still average the previous case
BLOCKS = 16
WINDOW = 8


def main(out):
    rtl = np.loadtxt(f"{out}/rtl.txt")
    cases = np.loadtxt(f"{out}/cases.txt")
    settled = (np.arange(len(rtl)) % BLOCKS) >= WINDOW - 1
    rtl = rtl[settled]
    cases = cases[settled]
    det = rtl[:, 0] + 1j * rtl[:, 1]
    err = rtl[:, 2]
    keys = sorted(set(map(tuple, cases)), key=lambda c: (c[2], c[0], c[1]))
    fail = False
    mags = {}
    print("dgd    tau     fo      angle   error    |det|")
    for key in keys:
        sel = np.all(cases == key, axis=1)
        dgd, tau, fo = key
        mean = det[sel].mean()
        angle = np.angle(mean) / (2 * np.pi)
        miss = (angle + tau + 0.5) % 1.0 - 0.5
        e = err[sel].mean()
        ok = abs(miss) < ANGLE_LIMIT or abs(tau) == 0.5
        if 0.1 <= abs(tau) <= 0.4:
            ok &= np.sign(e) == -np.sign(tau)
        mags.setdefault((dgd, fo), []).append(np.abs(det[sel]).mean())
        fail |= not ok
        print(f"{dgd:4.1f} {tau:+7.4f} {fo:6.3f} {angle:+7.3f} {e:+8.0f} {np.abs(det[sel]).mean():9.0f} {'ok' if ok else 'FAIL'}")
    ref = np.mean(mags[(0.0, 0.0)])

    # tone level as kb_tr_loop forms it, max plus 3/8 of min, over 16
    sel = np.all(cases[:, [0, 2]] == 0.0, axis=1)
    hi = np.maximum(np.abs(rtl[sel, 0]), np.abs(rtl[sel, 1]))
    lo = np.minimum(np.abs(rtl[sel, 0]), np.abs(rtl[sel, 1]))
    tone = np.mean(hi + np.floor(lo / 4) + np.floor(lo / 8)) / 16
    ok = TONE_LOW <= tone <= TONE_HIGH
    fail |= not ok
    print(f"tone level at dgd 0: {tone:.0f}, range {TONE_LOW} to {TONE_HIGH} {'ok' if ok else 'FAIL'}")
    for key, m in mags.items():
        ratio = np.mean(m) / ref
        ok = 1 / MAG_RATIO < ratio < MAG_RATIO
        fail |= not ok
        print(f"tone magnitude at dgd {key[0]} fo {key[1]:.3f}: {ratio:.3f} of the dgd 0 value {'ok' if ok else 'FAIL'}")

    # every table entry, the unshifted range below 2^14 and both error limits
    norm = np.loadtxt(f"{out}/norm.txt", dtype=int)
    full = np.loadtxt(f"{out}/rtl.txt")
    entries = len(set(norm[:, 2]))
    unshifted = int(np.sum(norm[:, 0] == 0))
    high = int(np.sum(full[:, 2] == 32767))
    low = int(np.sum(full[:, 2] == -32768))
    ok = entries == 16 and unshifted > 0 and high > 0 and low > 0
    fail |= not ok
    print(f"normalization: {entries} of 16 table entries, {unshifted} unshifted blocks, {high} and {low} blocks at the "
          f"upper and lower error limits {'ok' if ok else 'FAIL'}")
    print("FAIL tr_det check" if fail else "PASS tr_det check")
    sys.exit(1 if fail else 0)


if __name__ == "__main__":
    main(sys.argv[1])
