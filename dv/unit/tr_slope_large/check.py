import os
import sys

import importlib.util  # noqa: E402

_spec = importlib.util.spec_from_file_location(
    "tr_slope_check", os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tr_slope", "check.py"))
check = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(check)

if __name__ == "__main__":
    sys.exit(check.main(sys.argv[1]))
