"""Top-level testbench library"""

import os
import sys

_MODEL = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "model")
if _MODEL not in sys.path:
    sys.path.insert(0, _MODEL)
