#!/usr/bin/env python3
# =============================================================================
# vectors.py : admission scripts for the full build
# =============================================================================

import subprocess
import sys
from pathlib import Path

SCRIPT = Path(__file__).resolve().parents[1] / "scheduler" / "vectors.py"

sys.exit(subprocess.call([sys.executable, str(SCRIPT), "--build", "full"] + sys.argv[1:]))
