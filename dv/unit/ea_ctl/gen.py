#!/usr/bin/env python3
"""Stimulus for the seeding, hold and reset test, from the CMA test's channel."""
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'ea_cma'))
import gen as cma  # noqa: E402

BLOCKS = 1600
SEED = 5


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    cma.BLOCKS = BLOCKS
    rng = cma.np.random.default_rng(SEED)
    spec = cma.blocks(cma.channel(rng, BLOCKS * cma.S + 4 * cma.S))
    cma.write_spectra(out, spec)
    with open(os.path.join(out, 'blocks.txt'), 'w') as f:
        f.write('%d\n' % BLOCKS)


if __name__ == '__main__':
    main()
