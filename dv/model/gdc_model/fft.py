# =============================================================================
# fft.py : bit-exact FFT engine
# =============================================================================

from dataclasses import dataclass

import numpy as np

from . import fixed
from .params import FULL

# Quarter order of the twiddle exponent
_K = np.array([0, 2, 1, 3], dtype=np.int64)


def bit_reverse(index, bits):
    index = np.asarray(index, dtype=np.int64)
    result = np.zeros_like(index)
    for bit in range(bits):
        result |= ((index >> bit) & 1) << (bits - 1 - bit)
    return result


def twiddle(points, inverse, width):
    """Integer twiddle table Wq(e) for e = 0 .. points-1, as (re, im)."""
    scale = (1 << (width - 1)) - 1
    direction = 1.0 if inverse else -1.0
    angle = 2.0 * np.pi * np.arange(points) / points
    re = np.floor(scale * np.cos(angle) + 0.5).astype(np.int64)
    im = np.floor(scale * direction * np.sin(angle) + 0.5).astype(np.int64)
    return re, im


def _shift_list(shifts, stages):
    if isinstance(shifts, (list, tuple, np.ndarray)):
        return [int(value) for value in shifts]
    return [(int(shifts) >> stage) & 1 for stage in range(stages)]


def _exponents(points, stage):
    span = points >> (stage + 1)
    block = 4 * span
    position = np.arange(points) % block
    quarter = position // span
    return (position % span) * _K[quarter] * (points // block)


@dataclass
class FftResult:
    re: np.ndarray       # natural order, X[k]
    im: np.ndarray
    pos_re: np.ndarray   # position order, A[i]
    pos_im: np.ndarray
    pos_bin: np.ndarray  # bin index rev_L(i) of position i


def fft(re, im, points, inverse, width, shifts, twiddle_w=FULL.TWIDDLE_W,
        w_out=None, out_shift=0, even=False):
    """Bit-exact transform of the engine on the last axis of re and im.

    Leading axes are independent transforms. shifts is the mask (bit s for
    stage s) or a list of per-stage shifts. even=True rounds ties to even in
    every step, as the engine does with ROUND_EVEN set.
    """
    stages = points.bit_length() - 1
    assert 1 << stages == points
    if w_out is None:
        w_out = width
    re = fixed.as_int(re).copy()
    im = fixed.as_int(im).copy()
    assert re.shape[-1] == points and re.shape == im.shape
    assert fixed.fits(re, width) and fixed.fits(im, width)
    lead = re.shape[:-1]
    shift = _shift_list(shifts, stages)
    table_re, table_im = twiddle(points, inverse, twiddle_w)

    for stage in range(stages):
        span = points >> (stage + 1)
        groups = points // (2 * span)
        re = re.reshape(lead + (groups, 2, span))
        im = im.reshape(lead + (groups, 2, span))
        a_re, a_im = re[..., 0, :], im[..., 0, :]
        b_re, b_im = re[..., 1, :].copy(), im[..., 1, :].copy()

        # Trivial rotation of odd groups on odd stages
        if stage % 2 == 1:
            odd = (np.arange(groups) % 2 == 1)
            odd_re, odd_im = b_re[..., odd, :].copy(), b_im[..., odd, :].copy()
            if inverse:
                b_re[..., odd, :], b_im[..., odd, :] = -odd_im, odd_re
            else:
                b_re[..., odd, :], b_im[..., odd, :] = odd_im, -odd_re

        # Butterfly
        sum_re = fixed.rq(a_re + b_re, shift[stage], width, even)
        sum_im = fixed.rq(a_im + b_im, shift[stage], width, even)
        dif_re = fixed.rq(a_re - b_re, shift[stage], width, even)
        dif_im = fixed.rq(a_im - b_im, shift[stage], width, even)
        re = np.stack([sum_re, dif_re], axis=-2).reshape(lead + (points,))
        im = np.stack([sum_im, dif_im], axis=-2).reshape(lead + (points,))

        # Twiddle after odd stages but the last
        if stage % 2 == 1 and stage < stages - 1:
            exponent = _exponents(points, stage)
            w_re, w_im = table_re[exponent], table_im[exponent]
            product_re = re * w_re - im * w_im
            product_im = re * w_im + im * w_re
            re = fixed.rq(product_re, twiddle_w - 1, width, even)
            im = fixed.rq(product_im, twiddle_w - 1, width, even)

    pos_re = fixed.rq(re, out_shift, w_out, even)
    pos_im = fixed.rq(im, out_shift, w_out, even)
    pos_bin = bit_reverse(np.arange(points), stages)
    order = pos_bin  # rev is its own inverse
    return FftResult(pos_re[..., order], pos_im[..., order], pos_re, pos_im, pos_bin)


# -----------------------------------------------------------------------------
# Instances
# -----------------------------------------------------------------------------

def fft256(re, im, p=FULL):
    return fft(re, im, p.FFT256_POINTS, True, p.FFT256_W, p.FFT256_SHIFTS,
               p.TWIDDLE_W, p.SUB_W, p.SUB_SHIFT)


def fft1024(re, im, p=FULL):
    return fft(re, im, p.FFT1024_POINTS, False, p.FFT1024_W, p.FFT1024_SHIFTS,
               p.TWIDDLE_W, p.SPEC_W, p.SPEC_SHIFT)


def fft128(re, im, p=FULL):
    return fft(re, im, p.FFT128_POINTS, True, p.FFT128_W, p.FFT128_SHIFTS,
               p.TWIDDLE_W, p.MF_W, p.MF_SHIFT)
