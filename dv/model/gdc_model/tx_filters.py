# =============================================================================
# tx_filters.py : pulse, profile and prototype designs of the transmitter
# =============================================================================

import numpy as np
import scipy.signal as signal

from . import filters, fixed
from .tx_params import TX

PULSE_ROLLOFF = 0.35
PULSE_BETA    = 5.0

# Peak of the pulse at half the table range leaves the shaper sum its headroom
PULSE_PEAK_LOG2 = -1

# Unity bank gain, at which the centre tap saturates by one code as in the receiver
PROTOTYPE_GAIN_LOG2 = -1


def rrc_impulse(time, rolloff):
    """Root-raised-cosine impulse response at times in symbol periods, peak normalized."""
    t = np.asarray(time, dtype=float)
    b = rolloff
    out = np.empty_like(t)
    centre = np.isclose(t, 0.0)
    edge = np.isclose(np.abs(4 * b * t), 1.0)
    rest = ~(centre | edge)
    out[centre] = 1.0 - b + 4 * b / np.pi
    out[edge] = b / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * b))
                                  + (1 - 2 / np.pi) * np.cos(np.pi / (4 * b)))
    tr = t[rest]
    out[rest] = ((np.sin(np.pi * tr * (1 - b)) + 4 * b * tr * np.cos(np.pi * tr * (1 + b)))
                 / (np.pi * tr * (1 - (4 * b * tr) ** 2)))
    return out / (1.0 - b + 4 * b / np.pi)


def pulse_ideal(rolloff=PULSE_ROLLOFF, beta=PULSE_BETA, p=TX):
    """PULSE[i] at i/64 - 4 symbols, Kaiser-tapered over the 8-symbol span."""
    time = np.arange(p.TX_PULSE_ENTRIES) / p.TX_PULSE_PHASES - p.TX_PULSE_SPAN / 2
    taper = np.kaiser(p.TX_PULSE_ENTRIES + 1, beta)[:-1]
    peak = 2.0 ** (p.TX_PULSE_W - 1 + PULSE_PEAK_LOG2)
    return rrc_impulse(time, rolloff) * taper * peak


def pulse(rolloff=PULSE_ROLLOFF, beta=PULSE_BETA, p=TX):
    return fixed.saturate(np.floor(pulse_ideal(rolloff, beta, p) + 0.5), p.TX_PULSE_W)


def flat_profile(p=TX):
    return np.full(p.TX_PROFILE_BINS, 1 << (p.TX_PROFILE_COEF_W - 2), dtype=np.int64)


def profiles(p=TX):
    """Eight profiles, all flat."""
    return np.tile(flat_profile(p), (p.TX_PROFILES, 1))


def prototype_ideal(p=TX):
    """Kaiser-windowed lowpass of the receiver's design, on the transmitter's grid."""
    taps = signal.firwin(p.TX_PFB_TAPS, filters.PFB_CUTOFF, window=("kaiser", filters.PFB_BETA),
                         fs=filters.INPUT_RATE)
    gain = p.TX_BRANCHES * 2.0 ** (p.TX_PFB_COEF_W - 1 + PROTOTYPE_GAIN_LOG2)
    return taps / taps.sum() * gain


def prototype(p=TX):
    return fixed.saturate(np.floor(prototype_ideal(p) + 0.5), p.TX_PFB_COEF_W)


def lowpass_profile_ideal(edge=filters.PLAIN_LOWPASS_EDGE, beta=filters.PROFILE_BETA, p=TX):
    """Profile flat to edge Hz, time-limited to +/-32 samples so that no job wraps."""
    bins = p.TX_PROFILE_BINS
    freq = (np.arange(bins) - bins // 2) * filters.BIN_SPACING
    response = (np.abs(freq) <= edge).astype(float)
    impulse = np.fft.ifft(np.fft.ifftshift(response)).real
    lag = np.where(np.arange(bins) < bins // 2, np.arange(bins), np.arange(bins) - bins)
    half = bins // 4
    window = np.zeros(bins)
    inside = np.abs(lag) <= half
    window[inside] = np.kaiser(2 * half + 1, beta)[lag[inside] + half]
    shaped = np.fft.fftshift(np.fft.fft(impulse * window).real)
    return shaped / shaped[bins // 2] * 2.0 ** (p.TX_PROFILE_COEF_W - 2)


def lowpass_profiles(edge=filters.PLAIN_LOWPASS_EDGE, p=TX):
    profile = fixed.saturate(np.floor(lowpass_profile_ideal(edge, p=p) + 0.5), p.TX_PROFILE_COEF_W)
    return np.tile(profile, (p.TX_PROFILES, 1))


def rate_profiles(p=TX):
    """Lowpass profiles 3 kHz beyond the band edge of 25, 12.5 and 6.25 kbaud, then flat ones."""
    table = np.tile(flat_profile(p), (p.TX_PROFILES, 1)).astype(float)
    for index, rate in enumerate((25000.0, 12500.0, 6250.0)):
        table[index] = lowpass_profile_ideal((1 + PULSE_ROLLOFF) * rate / 2 + 3e3, p=p)
    return table


def quantize(table, width):
    return fixed.saturate(np.floor(np.asarray(table) + 0.5), width)
