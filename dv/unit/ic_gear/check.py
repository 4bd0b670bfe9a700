import sys
import numpy as np

LEVELS = ((0.5, 12.0), (36.0, 128.0))
# agc updates in the gear, and the output words between the update of a word and its output
GEAR_WORDS = 256
READY_LATE = 16
# the gear must leave the power within half the sign trial's margin of an eighth on the tone, which
# goes with the square of the power
POWER_LIMIT = 1 / 16
# settled gain, at the reset shift of 10 with a time constant of about 1,024 words
SETTLED_FROM = 1024


def main(out):
    rows = np.loadtxt(f"{out}/gain.txt", dtype=np.int64, ndmin=2)
    fail = False
    for run, levels in enumerate(LEVELS):
        r = rows[rows[:, 0] == run]
        ready = np.flatnonzero(r[:, 1])
        if ready.size == 0:
            print(f"run {run}: ic_ready never rose FAIL")
            fail = True
            continue
        first = ready[0]
        ok = GEAR_WORDS <= first <= GEAR_WORDS + READY_LATE and np.all(r[first:, 1] == 1)
        fail |= not ok
        print(f"run {run}: ic_ready from output word {first}, held to the end of the run, "
              f"window {GEAR_WORDS} to {GEAR_WORDS + READY_LATE} {'ok' if ok else 'FAIL'}")
        for p, name in enumerate("xy"):
            settled = np.mean(r[first + SETTLED_FROM:, 2 + p])
            power = (r[first, 2 + p] / settled) ** 2
            ok = abs(power - 1) <= POWER_LIMIT
            fail |= not ok
            print(f"run {run} {name} at {levels[p]} LSB rms: power {power:.4f} of the settled power where the gear "
                  f"ends, limit {POWER_LIMIT:.4f} {'ok' if ok else 'FAIL'}")
    print("FAIL ic_gear check" if fail else "PASS ic_gear check")
    sys.exit(1 if fail else 0)


if __name__ == "__main__":
    main(sys.argv[1])
