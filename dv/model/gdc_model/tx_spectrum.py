# =============================================================================
# tx_spectrum.py : channel spectra, placement, inverse jobs and overlap-add
# =============================================================================

from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from . import fixed
from .fft import bit_reverse, fft
from .tx_params import TX


def relative_offsets(p=TX):
    r = np.arange(p.TX_PROFILE_BINS)
    return np.where(r < p.TX_PROFILE_BINS // 2, r, r - p.TX_PROFILE_BINS)


def subband_slot(subband, p=TX):
    return _slot(int(subband), (p.SUBBANDS - 1).bit_length())


# The models ask for a slot millions of times, and a scalar through numpy is slow
@lru_cache(maxsize=None)
def _slot(subband, bits):
    return int(bit_reverse(subband, bits))


def rounded(value, shift):
    """rq without its saturation."""
    return fixed.rq(value, shift, 64)


def _saturated(value, width):
    value = fixed.as_int(value)
    return int(np.count_nonzero(value != fixed.saturate(value, width)))


# -----------------------------------------------------------------------------
# Channel spectrum
# -----------------------------------------------------------------------------

def channel_spectrum(u_re, u_im, p=TX):
    """128-point forward transform of a job block.

    Follows the Transmitter Datapath Arithmetic, section 5.

    Returns X[r] in natural order as two int64 arrays.
    """
    result = fft(u_re, u_im, p.TX_PROFILE_BINS, False, p.TX_FFT128_W, p.TX_FFT128_SHIFTS,
                 p.TWIDDLE_W, p.TX_CHAN_BIN_W, p.TX_CHAN_BIN_SHIFT, bool(p.TX_FFT_EVEN))
    return result.re, result.im


# -----------------------------------------------------------------------------
# Placement and accumulation
# -----------------------------------------------------------------------------

@dataclass
class Spectrum:
    re: np.ndarray
    im: np.ndarray
    touched: np.ndarray
    jobs: int = 0
    saturations: int = 0

    @classmethod
    def empty(cls, p=TX):
        # Contents of untouched bins are never read, so they start as garbage
        rng = np.random.default_rng(0x5EC)
        top = 1 << (p.TX_POOL_W - 1)
        return cls(rng.integers(-top, top, p.TX_SPEC_BINS), rng.integers(-top, top, p.TX_SPEC_BINS),
                   np.zeros(p.TX_SPEC_BINS, dtype=bool))

    def bins(self):
        """Bins as the inverse job reads them, 0 where no job touched."""
        return np.where(self.touched, self.re, 0), np.where(self.touched, self.im, 0)


def place(spectrum, x_re, x_im, bin_offset, profile, frame, p=TX):
    """Add one job's bins into a spectrum, in place.

    Follows the Transmitter Datapath Arithmetic, section 6.

    profile is the 128 coefficients PR[b] of the job's profile. Returns the
    number of parts that saturated, in the profile product or in the sum.
    """
    d = relative_offsets(p)
    coef = fixed.as_int(profile)[d + p.TX_PROFILE_BINS // 2]
    product_re = rounded(fixed.as_int(x_re) * coef, p.TX_PLACE_SHIFT)
    product_im = rounded(fixed.as_int(x_im) * coef, p.TX_PLACE_SHIFT)
    saturations = _saturated(product_re, p.TX_POOL_W) + _saturated(product_im, p.TX_POOL_W)
    c_re = fixed.saturate(product_re, p.TX_POOL_W)
    c_im = fixed.saturate(product_im, p.TX_POOL_W)
    if int(bin_offset) % 2 == 1 and int(frame) % 2 == 1:
        c_re, c_im = fixed.neg(c_re, p.TX_POOL_W), fixed.neg(c_im, p.TX_POOL_W)

    q = (int(bin_offset) + d) % p.TX_SPEC_BINS
    old = spectrum.touched[q]
    sum_re = np.where(old, spectrum.re[q] + c_re, c_re)
    sum_im = np.where(old, spectrum.im[q] + c_im, c_im)
    saturations += _saturated(sum_re, p.TX_POOL_W) + _saturated(sum_im, p.TX_POOL_W)
    spectrum.re[q] = fixed.saturate(sum_re, p.TX_POOL_W)
    spectrum.im[q] = fixed.saturate(sum_im, p.TX_POOL_W)
    spectrum.touched[q] = True
    spectrum.jobs += 1
    spectrum.saturations += saturations
    return saturations


# -----------------------------------------------------------------------------
# Inverse job and overlap-add
# -----------------------------------------------------------------------------

@dataclass
class Tail:
    re: np.ndarray
    im: np.ndarray
    valid: bool = False

    @classmethod
    def invalid(cls, p=TX):
        # Reset clears no RAM, so an invalid tail holds garbage
        rng = np.random.default_rng(0x7A1)
        top = 1 << (p.TX_SUB_W - 1)
        return cls(rng.integers(-top, top, p.TX_SUB_HALF), rng.integers(-top, top, p.TX_SUB_HALF))


def inverse_block(spectrum, p=TX):
    """1,024-point inverse transform of a spectrum.

    Follows the Transmitter Datapath Arithmetic, section 7.

    spectrum is a Spectrum, or None for an empty job. Returns y in natural
    order.
    """
    if spectrum is None:
        zeros = np.zeros(p.TX_SPEC_BINS, dtype=np.int64)
        return zeros, zeros.copy()
    re, im = spectrum.bins()
    result = fft(re, im, p.TX_SPEC_BINS, True, p.TX_FFT1024_W, p.TX_FFT1024_SHIFTS,
                 p.TWIDDLE_W, p.TX_SUB_W, p.TX_SUB_SHIFT, bool(p.TX_FFT_EVEN))
    return result.re, result.im


def overlap_add(y_re, y_im, tail, empty, p=TX):
    """Completed half-block z and the new tail.

    Follows the Transmitter Datapath Arithmetic, section 8.
    """
    half = p.TX_SUB_HALF
    if tail.valid:
        z_re = fixed.saturate(y_re[:half] + tail.re, p.TX_SUB_W)
        z_im = fixed.saturate(y_im[:half] + tail.im, p.TX_SUB_W)
    else:
        z_re, z_im = y_re[:half].copy(), y_im[:half].copy()
    new_tail = Tail(y_re[half:].copy(), y_im[half:].copy(), not empty)
    return z_re, z_im, new_tail


def inverse_job(spectrum, tail, p=TX):
    """Inverse job of one sub-band block in time, with overlap-add.

    Follows the Transmitter Datapath Arithmetic, sections 7 and 8.
    """
    y_re, y_im = inverse_block(spectrum, p)
    return overlap_add(y_re, y_im, tail, spectrum is None, p)


# -----------------------------------------------------------------------------
# Sub-band samples
# -----------------------------------------------------------------------------

def block_position(subband, pfb_frame, p=TX):
    """(n, j): block and sample that the bank reads for a sub-band at a PFB frame."""
    offset = int(pfb_frame) - p.TX_SLOT_PFB_FRAMES * subband_slot(subband, p)
    return offset // p.TX_FRAME_PFB_FRAMES, offset % p.TX_FRAME_PFB_FRAMES


def subband_samples(pfb_frame, ready, p=TX):
    """The 256 sub-band samples of PFB frame P.

    Follows the Transmitter Datapath Arithmetic, section 9.

    ready maps (sub-band, n) to the completed half-block (z_re, z_im) of every
    block that is ready. Any other block reads as zero.
    """
    re = np.zeros(p.TX_BRANCHES, dtype=np.int64)
    im = np.zeros(p.TX_BRANCHES, dtype=np.int64)
    offsets = int(pfb_frame) - p.TX_SLOT_PFB_FRAMES * _slots(p.SUBBANDS)
    blocks, samples = divmod(offsets, p.TX_FRAME_PFB_FRAMES)
    for subband, (n, j) in enumerate(zip(blocks.tolist(), samples.tolist())):
        block = ready.get((subband, n))
        if block is None:
            continue
        re[subband], im[subband] = block[0][j], block[1][j]
    if pfb_frame % 2 == 1:
        odd = np.arange(p.TX_BRANCHES) % 2 == 1
        re[odd] = fixed.neg(re[odd], p.TX_SUB_W)
        im[odd] = fixed.neg(im[odd], p.TX_SUB_W)
    return re, im


@lru_cache(maxsize=None)
def _slots(subbands):
    slots = bit_reverse(np.arange(subbands), (subbands - 1).bit_length())
    slots.flags.writeable = False
    return slots
