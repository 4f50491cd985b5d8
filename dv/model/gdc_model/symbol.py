# =============================================================================
# symbol.py : bit-exact AGC, timing and carrier loops and records
# =============================================================================

from dataclasses import dataclass

from .condition import sincos
from .params import FULL

ETA_ONE      = 1 << 24
PHASE_MODULO = 1 << 24
SEQUENCE_MOD = 1 << FULL.SEQUENCE_W


# -----------------------------------------------------------------------------
# Integer helpers on Python ints
# -----------------------------------------------------------------------------

def sat(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def rq(value, shift, width):
    if shift > 0:
        value = (value + (1 << (shift - 1))) >> shift
    return sat(value, width)


def sgn(value):
    return 1 if value >= 0 else -1


def clamp(value, low, high):
    return max(low, min(high, value))


# -----------------------------------------------------------------------------
# Settings, state and records
# -----------------------------------------------------------------------------

@dataclass
class LoopConfig:
    agc_reference:   int = 0x6800
    agc_shift:       int = 5
    timing_kp_shift: int = 3
    timing_ki_shift: int = 10
    pll_kp_shift:    int = 6
    pll_ki_shift:    int = 10


@dataclass
class Record:
    channel:      int
    sequence:     int
    soft_i:       int
    soft_q:       int
    restart:      bool
    skip:         bool
    stuff:        bool
    overload:     bool
    timing_lock:  bool = False
    carrier_lock: bool = False

    def word(self):
        """64-bit record as it leaves the output stream."""
        value = (self.soft_i & 0xFFFF) | ((self.soft_q & 0xFFFF) << 16)
        value |= int(self.overload) << 34
        value |= int(self.stuff) << 35
        value |= int(self.skip) << 36
        value |= int(self.restart) << 37
        value |= int(self.carrier_lock) << 38
        value |= int(self.timing_lock) << 39
        value |= (self.sequence & 0xFFF) << 40
        value |= (self.channel & 0x7FF) << 52
        return value


class SymbolState:
    """Loop state of one channel, at its restart values when built."""

    def __init__(self):
        self.gain = 0
        self.eta = 0
        self.hold = 0
        self.parity = 0
        self.sequence = 0
        self.restart_pending = 1
        self.integ = 0
        self.v = 0
        self.skip_seen = 0
        self.stuff_seen = 0
        self.dropped = 0
        self.window = [(0, 0)] * 4
        self.theta = 0
        self.freq = 0
        self.ymid = (0, 0)
        self.yprev = (0, 0)

    def status_words(self):
        """STATUS_DATA0 and STATUS_DATA1 after the channel's latest job."""
        word0 = ((self.gain >> 8) & 0xFFFF) << 16
        word1 = ((self.freq >> 8) & 0xFFFF) | (self.dropped & 0xFFFF) << 16
        return word0, word1


# -----------------------------------------------------------------------------
# Loop arithmetic
# -----------------------------------------------------------------------------

def mitchell_log(re, im):
    power = re * re + im * im
    if power == 0:
        return 0
    lead = power.bit_length() - 1
    return 1024 * lead + ((power << 10) >> lead) - 1024


def agc_scale(sample, gain, p=FULL):
    whole = gain >> 16
    mantissa = 65536 + gain - 65536 * whole
    parts = []
    for value in sample:
        product = value * mantissa
        if whole <= 16:
            parts.append(rq(product, 16 - whole, p.AGC_W))
        else:
            parts.append(sat(product << (whole - 16), p.AGC_W))
    return tuple(parts)


def agc_update(sample, gain, cfg, p=FULL):
    error = clamp(cfg.agc_reference - mitchell_log(*sample) - (gain >> 5), -8192, 8191)
    return sat(gain + rq(32 * error, cfg.agc_shift, p.GAIN_W), p.GAIN_W)


def farrow(window, mu, p=FULL):
    result = []
    for part in range(2):
        a, b, c, d = (sample[part] for sample in window)
        c3 = -a + 3 * b - 3 * c + d
        c2 = 3 * a - 6 * b + 3 * c
        c1 = -2 * a - 3 * b + 6 * c - d
        t2 = rq(c3 * mu, 17, 24) + c2
        t1 = rq(t2 * mu, 17, 24) + c1
        t0 = rq(t1 * mu, 17, 24)
        result.append(sat(b + rq(10923 * t0, 16, 24), p.AGC_W))
    return tuple(result)


# -----------------------------------------------------------------------------
# Channel job
# -----------------------------------------------------------------------------

def symbol_job(state, samples, channel, rate_step, overload, restart,
               cfg=LoopConfig(), p=FULL):
    """Records of one job from its conditioned samples [(re, im), ...]."""
    if restart:
        state.__init__()
    records = []
    reads = 0
    count = len(samples)

    # The NCO sees v two steps late within a job, and the whole of it at a job start
    v_lag1 = v_lag2 = state.v

    while reads < count:
        # Read
        if not state.hold:
            sample = samples[reads]
            reads += 1
            scaled = agc_scale(sample, state.gain, p)
            state.gain = agc_update(sample, state.gain, cfg, p)
            state.window = state.window[1:] + [scaled]

        # Timing NCO
        step = 32 * rate_step + v_lag2
        reciprocal = 3 * (1 << 19) - 2 * rate_step
        interpolant = None
        if state.eta < step:
            mu = rq((state.eta >> 7) * reciprocal, 19, 19)
            interpolant = farrow(state.window, mu, p)
            state.eta += ETA_ONE
            if state.eta < step:
                state.stuff_seen = 1
                state.hold = 1
            else:
                state.eta -= step
                state.hold = 0
        else:
            state.skip_seen = 1
            state.eta -= step
            state.hold = 0

        # Interpolant
        if interpolant is not None:
            if state.parity == 0:
                state.ymid = interpolant
                state.parity = 1
            else:
                records.append(_on_time(state, interpolant, channel, overload, cfg, p))
                state.parity = 0

        v_lag2, v_lag1 = v_lag1, state.v

    return records


def _on_time(state, q, channel, overload, cfg, p):
    # Gardner detector and PI filter
    error = (state.ymid[0] * (q[0] - state.yprev[0])
             + state.ymid[1] * (q[1] - state.yprev[1]))
    error = rq(error, 4, 24)
    state.integ = sat(state.integ + rq(error, cfg.timing_ki_shift, 22), 22)
    state.v = sat(state.integ + rq(error, cfg.timing_kp_shift, 22), 22)
    state.yprev = q

    # Derotation and carrier loop
    sin, cos = sincos(state.theta)
    sin, cos = int(sin), int(cos)
    z_re = rq(q[0] * cos + q[1] * sin, 17, p.AGC_W)
    z_im = rq(q[1] * cos - q[0] * sin, 17, p.AGC_W)
    phase_error = sgn(z_re) * z_im - sgn(z_im) * z_re
    state.freq = sat(state.freq + rq(4096 * phase_error, cfg.pll_ki_shift, 24), 24)
    state.theta = (state.theta + state.freq
                   + rq(4096 * phase_error, cfg.pll_kp_shift, 24)) % PHASE_MODULO

    record = Record(channel, state.sequence, rq(z_re, 2, p.SOFT_W), rq(z_im, 2, p.SOFT_W),
                    bool(state.restart_pending), bool(state.skip_seen),
                    bool(state.stuff_seen), bool(overload))
    state.sequence = (state.sequence + 1) % SEQUENCE_MOD
    state.restart_pending = 0
    state.skip_seen = 0
    state.stuff_seen = 0
    return record
