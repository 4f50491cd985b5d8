# =============================================================================
# tx_modulator.py : bit-exact symbol mapping, pulse shaper and NCO
# =============================================================================

from dataclasses import dataclass, field, replace

import numpy as np

from . import fixed
from .condition import sincos
from .tx_params import MOD_BPSK, MOD_DQPSK, MOD_PI4QPSK, MOD_QPSK, TX

QPSK_OCTANT = np.array([1, 3, 7, 5], dtype=np.int64)
PI4_STEP    = np.array([1, 3, 7, 5], dtype=np.int64)
DQPSK_STEP  = np.array([0, 2, 6, 4], dtype=np.int64)
GRAY8_OCTANT = np.array([o for v in range(8) for o in range(8) if o ^ (o >> 1) == v],
                        dtype=np.int64)

INITIAL_OCTANT = {MOD_PI4QPSK: 0, MOD_DQPSK: 1}

EVENT_BURST_START = "burst_start"
EVENT_UNDERRUN    = "underrun"
EVENT_BURST_END   = "burst_end"


# -----------------------------------------------------------------------------
# Blocks, descriptors and state
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class Block:
    """One record's payload: 16 symbols of 3 bits and the end-of-burst flag."""
    symbols: tuple
    end_of_burst: bool = False

    @classmethod
    def from_word(cls, word, end_of_burst=False):
        return cls(tuple((int(word) >> (3 * i)) & 7 for i in range(16)), bool(end_of_burst))

    def word(self):
        return sum((int(v) & 7) << (3 * i) for i, v in enumerate(self.symbols))


@dataclass(frozen=True)
class Descriptor:
    mod:       int
    rate_step: int
    gain:      int
    fine_freq: int
    restart:   bool
    frame:     int


@dataclass
class ChannelState:
    running:     bool = False
    timing:      int = 0
    theta:       int = 0
    octant:      int = 0
    start_frame: int = 0
    underruns:   int = 0


@dataclass
class ModulatorResult:
    re: np.ndarray
    im: np.ndarray
    state: ChannelState
    advance: int
    events: list = field(default_factory=list)
    underruns: int = 0


def initial_octant(mod):
    return INITIAL_OCTANT.get(int(mod), 0)


def reset_state(mod):
    return ChannelState(octant=initial_octant(mod))


# -----------------------------------------------------------------------------
# Mapping
# -----------------------------------------------------------------------------

def octant_of(mod, value):
    """Octant of a symbol for the absolute modes."""
    value = int(value)
    if mod == MOD_BPSK:
        return 4 * (value & 1)
    if mod == MOD_QPSK:
        return int(QPSK_OCTANT[value & 3])
    return int(GRAY8_OCTANT[value & 7])


def step_of(mod, value):
    """Octant step of a symbol for the differential modes."""
    table = PI4_STEP if mod == MOD_PI4QPSK else DQPSK_STEP
    return int(table[int(value) & 3])


def differential(mod):
    return mod in (MOD_PI4QPSK, MOD_DQPSK)


def point(octant, p=TX):
    amplitude = (1 << (p.TX_POINT_W - 1)) - 1
    angle = np.pi / 4.0 * np.asarray(octant, dtype=float)
    re = np.floor(amplitude * np.cos(angle) + 0.5).astype(np.int64)
    im = np.floor(amplitude * np.sin(angle) + 0.5).astype(np.int64)
    return re, im


# -----------------------------------------------------------------------------
# Pulse terms
# -----------------------------------------------------------------------------

def pulse_terms(pulse, fraction, p=TX):
    """p[j] for j = 0 .. 7 of every sample, from the 19 fraction bits of t[m]."""
    table = np.concatenate([fixed.as_int(pulse), [0]])
    phase = fixed.as_int(fraction) >> (p.TX_TIMING_FRAC_W - 6)
    interp = (fixed.as_int(fraction) >> 1) & 0xFFF
    index = 64 * np.arange(8)[None, :] + phase[:, None]
    low, high = table[index], table[index + 1]
    return low + (((high - low) * interp[:, None] + (1 << 11)) >> 12)


# -----------------------------------------------------------------------------
# Modulator job
# -----------------------------------------------------------------------------

def _signed(value, width):
    return int(fixed.wrap(value, width))


@dataclass
class JobPlan:
    """Symbol decisions of one job, shared by the bit-exact model and the twin."""
    state: ChannelState
    advance: int
    events: list
    underruns: int
    running: bool
    phases: np.ndarray
    whole: np.ndarray = None
    fraction: np.ndarray = None
    low: int = 0
    octants: np.ndarray = None
    live: np.ndarray = None

    def symbol_index(self):
        """Index into octants and live of the symbol of term j of every sample."""
        return self.whole[:, None] + 4 - np.arange(8)[None, :] - self.low


def plan_job(state, desc, base, blocks, p=TX):
    """Burst state, timing, live symbols and octants of one job.

    Follows the Transmitter Datapath Arithmetic, sections 2 and 3.
    """
    one = 1 << p.TX_TIMING_FRAC_W
    timing_mod = 1 << p.TX_TIMING_W
    mod = int(desc.mod)
    state = reset_state(mod) if desc.restart else replace(state)
    events = []

    # Carrier phases of the job
    fine = int(fixed.wrap(desc.fine_freq, p.FINE_FREQ_W))
    phase_mod = 1 << p.NCO_PHASE_W
    increment = (fine << p.FINE_FREQ_SHIFT) % phase_mod
    phases = (state.theta + np.arange(p.TX_JOB_SAMPLES, dtype=np.int64) * increment) % phase_mod
    state.theta = (state.theta + p.TX_JOB_SAMPLES * increment) % phase_mod

    blocks = list(blocks) + [None] * (p.TX_FETCH_BLOCKS - len(blocks))
    base_units = (16 * int(base) * one) % timing_mod

    # Burst start
    if not state.running:
        if blocks[0] is None:
            return JobPlan(state, 0, events, 0, False, phases)
        state.running = True
        state.timing = (base_units - 4 * one) % timing_mod
        state.octant = initial_octant(mod)
        state.start_frame = int(desc.frame)
        events.append(EVENT_BURST_START)

    # Times relative to the window base
    start = _signed(state.timing - base_units, p.TX_TIMING_W)
    step = int(desc.rate_step)
    end = start + p.TX_JOB_SAMPLES * step
    times = start + np.arange(p.TX_JOB_SAMPLES, dtype=np.int64) * step
    whole = times >> p.TX_TIMING_FRAC_W
    fraction = times & (one - 1)

    # End of burst within the fetched blocks
    last = None
    for entry, block in enumerate(blocks):
        if block is not None and block.end_of_burst:
            last = 16 * entry + 15
            break

    # Live symbols, indexed from the lowest symbol any sample reaches
    low = int(whole[0]) - 3
    high = int(whole[-1]) + 4
    ks = np.arange(low, high + 1)
    present = np.zeros(len(ks), dtype=bool)
    values = np.zeros(len(ks), dtype=np.int64)
    for n, k in enumerate(ks):
        if 0 <= k < 16 * p.TX_FETCH_BLOCKS and blocks[k // 16] is not None:
            present[n] = True
            values[n] = blocks[k // 16].symbols[k % 16]
    live = present & (ks >= 0)
    if last is not None:
        live &= ks <= last

    # Octants
    octants = np.zeros(len(ks), dtype=np.int64)
    if differential(mod):
        steps = np.array([step_of(mod, v) if alive else 0 for v, alive in zip(values, live)],
                         dtype=np.int64)
        # Chain runs both ways from the octant of the last symbol already due
        position = -(-start // one) - 1 - low
        octants[position] = state.octant
        for n in range(position + 1, len(ks)):
            octants[n] = (octants[n - 1] + steps[n]) % 8
        for n in range(position - 1, -1, -1):
            octants[n] = (octants[n + 1] - steps[n + 1]) % 8
        final = -(-end // one) - 1
        state.octant = int(octants[final - low])
    else:
        octants = np.array([octant_of(mod, v) for v in values], dtype=np.int64)

    # Underruns among the due symbols
    first_due = -(-start // one)
    last_due = -(-end // one) - 1
    underruns = 0
    for k in range(first_due, last_due + 1):
        if k < 0 or (last is not None and k > last):
            continue
        inside = k < 16 * p.TX_FETCH_BLOCKS and blocks[k // 16] is not None
        if not inside:
            underruns += 1
    if underruns:
        state.underruns = min(state.underruns + underruns, (1 << p.TX_UNDERRUN_W) - 1)
        events.append(EVENT_UNDERRUN)

    # Burst end and window advance
    if last is not None and end >= (last + 4) * one:
        state.running = False
        advance = last // 16 + 1
        events.append(EVENT_BURST_END)
    else:
        advance = ((end >> p.TX_TIMING_FRAC_W) - 3) >> 4
    state.timing = (base_units + end) % timing_mod

    return JobPlan(state, int(advance), events, underruns, True, phases,
                   whole, fraction, low, octants, live)


def modulator_job(state, desc, base, blocks, pulse, p=TX):
    """One channel job (Transmitter Datapath Arithmetic, sections 2 to 4).

    state is the channel's ChannelState before the job, desc its Descriptor,
    base the window base qb and blocks four entries B[0..3], each a Block or
    None when absent. Returns the 128-point block u, the new state, the
    window advance, the events in the order posted and the job's underruns.
    """
    plan = plan_job(state, desc, base, blocks, p)
    u_re = np.zeros(p.TX_PROFILE_BINS, dtype=np.int64)
    u_im = np.zeros(p.TX_PROFILE_BINS, dtype=np.int64)
    if not plan.running:
        return ModulatorResult(u_re, u_im, plan.state, 0, plan.events, 0)

    point_re, point_im = point(plan.octants, p)
    amp_re = np.where(plan.live, point_re, 0)
    amp_im = np.where(plan.live, point_im, 0)

    # Shaper
    terms = pulse_terms(pulse, plan.fraction, p)
    symbol = plan.symbol_index()
    s_re = fixed.rq(np.sum(amp_re[symbol] * terms, axis=1), p.TX_SHAPE_SHIFT, p.TX_MOD_W)
    s_im = fixed.rq(np.sum(amp_im[symbol] * terms, axis=1), p.TX_SHAPE_SHIFT, p.TX_MOD_W)

    # Gain
    gain = int(desc.gain)
    g_re = fixed.rq(s_re * gain, p.TX_GAIN_SHIFT, p.TX_MOD_W)
    g_im = fixed.rq(s_im * gain, p.TX_GAIN_SHIFT, p.TX_MOD_W)

    # Carrier NCO
    sn, cn = sincos(plan.phases)
    x_re = fixed.rq(g_re * cn - g_im * sn, p.TX_MIX_SHIFT, p.TX_MOD_W)
    x_im = fixed.rq(g_im * cn + g_re * sn, p.TX_MIX_SHIFT, p.TX_MOD_W)

    first = p.TX_JOB_FIRST
    u_re[first:first + p.TX_JOB_SAMPLES] = x_re
    u_im[first:first + p.TX_JOB_SAMPLES] = x_im
    return ModulatorResult(u_re, u_im, plan.state, plan.advance, plan.events, plan.underruns)
