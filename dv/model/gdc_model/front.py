# =============================================================================
# front.py : fold, sub-bands, spectra and matched filter
# =============================================================================

from dataclasses import dataclass, field

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from . import fixed
from .fft import bit_reverse, fft
from .params import FULL

# Stages whose LSB count the word-length study can move
STAGES = ("coef", "fold", "fft256", "sub", "fft1024", "spec", "profile",
          "window", "fft128", "mf", "twiddle256", "twiddle1024", "twiddle128")

FOLD_CHUNK = 512


def first_frame(p=FULL):
    return p.PRIME_DELAY_FRAMES + p.PRIME_SUBBAND_FRAMES


def first_fold(p=FULL):
    """First PFB frame whose fold reads no sample before index 0."""
    return (p.PFB_TAPS - p.PFB_DECIMATION) // p.PFB_DECIMATION


# -----------------------------------------------------------------------------
# Chain configuration
# -----------------------------------------------------------------------------

class Chain:
    """Widths and shifts of every stage.

    frac[stage] adds LSBs to a stage while its MSB stays put, and even rounds
    ties to even. The defaults give the bit-exact chain of the package.
    """

    def __init__(self, p=FULL, frac=None, even=False):
        self.p = p
        self.even = even
        self.frac = {stage: 0 for stage in STAGES}
        if frac:
            unknown = set(frac) - set(STAGES)
            assert not unknown, unknown
            self.frac.update(frac)

    def width(self, stage):
        p, f = self.p, self.frac
        base = {"coef": p.PFB_COEF_W, "fold": p.FOLD_W, "fft256": p.FFT256_W,
                "sub": p.SUB_W, "fft1024": p.FFT1024_W, "spec": p.SPEC_W,
                "profile": p.PROFILE_COEF_W, "window": p.WINDOW_W,
                "fft128": p.FFT128_W, "mf": p.MF_W, "twiddle256": p.TWIDDLE_W,
                "twiddle1024": p.TWIDDLE_W, "twiddle128": p.TWIDDLE_W}[stage]
        return base + f[stage]

    def quantize_prototype(self, ideal):
        coef = np.floor(np.asarray(ideal) * 2.0 ** self.frac["coef"] + 0.5).astype(np.int64)
        return fixed.saturate(coef, self.width("coef"))

    def quantize_profiles(self, ideal):
        coef = np.floor(np.asarray(ideal) * 2.0 ** self.frac["profile"] + 0.5).astype(np.int64)
        return fixed.saturate(coef, self.width("profile"))

    def align(self, value, source, target):
        """Move a value from the LSB weight of one stage to another's."""
        shift = self.frac[source] - self.frac[target]
        return fixed.rq(value, shift, self.width(target), self.even)

    def transform(self, re, im, points, inverse, source, engine, output,
                  shifts, out_shift):
        re = self.align(re, source, engine)
        im = self.align(im, source, engine)
        twiddle_stage = "twiddle%d" % points
        return fft(re, im, points, inverse, self.width(engine), shifts,
                   self.width(twiddle_stage), self.width(output),
                   out_shift + self.frac[engine] - self.frac[output], self.even)


BIT_EXACT = Chain()


# -----------------------------------------------------------------------------
# Polyphase fold and sub-band samples
# -----------------------------------------------------------------------------

def fold_acc(x_re, x_im, coef, first, count, p=FULL):
    """Exact fold sums of PFB frames first .. first+count-1, shape (count, 256)."""
    taps, branches, step = p.PFB_TAPS, p.PFB_BRANCHES, p.PFB_DECIMATION
    start = step * (first - first_fold(p))
    assert start >= 0, "fold reads samples before index 0"
    stop = start + step * (count - 1) + taps
    assert stop <= len(x_re), "input too short"
    acc_re = np.empty((count, branches), dtype=np.int64)
    acc_im = np.empty((count, branches), dtype=np.int64)
    coef = np.asarray(coef, dtype=np.int64)
    for part, x in ((acc_re, x_re), (acc_im, x_im)):
        windows = sliding_window_view(np.asarray(x[start:stop], dtype=np.int64), taps)[::step]
        for low in range(0, count, FOLD_CHUNK):
            # Window row j holds x[128m + 127 - j] once reversed
            block = windows[low:low + FOLD_CHUNK, ::-1] * coef
            part[low:low + FOLD_CHUNK] = block.reshape(-1, p.PFB_TAPS_PER_BRANCH, branches).sum(axis=1)
    return acc_re, acc_im


@dataclass
class Subbands:
    first: int           # PFB frame of row 0
    re: np.ndarray       # (frames, 256), z_k[m] with the rotation applied
    im: np.ndarray

    def rows(self, start, stop):
        assert start >= self.first and stop <= self.first + len(self.re)
        return self.re[start - self.first:stop - self.first], self.im[start - self.first:stop - self.first]


def subband_samples(x_re, x_im, coef, first, count, chain=BIT_EXACT):
    p = chain.p
    acc_re, acc_im = fold_acc(x_re, x_im, coef, first, count, p)
    shift = p.FOLD_SHIFT + chain.frac["coef"] - chain.frac["fold"]
    u_re = fixed.rq(acc_re, shift, chain.width("fold"), chain.even)
    u_im = fixed.rq(acc_im, shift, chain.width("fold"), chain.even)

    result = chain.transform(u_re, u_im, p.FFT256_POINTS, True, "fold", "fft256",
                             "sub", p.FFT256_SHIFTS, p.SUB_SHIFT)
    z_re, z_im = result.re, result.im

    # (-1)^m on odd sub-bands
    frame = first + np.arange(count)
    flip = (frame[:, None] % 2 == 1) & (np.arange(p.PFB_BRANCHES)[None, :] % 2 == 1)
    width = chain.width("sub")
    z_re = np.where(flip, fixed.neg(z_re, width), z_re)
    z_im = np.where(flip, fixed.neg(z_im, width), z_im)
    return Subbands(first, z_re, z_im)


# -----------------------------------------------------------------------------
# Forward jobs and spectra
# -----------------------------------------------------------------------------

def slot_of(subband, p=FULL):
    return int(bit_reverse(subband, p.SUBBAND_W))


def job_end(subband, frame, p=FULL):
    """PFB frame P at which the forward job of (subband, frame) starts."""
    return first_frame(p) + p.FRAME_PFB_FRAMES * frame + slot_of(subband, p) * p.SLOT_PFB_FRAMES


def input_length(frames, p=FULL):
    """Input samples needed for every job of frames 0 .. frames-1."""
    last = max(job_end(s, frames - 1, p) for s in range(p.SUBBANDS))
    return p.PFB_DECIMATION * last


def job_samples(sub, subband, frame, p=FULL):
    end = job_end(subband, frame, p)
    re, im = sub.rows(end - p.SUB_DEPTH, end)
    return re[:, subband], im[:, subband]


def spectra(sub, jobs, chain=BIT_EXACT):
    """Spectra of forward jobs [(subband, frame), ...], natural order, (jobs, 1024)."""
    p = chain.p
    pairs = [job_samples(sub, s, n, p) for s, n in jobs]
    re = np.stack([pair[0] for pair in pairs])
    im = np.stack([pair[1] for pair in pairs])
    return chain.transform(re, im, p.FFT1024_POINTS, False, "sub", "fft1024",
                           "spec", p.FFT1024_SHIFTS, p.SPEC_SHIFT)


# -----------------------------------------------------------------------------
# Window, profile and inverse transform
# -----------------------------------------------------------------------------

def relative_offsets(p=FULL):
    index = np.arange(p.PROFILE_BINS)
    half = p.PROFILE_BINS // 2
    return np.where(index < half, index, index - p.PROFILE_BINS)


def window(spec_re, spec_im, bin_offset, profile, frame, chain=BIT_EXACT):
    """Windowed bins X[r] of one or more channel jobs.

    spec_* is (jobs, 1024); bin_offset and frame are per job, profile is
    (jobs, 128) in bin order b = d + 64.
    """
    p = chain.p
    bin_offset = np.atleast_1d(np.asarray(bin_offset, dtype=np.int64))
    frame = np.atleast_1d(np.asarray(frame, dtype=np.int64))
    d = relative_offsets(p)
    index = (bin_offset[:, None] + d[None, :]) % p.SPEC_BINS
    gain = np.take_along_axis(np.atleast_2d(profile), (d + p.PROFILE_BINS // 2)[None, :].repeat(len(bin_offset), 0), axis=1)
    s_re = np.take_along_axis(np.atleast_2d(spec_re), index, axis=1)
    s_im = np.take_along_axis(np.atleast_2d(spec_im), index, axis=1)

    shift = p.WINDOW_SHIFT + chain.frac["spec"] + chain.frac["profile"] - chain.frac["window"]
    width = chain.width("window")
    x_re = fixed.rq(s_re * gain, shift, width, chain.even)
    x_im = fixed.rq(s_im * gain, shift, width, chain.even)

    # (-1)^n for odd bin shifts
    flip = ((bin_offset % 2 == 1) & (frame % 2 == 1))[:, None]
    x_re = np.where(flip, fixed.neg(x_re, width), x_re)
    x_im = np.where(flip, fixed.neg(x_im, width), x_im)
    return x_re, x_im


def matched_filter(x_re, x_im, chain=BIT_EXACT):
    """All 128 inverse-transform outputs y[t] of windowed bins, (jobs, 128)."""
    p = chain.p
    return chain.transform(x_re, x_im, p.FFT128_POINTS, True, "window", "fft128",
                           "mf", p.FFT128_SHIFTS, p.MF_SHIFT)


# -----------------------------------------------------------------------------
# Channel jobs
# -----------------------------------------------------------------------------

@dataclass
class Channel:
    channel: int
    subband: int
    bin_offset: int
    profile: int


@dataclass
class Job:
    channel: int
    frame: int           # frame number as carried, modulo 2^FRAME_NUMBER_W
    frame_index: int     # frame n counted from the end of priming
    subband: int
    slot: int
    bin_offset: int
    profile: int
    mf_re: np.ndarray    # MF_SAMPLES matched-filter outputs
    mf_im: np.ndarray
    y_re: np.ndarray = field(repr=False, default=None)   # all 128 outputs
    y_im: np.ndarray = field(repr=False, default=None)


def job_order(plan, frames, p=FULL):
    """(frame, channel entry) in issue order: frame, slot, then channel number."""
    by_subband = {}
    for entry in sorted(plan, key=lambda entry: entry.channel):
        assert 0 <= entry.subband < p.SUBBANDS
        by_subband.setdefault(entry.subband, []).append(entry)
    order = []
    for frame in frames:
        for slot in range(p.SUBBANDS):
            subband = slot_of(slot, p)
            for entry in by_subband.get(subband, []):
                order.append((frame, entry))
    return order


def matched_filter_jobs(x_re, x_im, plan, frames, coef, profiles, chain=BIT_EXACT):
    """Matched-filter output of every channel job of the given frames.

    x_* holds the input from the first sample after RUN, plan is a list of
    Channel entries, frames the frame numbers n to run.
    """
    p = chain.p
    frames = list(frames)
    order = job_order(plan, frames, p)
    if not order:
        return []
    forward = sorted({(entry.subband, frame) for frame, entry in order},
                     key=lambda job: (job[1], slot_of(job[0], p)))
    ends = [job_end(s, n, p) for s, n in forward]
    low, high = min(ends) - p.SUB_DEPTH, max(ends)
    sub = subband_samples(x_re, x_im, coef, low, high - low, chain)
    spectrum = spectra(sub, forward, chain)
    row = {job: index for index, job in enumerate(forward)}

    rows = np.array([row[(entry.subband, frame)] for frame, entry in order])
    offsets = np.array([entry.bin_offset for _, entry in order])
    numbers = np.array([frame for frame, _ in order])
    gains = np.asarray(profiles)[[entry.profile for _, entry in order]]
    x_re, x_im = window(spectrum.re[rows], spectrum.im[rows], offsets, gains, numbers, chain)
    y = matched_filter(x_re, x_im, chain)

    first, last = p.MF_FIRST, p.MF_FIRST + p.MF_SAMPLES
    jobs = []
    for index, (frame, entry) in enumerate(order):
        jobs.append(Job(entry.channel, frame % (1 << p.FRAME_NUMBER_W), frame,
                        entry.subband, slot_of(entry.subband, p), entry.bin_offset,
                        entry.profile, y.re[index, first:last], y.im[index, first:last],
                        y.re[index], y.im[index]))
    return jobs


def mf_stream(jobs, channel):
    """Continuous complex matched-filter stream of one channel, in package units."""
    parts = [job.mf_re + 1j * job.mf_im for job in jobs if job.channel == channel]
    return np.concatenate(parts) if parts else np.zeros(0, dtype=complex)


# -----------------------------------------------------------------------------
# ADC overload
# -----------------------------------------------------------------------------

OVERLOAD_SPAN = 1047


@dataclass
class Overload:
    frames: np.ndarray   # overload bit of every PFB frame of the run
    events: list         # (sample, windows counted) of every rise of the sticky flag


def overload(x_re, x_im, tuser=None, threshold=0x7000, window=0x400, limit=0x10,
             clears=(), p=FULL):
    """Overload bits of the PFB frames and the events of the sticky flag.

    clears holds the sample numbers before which firmware clears the flag.
    """
    x_re = np.asarray(x_re, dtype=np.int64)
    x_im = np.asarray(x_im, dtype=np.int64)
    hit = ((x_re >= threshold) | (x_re <= -threshold)
           | (x_im >= threshold) | (x_im <= -threshold))
    if tuser is not None:
        hit |= np.asarray(tuser, dtype=bool)
    length = window if window != 0 else 1 << 16

    overloaded = np.zeros(len(hit), dtype=bool)
    starts = []
    for first in range(0, len(hit), length):
        hits = np.cumsum(hit[first:first + length])
        where = np.nonzero(hits >= limit)[0] if limit > 0 else np.array([0])
        if len(where):
            overloaded[first + where[0]:first + length] = True
            starts.append(first + where[0])

    frames = np.zeros((len(hit) + p.PFB_DECIMATION - 1) // p.PFB_DECIMATION, dtype=bool)
    for index in np.nonzero(overloaded)[0]:
        frames[index // p.PFB_DECIMATION] = True

    # Sticky flag over the overloaded samples, with the clears between them
    events = []
    flag = False
    pending_clears = sorted(clears)
    for index in np.nonzero(overloaded)[0]:
        while pending_clears and pending_clears[0] <= index:
            pending_clears.pop(0)
            flag = False
        if not flag:
            count = sum(1 for start in starts if start <= index)
            events.append((int(index), min(count, 65535)))
            flag = True
    return Overload(frames, events)


def job_overloaded(bits, subband, frame, p=FULL):
    """Overload bit of the forward job of a sub-band frame."""
    end = job_end(subband, frame, p)
    return bool(np.any(bits[max(0, end - OVERLOAD_SPAN):min(end, len(bits))]))
