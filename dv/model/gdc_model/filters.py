# =============================================================================
# filters.py : prototype and matched-filter profile designs
# =============================================================================

from pathlib import Path

import numpy as np
import scipy.signal as signal

from . import fixed
from .params import FULL, REPO_ROOT

INPUT_RATE   = 51.2e6
SUBBAND_RATE = 400e3
BIN_SPACING  = 390.625

PFB_PASS_EDGE = 112.5e3
PFB_STOP_EDGE = 287.5e3
PFB_CUTOFF    = 200e3
PFB_BETA      = 12.0

# Sub-band gain of 1/2 is the largest power of two at which the peak tap fits
PFB_GAIN_LOG2 = -1

# Profile table of symbol rate and roll-off, or None for the two plain profiles
PROFILE_RRC = [
    (25000.0, 0.25),
    (25000.0, 0.35),
    (12500.0, 0.25),
    (12500.0, 0.35),
    (6250.0,  0.25),
    (6250.0,  0.35),
    None,
    None,
]
PROFILE_TAPS_HALF = 32
PROFILE_BETA      = 10.0
PLAIN_LOWPASS_EDGE = 20e3

CASES_DIR = REPO_ROOT / "dv" / "tests" / "cases"
PFB_HEX     = CASES_DIR / "pfb_coef.hex"
PROFILE_HEX = CASES_DIR / "profiles.hex"


# -----------------------------------------------------------------------------
# Prototype
# -----------------------------------------------------------------------------

def prototype_ideal(p=FULL):
    """Kaiser-windowed lowpass, scaled to the integer coefficient grid."""
    taps = signal.firwin(p.PFB_TAPS, PFB_CUTOFF, window=("kaiser", PFB_BETA),
                         fs=INPUT_RATE)
    gain = p.PFB_BRANCHES * 2.0 ** (p.PFB_COEF_W - 1 + PFB_GAIN_LOG2)
    return taps / taps.sum() * gain


def prototype(p=FULL):
    ideal = prototype_ideal(p)
    # The centre tap rounds to one past the largest code, so it saturates
    coef = np.floor(ideal + 0.5).astype(np.int64)
    return fixed.saturate(coef, p.PFB_COEF_W)


# -----------------------------------------------------------------------------
# Matched-filter profiles
# -----------------------------------------------------------------------------

def rrc_response(freq, rate, rolloff):
    freq = np.abs(freq)
    low = (1.0 - rolloff) * rate / 2.0
    high = (1.0 + rolloff) * rate / 2.0
    response = np.zeros_like(freq)
    response[freq <= low] = 1.0
    edge = (freq > low) & (freq < high)
    response[edge] = np.sqrt(0.5 * (1.0 + np.cos(np.pi / (rolloff * rate) * (freq[edge] - low))))
    return response


def _time_limited(response, beta):
    # Impulse response limited to +/-32 taps at 50 ksample/s, so that the
    # overlap-save outputs 32 to 95 are free of wrap-around
    bins = len(response)
    impulse = np.fft.ifft(np.fft.ifftshift(response)).real
    taps = np.arange(bins)
    lag = np.where(taps < bins // 2, taps, taps - bins)
    window = np.zeros(bins)
    inside = np.abs(lag) <= PROFILE_TAPS_HALF
    window[inside] = np.kaiser(2 * PROFILE_TAPS_HALF + 1, beta)[lag[inside] + PROFILE_TAPS_HALF]
    shaped = np.fft.fftshift(np.fft.fft(impulse * window).real)
    return shaped / shaped[bins // 2]


def profiles_ideal(p=FULL):
    """Profiles as real values, index b = d + 64, bin 64 the centre."""
    bins = p.PROFILE_BINS
    freq = (np.arange(bins) - bins // 2) * BIN_SPACING
    table = np.zeros((p.PROFILES, bins))
    for index, design in enumerate(PROFILE_RRC):
        if design is not None:
            table[index] = _time_limited(rrc_response(freq, *design), PROFILE_BETA)
        elif index == 6:
            flat = (np.abs(freq) <= PLAIN_LOWPASS_EDGE).astype(float)
            table[index] = _time_limited(flat, PROFILE_BETA)
        else:
            table[index] = 1.0
    return table * 2.0 ** (p.PROFILE_COEF_W - 1)


def profiles(p=FULL):
    top = 2 ** (p.PROFILE_COEF_W - 1) - 1
    return np.clip(np.floor(profiles_ideal(p) + 0.5), -top - 1, top).astype(np.int64)


# -----------------------------------------------------------------------------
# Hex files
# -----------------------------------------------------------------------------

def write_hex(path, values, width, header):
    digits = (width + 3) // 4
    lines = [f"// {header}"]
    lines += [f"{value:0{digits}x}" for value in fixed.to_unsigned(values, width)]
    Path(path).write_text("\n".join(lines) + "\n")


def read_hex(path, width):
    words = []
    for line in Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            words.append(int(line, 16))
    return fixed.wrap(np.array(words, dtype=np.int64), width)


def load_prototype(p=FULL, path=PFB_HEX):
    return read_hex(path, p.PFB_COEF_W)


def load_profiles(p=FULL, path=PROFILE_HEX):
    return read_hex(path, p.PROFILE_COEF_W).reshape(p.PROFILES, p.PROFILE_BINS)
