import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tr_loop"))
import gen  # noqa: E402

# An offset moves the phase four times as fast at the large build, so 25 ppm there gives the
# phase ramp in samples per clock of 100 ppm in tr_loop. Both signs at the reset gains.
SCENARIOS = [(25, 0.0, 0, 0), (-25, 3.0, 0, 0)]

if __name__ == "__main__":
    gen.main(sys.argv[1], syms=128, scenarios=SCENARIOS)
