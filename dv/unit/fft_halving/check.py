#!/usr/bin/env python3
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "fft"))

import check  # noqa: E402

if __name__ == "__main__":
    sys.exit(0 if check.main() else 1)
