#!/usr/bin/env python3
"""Root search and margins of the equalizer update loop (adaptation chapter, Loop analysis)."""

import argparse

import numpy as np

BLIND_DELAYS = {"small": 32, "large": 40}
DD_DELAYS = {"small": 77, "large": 86}
SHIFTS = range(7, 25)


def stable(mu, nu, lam, delay):
    # (z - 1)^2 z^D + g (z - 1) + lambda nu, highest power first
    poly = np.zeros(delay + 3)
    poly[:3] = [1, -2, 1]
    poly[-2] += mu * lam
    poly[-1] += lam * (nu - mu)
    return np.max(np.abs(np.roots(poly))) < 1


def margins(mu, nu, lam, delay, omega):
    z = np.exp(1j * omega)
    loop = lam * z ** -delay * (mu * (z - 1) + nu) / (z - 1) ** 2
    magnitude = np.abs(loop)
    phase = np.unwrap(np.angle(loop))
    cross = np.nonzero(magnitude >= 1)[0][-1]
    turn = np.nonzero((phase < -np.pi) & (np.arange(len(phase)) > cross))[0]
    gain_margin = -20 * np.log10(magnitude[turn[0]]) if len(turn) else np.inf
    return 180 + np.degrees(phase[cross]), gain_margin


def entry_shift(mu_dd):
    # the DD entry step, MU_DD - 2 but not below 8
    return mu_dd if mu_dd <= 8 else max(mu_dd - 2, 8)


def smallest_nu(mu_shifts, delay, lambdas):
    # smallest NU from which every larger NU is stable at every listed MU
    found = None
    for nu in reversed(SHIFTS):
        if not all(stable(2.0 ** -mu, 2.0 ** -nu, lam, delay) for mu in mu_shifts for lam in lambdas):
            break
        found = nu
    return found


def allowed(mu, nu, dd, build, rule):
    if not dd:
        return nu >= mu + rule["blind"]
    return mu >= rule["mu_dd_min"] and nu >= mu + rule[build]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lambdas", type=float, nargs=3, default=[0.1, 2.5, 0.1], metavar=("LOW", "HIGH", "STEP"))
    parser.add_argument("--blind", type=int, default=6, help="rule offset NU - MU in CMA and RDE")
    parser.add_argument("--dd-small", type=int, default=7, help="rule offset NU - MU_DD in DD at the small build")
    parser.add_argument("--dd-large", type=int, default=8, help="rule offset NU - MU_DD in DD at the large build")
    parser.add_argument("--mu-dd-min", type=int, default=8, help="smallest MU_DD with the rate term in DD")
    args = parser.parse_args()

    low, high, step = args.lambdas
    lambdas = np.arange(low, high + step / 2, step)
    omega = np.geomspace(1e-6, np.pi, 20000)
    rule = {"blind": args.blind, "small": args.dd_small, "large": args.dd_large, "mu_dd_min": args.mu_dd_min}

    print("proportional limit g < 2 sin(pi / (2 (2D + 1)))")
    for delay in sorted(set(BLIND_DELAYS.values()) | set(DD_DELAYS.values())):
        print("  D %3d  g %.4f" % (delay, 2 * np.sin(np.pi / (2 * (2 * delay + 1)))))

    print("\nsmallest stable NU for lambda %.1f to %.1f, DD with its entry step" % (low, high))
    print("mode   build  D    " + " ".join("%3d" % mu for mu in SHIFTS[:12]))
    for dd, delays in ((False, BLIND_DELAYS), (True, DD_DELAYS)):
        for build, delay in delays.items():
            row = []
            for mu in SHIFTS[:12]:
                shifts = {mu, entry_shift(mu)} if dd else {mu}
                nu = smallest_nu(shifts, delay, lambdas)
                row.append("%3s" % (nu if nu else "-"))
            print("%-6s %-6s %-4d %s" % ("DD" if dd else "blind", build, delay, " ".join(row)))

    print("\nmargins at the smallest NU of the rule (blind NU >= MU + %d, DD MU_DD >= %d and NU >= MU_DD + %d, or + %d"
          " at the large build)" % (args.blind, args.mu_dd_min, args.dd_small, args.dd_large))
    print("mode   build  D    MU  NU  stable  PM at %.1f  GM at %.1f  least PM  least GM" % (high, high))
    for dd, delays in ((False, BLIND_DELAYS), (True, DD_DELAYS)):
        for build, delay in delays.items():
            for mu in SHIFTS:
                nu = next((n for n in SHIFTS if allowed(mu, n, dd, build, rule)), None)
                if nu is None:
                    continue
                shifts = sorted({mu, entry_shift(mu)} if dd else {mu})
                every = all(stable(2.0 ** -m, 2.0 ** -n, lam, delay)
                            for m in shifts for n in range(nu, SHIFTS[-1] + 1) for lam in lambdas)
                top = margins(2.0 ** -mu, 2.0 ** -nu, high, delay, omega)
                spread = [margins(2.0 ** -m, 2.0 ** -nu, lam, delay, omega) for m in shifts for lam in lambdas]
                print("%-6s %-6s %-4d %-3d %-3d %-7s %8.1f %10.1f %9.1f %9.1f"
                      % ("DD" if dd else "blind", build, delay, mu, nu, "yes" if every else "NO", top[0], top[1],
                         min(m[0] for m in spread), min(m[1] for m in spread)))


if __name__ == "__main__":
    main()
