import os
import sys

import importlib.util  # noqa: E402

_spec = importlib.util.spec_from_file_location(
    "tr_slope_gen", os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tr_slope", "gen.py"))
gen = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(gen)

if __name__ == "__main__":
    gen.main(sys.argv[1], syms=128)
