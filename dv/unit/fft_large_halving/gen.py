#!/usr/bin/env python3
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "fft"))

import gen  # noqa: E402

# the halving corner on the engines of the fft_large test
if __name__ == "__main__":
    gen.main(((256, 1, None), (512, 0, None)), corner=True)
