# =============================================================================
# condition.py : bit-exact NCO mix and half-band decimation
# =============================================================================

import numpy as np

from . import fixed
from .params import FULL

SINE_TABLE_SIZE = 512
SLOPE_CONSTANT  = 25736

HALFBAND_TAPS = np.array([-101, 0, 539, 0, -1763, 0, 4600, 0, -11282, 0, 40775, 65536,
                          40775, 0, -11282, 0, 4600, 0, -1763, 0, 539, 0, -101],
                         dtype=np.int64)


# -----------------------------------------------------------------------------
# Sine and cosine
# -----------------------------------------------------------------------------

def sine_table(p=FULL):
    amplitude = (1 << (p.SINCOS_W - 1)) - 1
    index = np.arange(SINE_TABLE_SIZE)
    angle = (np.pi / 2.0) * (index + 0.5) / SINE_TABLE_SIZE
    return np.floor(amplitude * np.sin(angle) + 0.5).astype(np.int64)


_TABLE = sine_table()


def sincos(phase):
    """(sin, cos) of unsigned 24-bit phases, as the generator puts them out."""
    phase = np.asarray(phase, dtype=np.int64) & 0xFFFFFF
    quadrant = phase >> 22
    index = (phase >> 13) & 0x1FF
    offset = (phase & 0x1FFF) - 4096
    rounding = 1 << 35
    s = _TABLE[index] + ((offset * SLOPE_CONSTANT * _TABLE[511 - index] + rounding) >> 36)
    c = _TABLE[511 - index] - ((offset * SLOPE_CONSTANT * _TABLE[index] + rounding) >> 36)
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s, c, -s], -c)
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -s, -c], s)
    return sin, cos


_TABLE_LIST = _TABLE.tolist()


def sincos_int(phase):
    """sincos of one phase on Python ints, for the per-record loops."""
    phase &= 0xFFFFFF
    quadrant = phase >> 22
    index = (phase >> 13) & 0x1FF
    offset = (phase & 0x1FFF) - 4096
    low = _TABLE_LIST[index]
    high = _TABLE_LIST[511 - index]
    s = low + ((offset * SLOPE_CONSTANT * high + (1 << 35)) >> 36)
    c = high - ((offset * SLOPE_CONSTANT * low + (1 << 35)) >> 36)
    if quadrant == 0:
        return s, c
    if quadrant == 1:
        return c, -s
    if quadrant == 2:
        return -s, -c
    return -c, s


# -----------------------------------------------------------------------------
# Channel state
# -----------------------------------------------------------------------------

class ConditionState:
    """NCO phase and the last 22 inputs of both half-band stages."""

    def __init__(self):
        self.phase = 0
        self.history_re = [np.zeros(22, dtype=np.int64), np.zeros(22, dtype=np.int64)]
        self.history_im = [np.zeros(22, dtype=np.int64), np.zeros(22, dtype=np.int64)]


def mix(x_re, x_im, phase0, fine_freq, p=FULL):
    """Mixed samples of one job and the phase for the next job."""
    fine = int(fixed.wrap(fine_freq, p.FINE_FREQ_W))
    modulus = 1 << p.NCO_PHASE_W
    increment = (fine << p.FINE_FREQ_SHIFT) % modulus
    count = len(x_re)
    phase = (phase0 + np.arange(count, dtype=np.int64) * increment) % modulus
    sin, cos = sincos(phase)
    x_re = np.asarray(x_re, dtype=np.int64)
    x_im = np.asarray(x_im, dtype=np.int64)
    v_re = fixed.rq(x_re * cos + x_im * sin, p.MIX_SHIFT, p.COND_W)
    v_im = fixed.rq(x_im * cos - x_re * sin, p.MIX_SHIFT, p.COND_W)
    return v_re, v_im, (phase0 + count * increment) % modulus


def halfband(u_re, u_im, history_re, history_im, p=FULL):
    """One stage over an even number of inputs, with the 22 previous inputs."""
    full_re = np.concatenate([history_re, u_re])
    full_im = np.concatenate([history_im, u_im])
    taps = len(HALFBAND_TAPS)
    # Output m is completed by input 2m+1, which sits at 22 + 2m + 1 of full
    windows_re = np.lib.stride_tricks.sliding_window_view(full_re, taps)[1::2]
    windows_im = np.lib.stride_tricks.sliding_window_view(full_im, taps)[1::2]
    reversed_taps = HALFBAND_TAPS[::-1]
    w_re = fixed.rq(windows_re @ reversed_taps, p.HALFBAND_SHIFT, p.COND_W)
    w_im = fixed.rq(windows_im @ reversed_taps, p.HALFBAND_SHIFT, p.COND_W)
    return w_re, w_im, full_re[-22:], full_im[-22:]


def condition_job(state, x_re, x_im, fine_freq, halfbands, restart, p=FULL):
    """Conditioned samples of one job from its 64 matched-filter outputs."""
    if restart:
        state.__init__()
    stages = min(int(halfbands), 2)
    v_re, v_im, state.phase = mix(x_re, x_im, state.phase, fine_freq, p)
    for stage in range(stages):
        v_re, v_im, state.history_re[stage], state.history_im[stage] = halfband(
            v_re, v_im, state.history_re[stage], state.history_im[stage], p)
    return v_re, v_im
