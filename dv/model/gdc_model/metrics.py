# =============================================================================
# metrics.py : test signals and figures of merit
# =============================================================================

import numpy as np

from . import filters, fixed
from .params import FULL


def subband_centre(subband):
    return (subband if subband < 128 else subband - 256) * 200e3


def channel_frequency(entry):
    return subband_centre(entry.subband) + entry.bin_offset * filters.BIN_SPACING


def band_edge(profile):
    """Distance of a profile's occupied band edge from the channel centre, in Hz."""
    design = filters.PROFILE_RRC[profile]
    if design is None:
        return filters.PLAIN_LOWPASS_EDGE
    rate, rolloff = design
    return (1.0 + rolloff) * rate / 2.0


def tones(length, freqs, levels_dbfs, phases=None, p=FULL):
    """Sum of complex tones, levels relative to a full-scale complex tone."""
    full = 2 ** (p.IN_W - 1) - 1
    n = np.arange(length)
    phases = np.zeros(len(freqs)) if phases is None else phases
    x = np.zeros(length, dtype=complex)
    for freq, level, phase in zip(freqs, levels_dbfs, phases):
        x += full * 10.0 ** (level / 20.0) * np.exp(1j * (2 * np.pi * freq / filters.INPUT_RATE * n + phase))
    return x


def quantize_input(x, p=FULL):
    re = fixed.saturate(np.floor(x.real + 0.5), p.IN_W)
    im = fixed.saturate(np.floor(x.imag + 0.5), p.IN_W)
    return re, im


def job_outputs(jobs, channel):
    return np.concatenate([job.mf_re + 1j * job.mf_im for job in jobs if job.channel == channel])


def error_db(fixed_jobs, twin_jobs, channel, scale=1.0):
    """Error power of the fixed-point output against the twin, in dB below the signal."""
    ours = job_outputs(fixed_jobs, channel) * scale
    reference = job_outputs(twin_jobs, channel)
    return 10 * np.log10(np.sum(np.abs(reference) ** 2) / np.sum(np.abs(ours - reference) ** 2))


def power(jobs, channel):
    return np.mean(np.abs(job_outputs(jobs, channel)) ** 2)
