#!/usr/bin/env python3
# =============================================================================
# vectors.py : sub-band vectors for the reduced build
# =============================================================================

import subprocess
import sys
from pathlib import Path

SCRIPT = Path(__file__).resolve().parents[1] / "subband" / "vectors.py"

sys.exit(subprocess.call([sys.executable, str(SCRIPT), "--build", "reduced"] + sys.argv[1:]))
