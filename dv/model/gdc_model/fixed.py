# =============================================================================
# fixed.py : two's complement rounding, saturation and negation
# =============================================================================

import numpy as np


def as_int(value):
    return np.asarray(value, dtype=np.int64)


def saturate(value, width):
    """Clamp to the signed range of width bits."""
    top = (1 << (width - 1)) - 1
    return np.minimum(np.maximum(as_int(value), -top - 1), top)


def rq(value, shift, width, even=False):
    """Round half up by 2^shift, then saturate to width bits.

    A negative shift scales up, and even=True rounds ties to even. Only the
    word-length studies scale up, and ties to even serve the transmitter's
    transforms and the studies.
    """
    value = as_int(value)
    if shift > 0 and even:
        quotient = value >> shift
        rest = value - (quotient << shift)
        half = 1 << (shift - 1)
        value = quotient + ((rest > half) | ((rest == half) & (quotient & 1 == 1)))
    elif shift > 0:
        value = (value + (1 << (shift - 1))) >> shift
    elif shift < 0:
        value = value << -shift
    return saturate(value, width)


def neg(value, width):
    """Negate a width-bit value, mapping the most negative code to the top."""
    top = (1 << (width - 1)) - 1
    return np.minimum(-as_int(value), top)


def fits(value, width):
    value = as_int(value)
    top = (1 << (width - 1)) - 1
    return bool(np.all((value >= -top - 1) & (value <= top)))


def wrap(value, width):
    """Reduce to width bits, two's complement, as a register would hold it."""
    value = as_int(value) & ((1 << width) - 1)
    return value - ((value >> (width - 1)) << width)


def to_unsigned(value, width):
    return as_int(value) & ((1 << width) - 1)
