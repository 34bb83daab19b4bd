"""pytest entry for the pass plan check, both builds, no simulator."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

from auto_plan import test_inverse_mod, test_plan  # noqa: E402,F401
