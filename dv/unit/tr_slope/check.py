import math
import sys
from collections import OrderedDict


def main(out):
    labels = [line.split() for line in open(f"{out}/cases.txt")]
    results = [line.split() for line in open(f"{out}/rtl.txt")]
    if len(results) != len(labels):
        print(f"FAIL tr_slope check: {len(results)} results for {len(labels)} dumps")
        return 1
    sums = OrderedDict()
    for (psnm, dgd, level), (re, im, _) in zip(labels, results):
        total = sums.setdefault((int(psnm), dgd, level), [0, 0])
        total[0] += int(re)
        total[1] += int(im)
    errors = 0
    for (psnm, dgd, level), (re, im) in sums.items():
        angle = math.atan2(im, re)
        print(f"{psnm:6d} ps/nm dgd {dgd} level {level}: angle {angle:+.3f} rad")
        # residual dispersion turns the slope by about 0.2 rad per 1,000 ps/nm
        if psnm == 0 and abs(angle) > 0.1:
            errors += 1
        if abs(psnm) == 2000 and (angle * psnm < 0 or abs(angle) < 0.25):
            errors += 1
    if errors:
        print(f"FAIL tr_slope check: {errors} angles out of range")
        return 1
    print("PASS tr_slope check")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
