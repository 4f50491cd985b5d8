# =============================================================================
# params.py : package constants read from gdc_pkg.sv
# =============================================================================

import math
import re
from pathlib import Path
from types import SimpleNamespace

REPO_ROOT = Path(__file__).resolve().parents[3]
PKG_PATH = REPO_ROOT / "rtl" / "gdc_pkg.sv"

_LOCALPARAM = re.compile(
    r"localparam\s+(?:int|bit|logic)?\s*(?:signed\s*)?(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
_SIZED = re.compile(r"(\d*)'([sS]?)([bBoOdDhH])([0-9a-fA-F_xXzZ]+)")
_BASES = {"b": 2, "o": 8, "d": 10, "h": 16}


def _strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def _active_lines(text, defines):
    # Conditional stack of (taking, any_branch_taken)
    stack = []
    taking = True
    for line in text.splitlines():
        word = line.strip().split()
        head = word[0] if word else ""
        if head in ("`ifdef", "`ifndef"):
            hit = (word[1] in defines) == (head == "`ifdef")
            stack.append((taking, hit))
            taking = taking and hit
        elif head == "`elsif":
            outer, done = stack[-1]
            hit = not done and word[1] in defines
            stack[-1] = (outer, done or hit)
            taking = outer and hit
        elif head == "`else":
            outer, done = stack[-1]
            stack[-1] = (outer, True)
            taking = outer and not done
        elif head == "`endif":
            outer, _ = stack.pop()
            taking = outer
        elif taking:
            yield line


def _literal(match):
    digits = match.group(4).replace("_", "")
    return str(int(digits, _BASES[match.group(3).lower()]))


def _clog2(value):
    return max(0, math.ceil(math.log2(value))) if value > 1 else 0


def _evaluate(expr, names):
    expr = _SIZED.sub(_literal, expr)
    expr = expr.replace("$clog2", "_clog2")
    expr = re.sub(r"(?<![/])/(?![/])", "//", expr)
    return eval(expr, {"__builtins__": {}, "_clog2": _clog2}, names)


def load(defines=(), path=PKG_PATH):
    """Return the localparams of the package for a build with the given defines."""
    defines = set(defines)
    text = "\n".join(_active_lines(_strip_comments(Path(path).read_text()), defines))
    names = {}
    for match in _LOCALPARAM.finditer(text):
        name, expr = match.group(1), match.group(2).strip()
        if "$bits" in expr:
            continue
        try:
            names[name] = int(_evaluate(expr, dict(names)))
        except (NameError, SyntaxError, TypeError):
            continue
    return SimpleNamespace(**names, DEFINES=frozenset(defines))


def build(name):
    """Parameters of a named build: full, reduced or formal."""
    return load({"full": (), "reduced": ("GDC_REDUCED",),
                 "formal": ("GDC_FORMAL",)}[name])


FULL = load()
