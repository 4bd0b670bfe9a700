#!/usr/bin/env python3
"""Es/N0 at BER 1e-2 of the design, the closed-loop model in fixed point and in
double precision, and the NumPy receiver, from the logs of make -C dv/tb awgn."""

import argparse
import math
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import kbmodel as km  # noqa: E402

FORMATS = {"qpsk": 0, "16qam": 1, "64qam": 2}
TARGET_DB = 0.2
POINT_LIMIT_DB = 0.05
Z95 = 1.96
# Student t at 97.5 % for 1 to 15 degrees of freedom
T975 = [12.706, 4.303, 3.182, 2.776, 2.571, 2.447, 2.365, 2.306, 2.262, 2.228, 2.201, 2.179, 2.160, 2.145, 2.131]

RTL_LINE = re.compile(
    r"^awgn_point format (\S+) esn0 ([\d.]+) seed (\d+) track (-?\d+) frames (\d+) bits (\d+) errors (\d+) "
    r"held (\d) counts (\S*)$")
RUN_LINE = re.compile(r"^(\S+) seed (\d+) fo \S+ GHz: (PASS|FAIL)")
COUNT_LINE = re.compile(r"^\s+counted (\d+) errors in (\d+) bits")
SWEEP_LINE = re.compile(r"^(\S+) sweep ([\d.]+) dB: (\d+) errors in (\d+) bits.* (\d+) runs lost or short")


class Point:
    def __init__(self, text):
        self.text = text
        self.esn0 = float(text)
        self.errors = 0
        self.bits = 0
        self.frames = []
        self.seeds = {}
        self.failed = []

    def ber(self):
        return self.errors / self.bits if self.bits else 0.0

    def ln_variance(self):
        """Variance of ln BER, binomial or from the spread of the superframes or of the seeds where larger."""
        p = self.ber()
        variance = p * (1 - p) / self.bits
        for batches in (self.frames, list(self.seeds.values())):
            if len(batches) < 3:
                continue
            ratios = [e / b for e, b in batches if b]
            mean = sum(ratios) / len(ratios)
            spread = sum((r - mean) ** 2 for r in ratios) / (len(ratios) - 1) / len(ratios)
            variance = max(variance, spread)
        return variance / (p * p)


def fit(points):
    """Weighted line through ln BER, the Es/N0 where it crosses 1e-2 and its 95 % half-width."""
    used = [p for p in points if p.errors >= 10 and p.bits]
    if len(used) < 3:
        return None
    xs = [p.esn0 for p in used]
    ys = [math.log(p.ber()) for p in used]
    ws = [1 / p.ln_variance() for p in used]
    s0 = sum(ws)
    s1 = sum(w * x for w, x in zip(ws, xs))
    s2 = sum(w * x * x for w, x in zip(ws, xs))
    t0 = sum(w * y for w, y in zip(ws, ys))
    t1 = sum(w * x * y for w, x, y in zip(ws, xs, ys))
    det = s0 * s2 - s1 * s1
    slope = (s0 * t1 - s1 * t0) / det
    offset = (s2 * t0 - s1 * t1) / det
    if slope >= 0:
        return None
    chi2 = sum(w * (y - offset - slope * x) ** 2 for w, x, y in zip(ws, xs, ys))
    scatter = max(1.0, chi2 / (len(used) - 2))
    var_offset = s2 / det * scatter
    var_slope = s0 / det * scatter
    cov = -s1 / det * scatter
    cross = (math.log(1e-2) - offset) / slope
    var = (var_offset + 2 * cross * cov + cross * cross * var_slope) / (slope * slope)
    return {
        "esn0": cross,
        "half": Z95 * math.sqrt(var),
        "slope": slope,
        "chi2": chi2,
        "dof": len(used) - 2,
        "bracketed": min(xs) <= cross <= max(xs),
        "point_half": [Z95 * math.sqrt(p.ln_variance()) / abs(slope) for p in used],
    }


def per_seed_fit(points, seed):
    subset = []
    for p in points:
        if seed not in p.seeds:
            return None
        q = Point(p.text)
        q.errors, q.bits = p.seeds[seed]
        subset.append(q)
    return fit(subset)


def read_rtl(folder, fmt, grid, seeds, frames, problems):
    points = [Point(x) for x in grid]
    for p in points:
        for seed in seeds:
            name = os.path.join(folder, "rtl_%s_%s_%s.log" % (fmt, p.text, seed))
            if not os.path.exists(name):
                problems.append("design %s %.2f dB seed %s: no log" % (fmt, p.esn0, seed))
                continue
            with open(name) as f:
                text = f.read().splitlines()
            found = [RTL_LINE.match(line) for line in text if line.startswith("awgn_point")]
            found = [m for m in found if m]
            passed = any(line.startswith("PASS awgn") for line in text) and not any(
                line.startswith("FAIL") or "%Error" in line for line in text)
            if not found:
                problems.append("design %s %.2f dB seed %s: no point line" % (fmt, p.esn0, seed))
                continue
            m = found[-1]
            counts = [tuple(int(v) for v in c.split("/")) for c in m.group(9).split(",") if c]
            if int(m.group(8)) != 1 or len(counts) != int(m.group(5)) or len(counts) < frames:
                problems.append("design %s %.2f dB seed %s: tracking not held or superframes missing"
                                % (fmt, p.esn0, seed))
                continue
            if not passed:
                p.failed.append(seed)

            # the polling loop can decode one superframe more than the model counts
            counts = counts[:frames]
            errors = sum(e for e, _ in counts)
            bits = sum(b for _, b in counts)
            p.errors += errors
            p.bits += bits
            p.frames += counts
            p.seeds[seed] = (errors, bits)
    return points


def read_model(path, fmt, grid, problems):
    points = {round(float(x), 3): Point(x) for x in grid}
    if not os.path.exists(path):
        problems.append("%s: no log" % path)
        return list(points.values())
    runs = []
    seed = None
    seen = set()
    with open(path) as f:
        for line in f:
            m = RUN_LINE.match(line)
            if m:
                seed = m.group(2)
                continue
            m = COUNT_LINE.match(line)
            if m and seed is not None:
                runs.append((seed, int(m.group(1)), int(m.group(2))))
                seed = None
                continue
            m = SWEEP_LINE.match(line)
            if m:
                key = round(float(m.group(2)), 3)
                if key not in points:
                    problems.append("%s: point %s not asked for" % (path, m.group(2)))
                    runs = []
                    continue
                p = points[key]
                p.errors, p.bits = int(m.group(3)), int(m.group(4))
                p.seeds = {s: (e, b) for s, e, b in runs}
                if int(m.group(5)):
                    problems.append("%s: %s runs lost or short at %s dB" % (path, m.group(5), m.group(2)))
                seen.add(key)
                runs = []
    for key in points:
        if key not in seen:
            problems.append("%s: no sweep line at %.2f dB" % (path, key))
    return [points[round(float(x), 3)] for x in grid]


def read_numpy(path, fmt):
    if not os.path.exists(path):
        return None
    with open(path) as f:
        for line in f:
            words = line.split()
            if len(words) == 4 and words[0] == fmt:
                penalty, ber, bits = float(words[1]), float(words[2]), int(words[3])
                # interval from the slope of theory at the measured ratio
                esn0 = km.theory_esn0_db(FORMATS[fmt], ber)
                step = 0.01
                slope = (math.log(km.theory_ber(FORMATS[fmt], esn0 + step)) - math.log(ber)) / step
                half = Z95 * math.sqrt((1 - ber) / (ber * bits)) / abs(slope)
                return {"penalty": penalty, "half": half, "ber": ber, "bits": bits}
    return None


def difference(a, b):
    return a["esn0"] - b["esn0"], math.hypot(a["half"], b["half"])


def paired(points_a, points_b, seeds):
    values = []
    for seed in seeds:
        fa = per_seed_fit(points_a, seed)
        fb = per_seed_fit(points_b, seed)
        if fa is None or fb is None:
            return None
        values.append(fa["esn0"] - fb["esn0"])
    n = len(values)
    if n < 2:
        return None
    mean = sum(values) / n
    sd = math.sqrt(sum((v - mean) ** 2 for v in values) / (n - 1))
    return mean, T975[min(n - 2, len(T975) - 1)] * sd / math.sqrt(n)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--formats", default="qpsk 16qam 64qam")
    parser.add_argument("--seeds", action="append", default=[], help="format=seed,seed,...")
    parser.add_argument("--points", action="append", default=[], help="format=dB,dB,...")
    parser.add_argument("--frames", type=int, default=16, help="superframes counted per run")
    parser.add_argument("--results")
    args = parser.parse_args()

    grids = {}
    for item in args.points:
        name, values = item.split("=")
        grids[name] = [v for v in values.split(",") if v]
    seed_lists = {}
    for item in args.seeds:
        name, values = item.split("=")
        seed_lists[name] = [v for v in values.split(",") if v]
    verdicts = []
    rows = []
    for fmt in args.formats.split():
        problems = []
        grid = grids.get(fmt, [])
        seeds = seed_lists.get(fmt, [])
        if not seeds:
            problems.append("no seeds")
        if len(grid) < 3:
            problems.append("fewer than three points")
        rtl = read_rtl(args.folder, fmt, grid, seeds, args.frames, problems)
        fixed = read_model(os.path.join(args.folder, "model_fixed", "awgn_%s.log" % fmt), fmt, grid, problems)
        double = read_model(os.path.join(args.folder, "model_double", "awgn_%s.log" % fmt), fmt, grid, problems)
        numpy_rx = read_numpy(os.path.join(args.folder, "numpy.txt"), fmt)
        theory = km.theory_esn0_db(FORMATS[fmt], 1e-2)

        print("%s, theory %.3f dB" % (fmt, theory))
        for source, pts in (("design", rtl), ("fixed", fixed), ("double", double)):
            for p in pts:
                failed = " (test failed for seeds %s)" % ",".join(p.failed) if p.failed else ""
                print("  %-6s %6.2f dB: %8d errors in %10d bits, ber %.4e%s"
                      % (source, p.esn0, p.errors, p.bits, p.ber(), failed))
        fits = {}
        for source, pts in (("design", rtl), ("fixed", fixed), ("double", double)):
            f = fit(pts)
            fits[source] = f
            if f is None:
                problems.append("%s: no crossing (fewer than three points with errors, or no fall)" % source)
                continue
            print("  %-6s ber 1e-2 at %.3f +- %.3f dB, slope %.3f decades per dB, chi2 %.1f on %d, points +- %s dB%s"
                  % (source, f["esn0"], f["half"], f["slope"] / math.log(10), f["chi2"], f["dof"],
                     " ".join("%.3f" % h for h in f["point_half"]), "" if f["bracketed"] else ", not bracketed"))
            if not f["bracketed"]:
                problems.append("%s: crossing outside the points" % source)
            if source == "design" and max(f["point_half"]) > POINT_LIMIT_DB:
                problems.append("design: a point's 95 %% interval is above %.2f dB" % POINT_LIMIT_DB)
        for p in rtl:
            if p.failed:
                problems.append("design %.2f dB: test failed for seeds %s" % (p.esn0, ",".join(p.failed)))
        if numpy_rx is None:
            problems.append("no NumPy receiver penalty")

        row = {"format": fmt, "theory": theory}
        if all(fits.values()):
            d, h = difference(fits["design"], fits["double"])
            row["rtl_double"] = (d, h, paired(rtl, double, seeds))
            row["rtl_fixed"] = difference(fits["design"], fits["fixed"]) + (paired(rtl, fixed, seeds),)
            row["double_theory"] = (fits["double"]["esn0"] - theory, fits["double"]["half"])
            row["fixed_double"] = difference(fits["fixed"], fits["double"]) + (paired(fixed, double, seeds),)
            print("  design - double %+.3f +- %.3f dB%s" % (d, h, paired_text(row["rtl_double"][2])))
            print("  design - fixed  %+.3f +- %.3f dB%s" % (row["rtl_fixed"][0], row["rtl_fixed"][1],
                                                         paired_text(row["rtl_fixed"][2])))
            print("  fixed - double  %+.3f +- %.3f dB%s" % (row["fixed_double"][0], row["fixed_double"][1],
                                                         paired_text(row["fixed_double"][2])))
            print("  double - theory %+.3f +- %.3f dB" % row["double_theory"])
            if numpy_rx:
                gap = fits["double"]["esn0"] - theory - numpy_rx["penalty"]
                print("  numpy penalty %.3f +- %.3f dB (ber %.3e over %d bits), double - numpy %+.3f +- %.3f dB"
                      % (numpy_rx["penalty"], numpy_rx["half"], numpy_rx["ber"], numpy_rx["bits"], gap,
                         math.hypot(numpy_rx["half"], fits["double"]["half"])))
            if d > TARGET_DB:
                problems.append("design needs %.3f dB more than the double-precision model, target %.1f dB"
                                % (d, TARGET_DB))
        for text in problems:
            print("  FAIL %s: %s" % (fmt, text))
        verdict = "FAIL" if problems else "PASS"
        print("awgn_%s %s" % (fmt, verdict))
        verdicts.append(("awgn_" + fmt, verdict))
        rows.append(row)

    if args.results:
        with open(args.results, "a") as f:
            for name, verdict in verdicts:
                f.write("%s %s\n" % (name, verdict))
    failed = [n for n, v in verdicts if v != "PASS"]
    print("%s awgn_sweep%s" % ("FAIL" if failed else "PASS", ": " + " ".join(failed) if failed else ""))
    return 1 if failed else 0


def paired_text(value):
    if value is None:
        return ""
    return ", paired seeds %+.3f +- %.3f dB" % value


if __name__ == "__main__":
    sys.exit(main())
