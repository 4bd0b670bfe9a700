#!/usr/bin/env python3
"""Phase and gain margins of the linear timing loops of kb_tr (timing recovery chapter, Loop analysis)."""

import argparse

import numpy as np

SETTINGS = {
    "defaults": (2, 24, 2, 2),
    "largest": (2, 2, 2, 2),
    "acquisition": (1, 24, 1, 4),
    "largest acq": (1, 2, 1, 1),
}
# symbols per clock and timing loop delay of each build as built
BUILDS = {32: 30, 128: 35}


def loops(omega, gain, tr_kp, tr_ki, syn_kp, syn_ki, delay, syms=32, scaled=True):
    z = np.exp(1j * omega)
    # the tone window spans 512 new samples, 8 blocks at the small build and 2 at the large build
    blocks = 256 // syms
    window = sum(z ** -k for k in range(blocks)) / blocks
    hold = sum(z ** -k for k in range(16)) / 16
    lag = 1 - np.exp(-1 / 64)
    integrator = 1 / (1 - z ** -1)

    # inner loop, t and the proportional path both on the delayed error
    k_inner = 2 * np.pi * gain * 2.0 ** (-7 - tr_kp)
    error_path = k_inner * z ** -delay * window
    inner = error_path * (integrator + 2.0 ** (tr_kp - tr_ki))

    # outer loop broken at the synthesizer word, the clock phase reaching the interpolator 8 clocks late,
    # one LSB of the word moving the phase by 2S x 2^-32 sample per clock and the large build shifting
    # both paths by log2(S / 32) more unless asked for the unscaled loop
    shift = np.log2(syms / 32) if scaled else 0
    t_per_phase = error_path * integrator / (1 + inner)
    word_per_t = 2.0 ** (21 - shift) * (2.0 ** -(syn_kp + 2) + 2.0 ** (-syn_ki - 12) * integrator)
    phase_per_word = 2 * syms * 2.0 ** -32 * integrator * lag / (1 - (1 - lag) * z ** -1) * hold
    outer = phase_per_word * z ** -8 * t_per_phase * word_per_t
    return inner, outer


def margins(omega, response):
    magnitude = np.abs(response)
    phase = np.unwrap(np.angle(response))
    cross = np.argmax(magnitude < 1)
    turn = np.argmax(phase < -np.pi)
    return omega[cross], 180 + np.degrees(phase[cross]), -20 * np.log10(magnitude[turn])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gains", type=float, nargs="+", default=[0.9375, 1.0])
    parser.add_argument("--syms", type=int, nargs="+", default=list(BUILDS))
    parser.add_argument("--delays", type=int, nargs="+", help="loop delays in place of those of the builds")
    parser.add_argument("--unscaled", action="store_true", help="the outer loop without the build shift")
    args = parser.parse_args()

    omega = np.geomspace(1e-5, np.pi, 200000)
    print("setting      shifts         S  g        D  inner rad/clk  PM deg  GM dB  g limit  outer rad/clk  PM deg")
    for name, shifts in SETTINGS.items():
        for syms in args.syms:
            for gain in args.gains:
                for delay in args.delays or [BUILDS[syms]]:
                    inner, outer = loops(omega, gain, *shifts, delay, syms, not args.unscaled)
                    inner_cross, inner_pm, inner_gm = margins(omega, inner)
                    outer_cross, outer_pm, _ = margins(omega, outer)
                    limit = gain * 10 ** (inner_gm / 20)
                    print("%-12s %-12s %3d  %6.4f %3d %14.4f %7.1f %6.2f %8.3f %14.4f %7.1f"
                          % (name, ",".join(str(s) for s in shifts), syms, gain, delay, inner_cross, inner_pm,
                             inner_gm, limit, outer_cross, outer_pm))


if __name__ == "__main__":
    main()
