import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tr_loop"))
import gen  # noqa: E402

# The tr_loop scenarios at the large build: no offset and 20 ppm both ways at the reset gains,
# and 20 ppm with every tracking shift at 2, without and with every acquisition shift at 1.
SCENARIOS = [(0, 0.0, 0, 0), (20, 1.0, 0, 0), (-20, 3.0, 0, 0), (20, 1.0, 1, 0), (20, 1.0, 3, 0)]

if __name__ == "__main__":
    gen.main(sys.argv[1], syms=128, scenarios=SCENARIOS)
