#!/usr/bin/env python3
# =============================================================================
# vectors.py : admission scripts for the one-buffer pool
# =============================================================================

import subprocess
import sys
from pathlib import Path

SCRIPT = Path(__file__).resolve().parents[1] / "scheduler" / "vectors.py"

sys.exit(subprocess.call([sys.executable, str(SCRIPT), "--build", "formal_pool"] + sys.argv[1:]))
