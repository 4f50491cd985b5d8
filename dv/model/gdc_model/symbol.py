# =============================================================================
# symbol.py : bit-exact AGC, timing and carrier loops and records
# =============================================================================

from dataclasses import dataclass

from .condition import sincos_int
from .params import FULL

ETA_ONE      = 1 << 24
PHASE_MODULO = 1 << 24
SEQUENCE_MOD = 1 << FULL.SEQUENCE_W

MOD_BPSK    = 0
MOD_QPSK    = 1
MOD_8PSK    = 2
MOD_PI4QPSK = 3
MOD_DQPSK   = 4

TMETRIC_W    = 20
TIMING_RANGE = 1 << 14

# Nudges of the timing loop output while tmetric stands low, per restart
TIMING_NUDGE       = 1 << 19
TIMING_NUDGE_LEVEL = -512
TIMING_NUDGES      = 15

# Folded-angle carrier loop
ANGLE_W           = 16
ANGLE_MODULO      = 1 << ANGLE_W
HALF_TURN         = 1 << (ANGLE_W - 1)
QUARTER_TURN      = 1 << (ANGLE_W - 2)
CORDIC_STEPS      = 12
CORDIC_ANGLES     = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5)
LOCK_METRIC_SHIFT = 5
LOCK_METRIC_RQ_W  = 17
LOCK_DWELL        = 64
LOOP_TERM_SCALE   = 256
ACQUIRE_W         = 12
ACQUIRE_MAX       = (1 << ACQUIRE_W) - 1
REACQUIRE_COUNT   = 512
ACQUIRE_HELD      = (1 << ACQUIRE_W) - REACQUIRE_COUNT
CROSS_SHIFT       = 13
CROSS_OUT_SHIFT   = 15

# FLL detector of a gear
FLL_OFF    = 0
FLL_FOLDED = 1
FLL_CROSS  = 2

# Gears per order exponent m: first record, kp and ki offsets (None: no
# integral term), FLL detector and FLL shift offset, the kp and ki offsets of
# the settling gear (None: no settling gear), then those of the tracking gear
CARRIER_GEARS = {
    1: ((0,    0, 0,    FLL_FOLDED, 0,  1,    2,    1, 2),),
    2: ((0,    0, 0,    FLL_FOLDED, 0,  1,    2,    1, 2),),
    3: ((0,    0, -2,   FLL_FOLDED, -2, 1,    1,    1, 1),
        (160,  0, -2,   FLL_FOLDED, -1, 1,    1,    1, 1),
        (192,  0, -2,   FLL_FOLDED, 0,  1,    1,    1, 1),
        (320,  1, None, FLL_CROSS,  3,  None, None, 1, 2),
        (704,  1, None, FLL_CROSS,  6,  None, None, 1, 2),
        (1792, 0, 1,    FLL_OFF,    0,  None, None, 3, 5),
        (2240, 1, 2,    FLL_OFF,    0,  None, None, 3, 5),
        (2816, 2, 3,    FLL_OFF,    0,  None, None, 3, 5),
        (3392, 3, 5,    FLL_OFF,    0,  None, None, 3, 5)),
}

# An unlocked 8PSK count waits here for timing lock
ACQUIRE_WAIT = 128

# FLL shift step of a folded FLL gear once the lock metric is near, which
# 8PSK takes only while timing is locked
NEAR_FLL_STEP = {1: 3, 2: 3, 3: 2}


# -----------------------------------------------------------------------------
# Integer helpers on Python ints
# -----------------------------------------------------------------------------

def sat(value, width):
    top = (1 << (width - 1)) - 1
    if value > top:
        return top
    if value < -top - 1:
        return -top - 1
    return value


def rq(value, shift, width):
    if shift > 0:
        value = (value + (1 << (shift - 1))) >> shift
    top = (1 << (width - 1)) - 1
    if value > top:
        return top
    if value < -top - 1:
        return -top - 1
    return value


def sgn(value):
    return 1 if value >= 0 else -1


def clamp(value, low, high):
    if value > high:
        return high
    if value < low:
        return low
    return value


# -----------------------------------------------------------------------------
# Settings, state and records
# -----------------------------------------------------------------------------

@dataclass
class LoopConfig:
    agc_reference:   int = 0x6800
    agc_shift:       int = 5
    timing_kp_shift: int = 4
    timing_ki_shift: int = 13
    pll_kp_shift:    int = 2
    pll_ki_shift:    int = 6
    fll_shift:       int = 4

    timing_lock_threshold:  int = 0x0300
    carrier_lock_threshold: int = 0x1000


def config_lines(cfg):
    """Loop settings as the testbenches read them, one field a line."""
    return "".join(f"set {name} {getattr(cfg, name)}\n" for name in cfg.__dataclass_fields__)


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
        self.nudges = TIMING_NUDGES
        self.nudge_down = 0
        self.skip_seen = 0
        self.stuff_seen = 0
        self.dropped = 0
        self.window = [(0, 0)] * 4
        self.theta = 0
        self.freq = 0
        self.ymid = (0, 0)
        self.yprev = (0, 0)
        self.zprev = (0, 0)
        self.tmetric = 0
        self.psiprev = 0
        self.lmetric = 0
        self.dwell = 0
        self.tdwell = 0
        self.acquire = 0
        self.timing_lock = 0
        self.trace = None
        self.carrier_lock = 0

    def status_words(self):
        """STATUS_DATA0 and STATUS_DATA1 after the channel's latest job."""
        word0 = self.timing_lock | self.carrier_lock << 1
        word0 |= ((self.gain >> 8) & 0xFFFF) << 16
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
    if whole <= 16:
        return tuple(rq(value * mantissa, 16 - whole, p.AGC_W) for value in sample)
    return tuple(sat((value * mantissa) << (whole - 16), p.AGC_W) for value in sample)


def agc_update(sample, gain, cfg, p=FULL):
    error = clamp(cfg.agc_reference - mitchell_log(*sample) - (gain >> 5), -8192, 8191)
    return sat(gain + rq(32 * error, cfg.agc_shift, p.GAIN_W), p.GAIN_W)


TOP_24 = (1 << 23) - 1
BOTTOM_24 = -(1 << 23)


def farrow(window, mu, p=FULL):
    top = (1 << (p.AGC_W - 1)) - 1
    bottom = -top - 1
    result = []
    for part in (0, 1):
        a = window[0][part]
        b = window[1][part]
        c = window[2][part]
        d = window[3][part]
        c3 = -a + 3 * b - 3 * c + d
        c2 = 3 * a - 6 * b + 3 * c
        c1 = -2 * a - 3 * b + 6 * c - d

        # Horner steps, each rq(t * mu, 17, 24)
        t = (c3 * mu + (1 << 16)) >> 17
        t = (TOP_24 if t > TOP_24 else BOTTOM_24 if t < BOTTOM_24 else t) + c2
        t = (t * mu + (1 << 16)) >> 17
        t = (TOP_24 if t > TOP_24 else BOTTOM_24 if t < BOTTOM_24 else t) + c1
        t = (t * mu + (1 << 16)) >> 17
        t = TOP_24 if t > TOP_24 else BOTTOM_24 if t < BOTTOM_24 else t

        # rq(10923 t, 16, 24) and the interpolant's saturation
        t = (10923 * t + (1 << 15)) >> 16
        t = b + (TOP_24 if t > TOP_24 else BOTTOM_24 if t < BOTTOM_24 else t)
        result.append(top if t > top else bottom if t < bottom else t)
    return tuple(result)


# -----------------------------------------------------------------------------
# Angle and folding
# -----------------------------------------------------------------------------

def wrap(value):
    """Value modulo 2^16 read as a signed 16-bit number."""
    value %= ANGLE_MODULO
    return value - ANGLE_MODULO if value >= HALF_TURN else value


def cordic_angle(z):
    """Angle of z in 2^-16 turn by the vectoring CORDIC, unsigned."""
    x, y = z
    a = 0
    if x < 0:
        x, y, a = -z[0], -z[1], HALF_TURN
    for i in range(CORDIC_STEPS):
        if y >= 0:
            x, y, a = x + (y >> i), y - (x >> i), a + CORDIC_ANGLES[i]
        else:
            x, y, a = x - (y >> i), y + (x >> i), a - CORDIC_ANGLES[i]
    return a % ANGLE_MODULO


def triangle(d):
    if d > QUARTER_TURN:
        return HALF_TURN - d
    if d < -QUARTER_TURN:
        return -HALF_TURN - d
    return d


def loop_term(error, shift):
    """rq(256 error, shift, 24), and 0 for a shift of 24 or more."""
    if shift >= 24:
        return 0
    return rq(LOOP_TERM_SCALE * error, shift, 24)


def cross_detector(q, ymid, freq, p=FULL):
    """Turn of q against the mid interpolant, less half the loop frequency."""
    u_re = rq(q[0] * ymid[0] + q[1] * ymid[1], CROSS_SHIFT, p.AGC_W)
    u_im = rq(q[1] * ymid[0] - q[0] * ymid[1], CROSS_SHIFT, p.AGC_W)
    sin, cos = sincos_int((freq >> 1) % PHASE_MODULO)
    return rq(u_im * cos - u_re * sin, CROSS_OUT_SHIFT, p.AGC_W)


def carrier_gear(exponent, acquire, locked, cfg, settling=False, near=False, timing=True):
    """Proportional shift, integral shift (None for no term), FLL and FLL shift of a record.

    A shift whose setting and offset sum below 0 is 0. A folded FLL takes a
    smaller gain once the lock metric is near, for 8PSK only with timing lock.
    """
    row = [row for row in CARRIER_GEARS[exponent] if row[0] <= acquire][-1]
    _, kp, ki, detector, fll, settle_kp, settle_ki, track_kp, track_ki = row
    fll_shift = max(0, cfg.fll_shift + fll)
    if locked:
        kp, ki, detector, fll_shift = track_kp, track_ki, FLL_OFF, 0
    elif settling and settle_kp is not None:
        kp, ki, detector, fll_shift = settle_kp, settle_ki, FLL_OFF, 0
    elif cfg.fll_shift == 0:
        detector = FLL_OFF
    elif near and detector == FLL_FOLDED and (timing or exponent != 3):
        fll_shift = max(0, cfg.fll_shift + fll + NEAR_FLL_STEP[exponent])
    ki = None if ki is None else max(0, cfg.pll_ki_shift + ki)
    return max(0, cfg.pll_kp_shift + kp), ki, detector, fll_shift


def next_acquire(acquire, locked, timing_locked, exponent):
    """Record count after a record, held while locked and wrapping to 0 while not.

    A channel locked past ACQUIRE_HELD whose flag then stays clear for
    REACQUIRE_COUNT records starts its schedule again at row 0. An 8PSK count
    stays at ACQUIRE_WAIT while both flags are clear.
    """
    if locked:
        return min(acquire + 1, ACQUIRE_HELD)
    if exponent == 3 and not timing_locked and acquire == ACQUIRE_WAIT:
        return acquire
    return (acquire + 1) % (ACQUIRE_MAX + 1)


def wrap_frequency(value, limit):
    """((v + F) mod 2F) - F, so that the frequency stays from -F to F - 1."""
    return (value + limit) % (2 * limit) - limit


# Order exponent m, angle offset o, soft source and its shift
MODULATIONS = {
    MOD_BPSK:    (1, 0,    "z", 2),
    MOD_QPSK:    (2, 8192, "z", 2),
    MOD_8PSK:    (3, 0,    "z", 2),
    MOD_PI4QPSK: (2, 8192, "w", 2),
    MOD_DQPSK:   (2, 8192, "r", 3),
}


def modulation(mod):
    return MODULATIONS.get(mod, MODULATIONS[MOD_QPSK])


def angle_offset(mod, sequence):
    """pi/4-QPSK takes 8192 on records of even sequence number and 0 on odd ones."""
    if mod == MOD_PI4QPSK and sequence % 2:
        return 0
    return modulation(mod)[1]


def differential(z, zprev, p=FULL):
    w_re = rq(z[0] * zprev[0] + z[1] * zprev[1], 13, p.AGC_W)
    w_im = rq(z[1] * zprev[0] - z[0] * zprev[1], 13, p.AGC_W)
    return (w_re, w_im), (w_re - w_im, w_re + w_im)


def timing_lock_update(flag, dwell, tmetric, threshold):
    """Flag and dwell after one record, from the record's new tmetric.

    The flag sets on the first record at its level, and clears only after
    LOCK_DWELL successive records below three quarters of it.
    """
    if threshold == 0:
        return 0, 0
    if not flag:
        return int(tmetric >= threshold), 0
    if tmetric >= threshold - (threshold >> 2):
        return 1, 0
    if dwell == LOCK_DWELL - 1:
        return 0, 0
    return 1, dwell + 1


def carrier_lock_update(flag, dwell, lmetric, threshold, order_exponent):
    """Flag and dwell after one record, from the record's new lmetric."""
    if threshold == 0:
        return 0, 0
    if order_exponent == 3:
        set_level = threshold >> 1
        clear_level = set_level >> 1
    else:
        set_level = threshold
        clear_level = set_level - (set_level >> 2)
    counts = lmetric < clear_level if flag else lmetric >= set_level
    if not counts:
        return flag, 0
    if dwell == LOCK_DWELL - 1:
        return 1 - flag, 0
    return flag, dwell + 1


# -----------------------------------------------------------------------------
# Channel job
# -----------------------------------------------------------------------------

def symbol_job(state, samples, channel, rate_step, overload, restart,
               cfg=LoopConfig(), p=FULL, mod=MOD_QPSK):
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
                records.append(_on_time(state, interpolant, channel, overload, cfg, p, mod))
                state.parity = 0

        v_lag2, v_lag1 = v_lag1, state.v

    return records


def _on_time(state, q, channel, overload, cfg, p, mod):
    exponent, _, soft_source, soft_shift = modulation(mod)
    offset = angle_offset(mod, state.sequence)

    # Cross product before ymid is replaced
    cross = cross_detector(q, state.ymid, state.freq, p)

    # Gardner detector and PI filter, nudged while the timing flag and metric
    # as they stand put the on-time interpolants on the symbol transitions
    error = (state.ymid[0] * (q[0] - state.yprev[0])
             + state.ymid[1] * (q[1] - state.yprev[1]))
    error = rq(error, 4, 24)
    nudge = 0
    if not state.timing_lock and state.tmetric < TIMING_NUDGE_LEVEL and state.nudges:
        if state.nudges == TIMING_NUDGES:
            state.nudge_down = int(state.integ < 0)
        nudge = -TIMING_NUDGE if state.nudge_down else TIMING_NUDGE
        state.nudges -= 1
    state.integ = sat(state.integ + rq(error, cfg.timing_ki_shift, 22), 22)
    state.v = sat(state.integ + rq(error, cfg.timing_kp_shift, 22) + nudge, 22)
    state.yprev = q

    # Derotation
    sin, cos = sincos_int(state.theta)
    z = (rq(q[0] * cos + q[1] * sin, 17, p.AGC_W),
         rq(q[1] * cos - q[0] * sin, 17, p.AGC_W))

    # Differential product
    w, r = differential(z, state.zprev, p)
    state.zprev = z

    # Folded angle and phase error
    alpha = cordic_angle(z)
    psi = wrap((alpha - offset) << exponent)
    phase_error = psi >> exponent

    # Frequency detector
    step = wrap(psi - state.psiprev)
    state.psiprev = psi
    frequency_error = triangle(step) >> exponent

    # Loop filter in the gear of the flags, the dwell, the metric and the record
    # count as they stand
    near = state.lmetric >= cfg.carrier_lock_threshold >> 2
    kp, ki, detector, fll_shift = carrier_gear(exponent, state.acquire, state.carrier_lock, cfg,
                                               state.dwell > 0, near, state.timing_lock)
    held = ki is None or (exponent == 3 and not state.carrier_lock and not state.timing_lock)
    state.acquire = next_acquire(state.acquire, state.carrier_lock, state.timing_lock, exponent)
    integral = 0 if ki is None else loop_term(phase_error, ki)
    fll = 0
    if detector == FLL_FOLDED:
        fll = loop_term(frequency_error, fll_shift)
    elif detector == FLL_CROSS:
        fll = loop_term(cross, fll_shift)
    limit = 1 << (23 - exponent)
    if state.trace is not None:
        state.trace.append((frequency_error, cross))
    state.freq = wrap_frequency(state.freq + integral + fll, limit)
    state.theta = (state.theta + state.freq + loop_term(phase_error, kp)) % PHASE_MODULO

    # Record with the flags as they stood
    soft = {"z": z, "w": w, "r": r}[soft_source]
    record = Record(channel, state.sequence,
                    rq(soft[0], soft_shift, p.SOFT_W), rq(soft[1], soft_shift, p.SOFT_W),
                    bool(state.restart_pending), bool(state.skip_seen),
                    bool(state.stuff_seen), bool(overload),
                    bool(state.timing_lock), bool(state.carrier_lock))
    state.sequence = (state.sequence + 1) % SEQUENCE_MOD
    state.restart_pending = 0
    state.skip_seen = 0
    state.stuff_seen = 0

    # Timing lock with dwell on clear, held while an interpolant is beyond the
    # AGC's range, which BPSK reaches in one part at twice the level of the others
    level = cfg.timing_lock_threshold
    timing_range = TIMING_RANGE << 1 if exponent == 1 else TIMING_RANGE
    if (abs(q[0]) < timing_range and abs(q[1]) < timing_range
            and abs(state.ymid[0]) < timing_range and abs(state.ymid[1]) < timing_range):
        timing = abs(q[0]) + abs(q[1]) - abs(state.ymid[0]) - abs(state.ymid[1])
        state.tmetric += rq(timing - state.tmetric, 6, TMETRIC_W)
        state.timing_lock, state.tdwell = timing_lock_update(state.timing_lock, state.tdwell,
                                                             state.tmetric, level)
    elif level == 0:
        state.timing_lock, state.tdwell = 0, 0

    # Carrier lock with dwell, held off in a gear without integral term and,
    # for an unlocked 8PSK carrier, while timing lock stood clear
    cosine = QUARTER_TURN - abs(psi)
    state.lmetric += rq(cosine - state.lmetric, LOCK_METRIC_SHIFT, LOCK_METRIC_RQ_W)
    if held:
        state.dwell = 0
    else:
        state.carrier_lock, state.dwell = carrier_lock_update(
            state.carrier_lock, state.dwell, state.lmetric, cfg.carrier_lock_threshold, exponent)
    return record
