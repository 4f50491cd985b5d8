# =============================================================================
# twin.py : double-precision twin of the front half
# =============================================================================

import numpy as np
import scipy.signal as signal

from . import filters
from .front import Job, first_fold, job_end, job_order, relative_offsets
from .params import FULL


def _gain(mask, shift):
    return 2.0 ** -(bin(int(mask)).count("1") + shift)


def subband_samples(x, coef, first, count, p=FULL):
    """Sub-band samples z_k[m] in package units, shape (count, 256), complex."""
    branches, step, taps = p.PFB_BRANCHES, p.PFB_DECIMATION, p.PFB_TAPS
    per_branch = p.PFB_TAPS_PER_BRANCH
    ratio = branches // step
    history = ratio * (per_branch - 1)
    assert first >= first_fold(p), "fold reads samples before index 0"

    # Branch b sees x[128m + 127 - b] and taps h[b + 256t] every second frame
    frame = np.arange(first - history, first + count)
    index = step * frame[:, None] + (step - 1) - np.arange(branches)[None, :]
    branch_input = np.asarray(x)[index]
    kernel = np.zeros((history + 1, branches))
    kernel[::ratio] = np.asarray(coef, dtype=float).reshape(per_branch, branches)
    fold = signal.oaconvolve(branch_input, kernel, mode="valid", axes=0)
    fold *= 2.0 ** -p.FOLD_SHIFT

    z = np.fft.ifft(fold, axis=1) * branches * _gain(p.FFT256_SHIFTS, p.SUB_SHIFT)
    rows = first + np.arange(count)
    sign = np.where((rows[:, None] % 2 == 1) & (np.arange(branches)[None, :] % 2 == 1), -1.0, 1.0)
    return z * sign


def matched_filter_jobs(x_re, x_im, plan, frames, coef=None, profiles=None, p=FULL):
    """Same jobs as front.matched_filter_jobs, with complex float outputs.

    Without coefficients the ideal designs are used.
    """
    coef = filters.prototype_ideal(p) if coef is None else coef
    profiles = filters.profiles_ideal(p) if profiles is None else profiles
    x = np.asarray(x_re, dtype=float) + 1j * np.asarray(x_im, dtype=float)
    frames = list(frames)
    order = job_order(plan, frames, p)
    if not order:
        return []
    ends = {(entry.subband, frame): job_end(entry.subband, frame, p) for frame, entry in order}
    low, high = min(ends.values()) - p.SUB_DEPTH, max(ends.values())
    z = subband_samples(x, coef, low, high - low, p)

    spectrum = {}
    for (subband, frame), end in ends.items():
        block = z[end - p.SUB_DEPTH - low:end - low, subband]
        spectrum[(subband, frame)] = np.fft.fft(block) * _gain(p.FFT1024_SHIFTS, p.SPEC_SHIFT)

    d = relative_offsets(p)
    first, last = p.MF_FIRST, p.MF_FIRST + p.MF_SAMPLES
    jobs = []
    for frame, entry in order:
        bins = spectrum[(entry.subband, frame)][(entry.bin_offset + d) % p.SPEC_BINS]
        windowed = bins * np.asarray(profiles[entry.profile], dtype=float)[d + p.PROFILE_BINS // 2]
        windowed *= 2.0 ** -p.WINDOW_SHIFT
        if entry.bin_offset % 2 == 1 and frame % 2 == 1:
            windowed = -windowed
        y = np.fft.ifft(windowed) * p.PROFILE_BINS * _gain(p.FFT128_SHIFTS, p.MF_SHIFT)
        jobs.append(Job(entry.channel, frame % (1 << p.FRAME_NUMBER_W), frame,
                        entry.subband, 0, entry.bin_offset, entry.profile,
                        y[first:last].real, y[first:last].imag, y.real, y.imag))
    return jobs
