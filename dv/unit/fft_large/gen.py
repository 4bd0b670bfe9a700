#!/usr/bin/env python3
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "fft"))

import gen  # noqa: E402

# the 256-point inverse and 512-point forward engines of the large build
if __name__ == "__main__":
    gen.main(((256, 1, None), (512, 0, None)))
