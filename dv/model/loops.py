#!/usr/bin/env python3
# =============================================================================
# loops.py : loop lock time and bit error rate
# =============================================================================

import argparse
import dataclasses
import sys
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass
from functools import partial
from pathlib import Path

import numpy as np
from scipy import special

sys.path.insert(0, str(Path(__file__).resolve().parent))

from gdc_model import symbol  # noqa: E402

RATE_ONE    = 1 << 19
COND_MAX    = (1 << 23) - 1
BASE_RATE   = 50e3
ROLL_OFF    = 0.35
SPAN        = 8
LEVEL       = 2.0 ** 13
LOCK_TARGET = 300
BER_TARGET  = 1e-3
LOSS_TARGET = 0.5
BLOCK       = 128
FALSE_SER   = 0.25
QUIET_SPAN  = 2000
LONG_SPAN   = 5000
SWEEP_HZ    = (0, 25, 50, 100, 150, 200, 300)
SWEEP_SPAN  = 400
STATS_SPAN  = 20000
STATS_HZ    = 100
SEED_SETS   = 4
STEP_HZ     = 300
EVENT_AT    = 3700
FADE_SPAN   = 256
RELOCK_SPAN = 5000
SILENCE     = 64
PHASES      = 16
PHASE_SEEDS = 3
PHASE_SPAN  = 480
QPSK_BITS   = np.array([0b00, 0b01, 0b11, 0b10])
QUADRANT    = np.array([0, 1, 3, 2])

BITS = {symbol.MOD_BPSK: 1, symbol.MOD_QPSK: 2, symbol.MOD_8PSK: 3,
        symbol.MOD_PI4QPSK: 2, symbol.MOD_DQPSK: 2}
NAMES = {symbol.MOD_BPSK: "BPSK", symbol.MOD_QPSK: "QPSK", symbol.MOD_8PSK: "8PSK",
         symbol.MOD_PI4QPSK: "PI4QPSK", symbol.MOD_DQPSK: "DQPSK"}
DIFFERENTIAL = (symbol.MOD_PI4QPSK, symbol.MOD_DQPSK)


def order(mod):
    return 1 << BITS[mod]


# -----------------------------------------------------------------------------
# Closed-form curves
# -----------------------------------------------------------------------------

def qfunc(x):
    return 0.5 * special.erfc(np.asarray(x) / np.sqrt(2.0))


def qpsk_ber(ebn0_db):
    return qfunc(np.sqrt(2.0 * 10 ** (np.asarray(ebn0_db) / 10.0)))


def psk8_ser(esn0_db):
    """Nearest-neighbour bound, tight above about 8 dB."""
    return 2.0 * qfunc(np.sqrt(2.0 * 10 ** (np.asarray(esn0_db) / 10.0)) * np.sin(np.pi / 8))


def psk8_ber(esn0_db):
    """Gray mapping, one bit per symbol error."""
    return psk8_ser(esn0_db) / 3.0


def theory_ser(mod, esn0_db):
    """Symbol error rate of the decisions that the soft outputs carry.

    The two differential modulations take the product of two noisy symbols,
    so they follow the high-level approximation of 4-ary differential
    detection, 2 Q(sqrt(2 Es/N0) sin(pi / (4 sqrt 2))).
    """
    gamma = 10 ** (np.asarray(esn0_db) / 10.0)
    if mod == symbol.MOD_BPSK:
        return qfunc(np.sqrt(2.0 * gamma))
    if mod == symbol.MOD_8PSK:
        return psk8_ser(esn0_db)
    if mod in DIFFERENTIAL:
        return 2.0 * qfunc(np.sqrt(2.0 * gamma) * np.sin(np.pi / (4 * np.sqrt(2.0))))
    tail = qfunc(np.sqrt(gamma))
    return 2.0 * tail - tail * tail


def qpsk_ebn0_at(ber):
    """Eb/N0 in dB at which the QPSK curve reaches ber."""
    x = special.erfcinv(2.0 * ber)
    return 10.0 * np.log10(x * x)


# -----------------------------------------------------------------------------
# Conditioned-domain stimulus
# -----------------------------------------------------------------------------

@dataclass
class Case:
    name:       str
    mod:        int
    baud:       float
    halfbands:  int
    esn0_db:    float
    ppm:        float
    carrier_hz: float
    symbols:    int
    seed:       int
    channel:    int = 0
    level:      float = LEVEL
    sent_mod:   int = -1
    noise_only: bool = False
    event:      str = ""
    event_at:   int = 0
    fade:       int = 0
    start:      float = -1.0

    @property
    def signal_mod(self):
        return self.mod if self.sent_mod < 0 else self.sent_mod

    @property
    def negative(self):
        return self.noise_only or self.signal_mod != self.mod


def raised_cosine(t, beta=ROLL_OFF):
    t = np.asarray(t, dtype=float)
    denominator = 1.0 - (2.0 * beta * t) ** 2
    edge = np.abs(denominator) < 1e-9
    value = np.sinc(t) * np.cos(np.pi * beta * t) / np.where(edge, 1.0, denominator)
    return np.where(edge, np.pi / 4.0 * np.sinc(1.0 / (2.0 * beta)), value)


def root_raised_cosine(t, beta=ROLL_OFF):
    """Unit-energy pulse for a symbol period of 1."""
    t = np.asarray(t, dtype=float)
    value = np.empty_like(t)
    centre = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4.0 * beta * t) - 1.0) < 1e-9
    normal = ~(centre | edge)
    tn = t[normal]
    value[normal] = ((np.sin(np.pi * tn * (1 - beta))
                      + 4 * beta * tn * np.cos(np.pi * tn * (1 + beta)))
                     / (np.pi * tn * (1 - (4 * beta * tn) ** 2)))
    value[centre] = 1 - beta + 4 * beta / np.pi
    value[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                       + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return value


def points(mod):
    if mod == symbol.MOD_BPSK:
        return np.array([1.0, -1.0], dtype=complex)
    if mod == symbol.MOD_8PSK:
        return np.exp(1j * np.pi / 4 * np.arange(8))
    return np.exp(1j * (np.pi / 4 + np.pi / 2 * np.arange(4)))


def transmit(mod, index):
    """Channel symbols of the decision indices.

    For the differential modulations the index is the phase step from the
    previous symbol, 45 + 90 k degrees for pi/4-QPSK and 90 k for DQPSK.
    """
    if mod == symbol.MOD_PI4QPSK:
        return np.exp(1j * np.cumsum(np.pi / 4 * (2 * index + 1)))
    if mod == symbol.MOD_DQPSK:
        return np.exp(1j * (np.pi / 4 + np.cumsum(np.pi / 2 * index)))
    return points(mod)[index]


def stimulus(case, start=None):
    """Samples, rate step and symbol indices of one case.

    The samples are those after the matched filter, so the signal carries the
    raised-cosine pulse and the noise is white noise through the root pulse.
    Symbol k is centred at time k symbols, and Es/N0 holds at that instant.
    A given start puts sample 0 at time SPAN + start instead of a random one,
    and so does a case's own start when it is not negative.
    """
    if start is None and case.start >= 0:
        start = case.start
    rng = np.random.default_rng(case.seed)
    sample_rate = BASE_RATE / (1 << case.halfbands)
    per_job = 64 >> case.halfbands
    per_symbol = sample_rate / case.baud
    jobs = int(np.ceil(case.symbols * per_symbol / per_job))
    count = jobs * per_job

    mod = case.signal_mod
    index = rng.integers(0, order(mod), int(count / per_symbol) + 4 * SPAN + 8)
    data = transmit(mod, index)
    if case.noise_only:
        data = np.zeros_like(data)

    # Signal at the sample instants
    random_start = rng.uniform(0, 1)
    instants = np.arange(count) / per_symbol + SPAN + (random_start if start is None else start)
    signal = np.zeros(count, dtype=complex)
    for offset in range(-SPAN, SPAN + 1):
        k = np.floor(instants).astype(int) + offset
        signal += data[np.clip(k, 0, len(data) - 1)] * raised_cosine(instants - k)
    elapsed = np.arange(count) / per_symbol
    if case.event == "fade":
        signal[(elapsed >= case.event_at) & (elapsed < case.event_at + case.fade)] = 0

    # Noise through the matched filter
    taps = root_raised_cosine(np.arange(-SPAN * per_symbol, SPAN * per_symbol + 1) / per_symbol)
    taps /= np.sqrt(per_symbol)
    size = count + len(taps)
    white = (rng.normal(size=size) + 1j * rng.normal(size=size)) / np.sqrt(2)
    coloured = np.convolve(white, taps, mode="valid")[:count]
    noise_level = 1.0 if case.noise_only else np.sqrt(10 ** (-case.esn0_db / 10.0))
    signal += noise_level * coloured

    # Carrier offset and level
    phase = 2 * np.pi * (case.carrier_hz / sample_rate * np.arange(count) + rng.uniform())
    if case.event == "step":
        phase += 2 * np.pi * STEP_HZ / case.baud * np.maximum(0.0, elapsed - case.event_at)
    signal *= case.level * np.exp(1j * phase)
    re = np.clip(np.round(signal.real), -COND_MAX - 1, COND_MAX).astype(np.int64)
    im = np.clip(np.round(signal.imag), -COND_MAX - 1, COND_MAX).astype(np.int64)

    rate_step = int(round(RATE_ONE * 2.0 * case.baud / sample_rate * (1 + case.ppm * 1e-6)))
    samples = [(int(a), int(b)) for a, b in zip(re, im)]
    return samples, rate_step, per_job, index


def run_model(case, samples, rate_step, per_job, cfg=symbol.LoopConfig()):
    state = symbol.SymbolState()
    records = []
    for start in range(0, len(samples), per_job):
        records += symbol.symbol_job(state, samples[start:start + per_job], case.channel,
                                     rate_step, False, start == 0, cfg, mod=case.mod)
    return records


# -----------------------------------------------------------------------------
# Lock time and errors from records
# -----------------------------------------------------------------------------

@dataclass
class Result:
    case:         Case
    records:      int
    first_lock:   int
    held:         int
    losses:       int
    slips:        int
    bits:         int
    bit_errors:   int
    symbol_errors: int
    strict_errors: int = 0
    false_blocks: int = 0
    carrier_sets: int = 0

    @property
    def ber(self):
        return self.bit_errors / self.bits if self.bits else float("nan")

    @property
    def ser(self):
        return self.symbol_errors / max(1, self.bits // BITS[self.case.mod])

    @property
    def missed(self):
        """Lock test outcome, or for a negative case any carrier lock at all."""
        if self.case.negative:
            return self.carrier_sets > 0
        return (self.first_lock > min(self.records - 1, LOCK_TARGET) or self.losses > 0
                or self.slips > 0 or self.false_blocks > 0)


def decisions(mod, soft_i, soft_q):
    soft_i = np.asarray(soft_i)
    soft_q = np.asarray(soft_q)
    if mod == symbol.MOD_BPSK:
        return (soft_i < 0).astype(int)
    if mod == symbol.MOD_8PSK:
        angle = np.arctan2(soft_q.astype(float), soft_i.astype(float))
        return np.round(angle / (np.pi / 4)).astype(int) % 8
    return QUADRANT[(soft_q < 0).astype(int) * 2 + (soft_i < 0).astype(int)]


def gray(value):
    return value ^ (value >> 1)


def align(size, index, block, base, rotations=None):
    """Delay from record to symbol index and rotation that match block best."""
    best = None
    for delay in range(0, 2 * SPAN + 8):
        sent = index[base + delay:base + delay + len(block)]
        if len(sent) < len(block):
            break
        for rotation in range(size if rotations is None else rotations):
            hits = int(np.sum((sent + rotation) % size == block))
            if best is None or hits > best[0]:
                best = (hits, delay, rotation)
    return best[1], best[2]


def labels(mod, symbols):
    """Gray bits of symbol indices, (Q < 0, I < 0) for the 4-point ones."""
    if mod == symbol.MOD_BPSK:
        return np.asarray(symbols)
    return QPSK_BITS[symbols] if mod != symbol.MOD_8PSK else gray(symbols)


def rotations(mod):
    """A constant carrier phase cancels in the differential decisions."""
    return 1 if mod in DIFFERENTIAL else order(mod)


def truth(case, index, soft_i, soft_q, lock):
    """Expected hard bits of every record from lock on, -1 before it.

    One alignment, found over the first block after lock, holds for the whole
    run, so a later slip shows up as errors.
    """
    size = order(case.mod)
    result = np.full(len(soft_i), -1, dtype=int)
    if lock >= len(soft_i) or case.negative:
        return result
    decided = decisions(case.mod, soft_i[lock:lock + BLOCK], soft_q[lock:lock + BLOCK])
    delay, rotation = align(size, index, decided, lock, rotations(case.mod))
    sent = (index[lock + delay:lock + delay + len(soft_i) - lock] + rotation) % size
    result[lock:lock + len(sent)] = labels(case.mod, sent)
    return result


def analyse(case, index, soft_i, soft_q, timing_lock, carrier_lock):
    """Lock time from the flags, then bit errors after lock.

    The symbol that a record belongs to and the rotation of the constellation
    are found as the best match in every block of records after lock, and a
    change between blocks is counted as a slip. A block whose symbol error
    rate exceeds FALSE_SER is a false lock.
    """
    both = np.asarray(timing_lock, bool) & np.asarray(carrier_lock, bool)
    count = len(both)
    carrier_sets = int(np.sum(np.asarray(carrier_lock, bool)))
    first = int(np.argmax(both)) if both.any() else count
    unlocked = np.nonzero(~both)[0]
    held = int(unlocked[-1]) + 1 if len(unlocked) else 0
    losses = int(np.sum(both[first:-1] & ~both[first + 1:])) if first < count else 0
    lock = first
    if lock >= count or case.negative:
        return Result(case, count, first, held, losses, 0, 0, 0, 0, carrier_sets=carrier_sets)

    size = order(case.mod)
    decided = decisions(case.mod, soft_i[lock:], soft_q[lock:])
    bit_errors = symbol_errors = bits = slips = false_blocks = 0
    previous = None
    for start in range(0, len(decided) - BLOCK + 1, BLOCK):
        block = decided[start:start + BLOCK]
        delay, rotation = align(size, index, block, lock + start, rotations(case.mod))
        slips += previous is not None and previous != (delay, rotation)
        previous = (delay, rotation)
        sent = (index[lock + start + delay:lock + start + delay + BLOCK] + rotation) % size
        wrong = labels(case.mod, sent) ^ labels(case.mod, block)
        bit_errors += int(sum(bin(int(v)).count("1") for v in wrong))
        block_errors = int(np.sum(sent != block))
        false_blocks += block_errors > FALSE_SER * BLOCK
        symbol_errors += block_errors
        bits += BLOCK * BITS[case.mod]

    # One alignment for the whole run, as the testbench counts
    expected = truth(case, index, soft_i, soft_q, lock)[lock:]
    observed = labels(case.mod, decided)
    strict = int(sum(bin(int(v)).count("1") for v in (expected ^ observed)[expected >= 0]))
    return Result(case, count, first, held, losses, slips, bits, bit_errors, symbol_errors,
                  strict, false_blocks, carrier_sets)


def run_case(case, cfg=symbol.LoopConfig(), gears=None):
    if gears is not None:
        symbol.CARRIER_GEARS[symbol.MOD_8PSK + 1] = gears
    samples, rate_step, per_job, index = stimulus(case)
    records = run_model(case, samples, rate_step, per_job, cfg)
    return analyse(case, index,
                   [r.soft_i for r in records], [r.soft_q for r in records],
                   [r.timing_lock for r in records], [r.carrier_lock for r in records])


# -----------------------------------------------------------------------------
# Case lists
# -----------------------------------------------------------------------------

SETTINGS = (
    ("25k",  25000.0, 0),
    ("12k5", 12500.0, 1),
    ("6k25", 6250.0,  2),
)


OFFSETS = ((200, 300), (-200, -300), (200, -300), (-200, 300))


def case_name(mod, rate_name, halfbands, esn0, ppm, carrier):
    return f"{NAMES[mod]}_{rate_name}_hb{halfbands}_{esn0:.0f}dB_{ppm:+d}ppm_{carrier:+d}Hz"


def offset_cases(mods, levels, symbols, seed, channel, sent_mod=-1):
    cases = []
    for rate_name, baud, halfbands in SETTINGS:
        for mod in mods:
            for esn0 in levels:
                for ppm, carrier in OFFSETS:
                    name = case_name(mod, rate_name, halfbands, esn0, ppm, carrier)
                    if sent_mod >= 0:
                        name = f"{NAMES[sent_mod]}_as_{name}"
                    cases.append(Case(name, mod, baud, halfbands, esn0, ppm, carrier, symbols,
                                      seed + len(cases), channel=channel + len(cases),
                                      sent_mod=sent_mod))
    return cases


def lock_cases(symbols=800, seed=100, mods=(symbol.MOD_QPSK, symbol.MOD_8PSK),
               levels=(10.0, 16.0)):
    """The loop table of the requirements, every rate column and offset sign."""
    cases = offset_cases(mods, levels, symbols, seed, 0)

    # Input 18 dB above the AGC output level, so that the AGC starts far from it
    for mod in mods:
        if 16.0 in levels:
            name = case_name(mod, "25k", 0, 16.0, 200, 300) + "_high"
            cases.append(Case(name, mod, 25000.0, 0, 16.0, 200, 300, symbols,
                              seed + len(cases), channel=len(cases), level=LEVEL * 8))
    return cases


def other_cases(symbols=800, seed=300, mods=(symbol.MOD_BPSK, symbol.MOD_PI4QPSK,
                                             symbol.MOD_DQPSK)):
    return offset_cases(mods, (10.0,), symbols, seed, 100)


def noise_cases(symbols=QUIET_SPAN, seed=700):
    cases = []
    for rate_name, baud, halfbands in SETTINGS:
        for mod in NAMES:
            name = f"noise_as_{NAMES[mod]}_{rate_name}_hb{halfbands}"
            cases.append(Case(name, mod, baud, halfbands, 0.0, 0, 0, symbols, seed + len(cases),
                              channel=400 + len(cases), noise_only=True))
    return cases


def wrong_mod_cases(symbols=QUIET_SPAN, seed=800):
    return (offset_cases((symbol.MOD_QPSK,), (10.0, 16.0), symbols, seed, 500,
                         sent_mod=symbol.MOD_8PSK)
            + offset_cases((symbol.MOD_8PSK,), (10.0, 16.0), symbols, seed + 100, 600,
                           sent_mod=symbol.MOD_QPSK))


def long_cases(symbols=LONG_SPAN, seed=100):
    """The 8PSK 10 dB cases of the lock table, with their seeds, over more symbols."""
    return [case for case in lock_cases(symbols, seed)
            if case.mod == symbol.MOD_8PSK and case.esn0_db == 10.0]


def sweep_cases(carrier_hz, symbols=SWEEP_SPAN, seed=900):
    """8PSK at 10 dB in every rate column and offset sign at one carrier offset."""
    cases = []
    for rate_name, baud, halfbands in SETTINGS:
        for ppm, sign in OFFSETS:
            carrier = carrier_hz if sign > 0 else -carrier_hz
            name = case_name(symbol.MOD_8PSK, rate_name, halfbands, 10.0, ppm, carrier)
            cases.append(Case(name, symbol.MOD_8PSK, baud, halfbands, 10.0, ppm, carrier,
                              symbols, seed + carrier_hz + len(cases), channel=800 + len(cases)))
    return cases


def phase_cases(mod, esn0, seed, channel, symbols=PHASE_SPAN, seeds=PHASE_SEEDS,
                setting=SETTINGS[0]):
    """One rate column, the first sample at each of 16 timing phases of a symbol.

    Every phase runs with every sign pair of the rate and carrier offsets and
    with several noise seeds, a seed of its own for each case.
    """
    rate_name, baud, halfbands = setting
    cases = []
    for phase in range(PHASES):
        for repeat in range(seeds):
            for ppm, carrier in OFFSETS:
                name = (case_name(mod, rate_name, halfbands, esn0, ppm, carrier)
                        + f"_t{phase:02d}_{repeat}")
                cases.append(Case(name, mod, baud, halfbands, esn0, ppm, carrier, symbols,
                                  seed + len(cases), channel=channel + len(cases),
                                  start=phase / PHASES))
    return cases


def relock_cases(event, symbols=RELOCK_SPAN, seed=1500):
    """QPSK at 10 dB and 8PSK at 16 dB, locked, then a carrier step or a fade."""
    cases = []
    for mod, esn0 in ((symbol.MOD_QPSK, 10.0), (symbol.MOD_8PSK, 16.0)):
        for rate_name, baud, halfbands in (SETTINGS[0], SETTINGS[2]):
            ppm, carrier = OFFSETS[len(cases)]
            name = case_name(mod, rate_name, halfbands, esn0, ppm, carrier) + f"_{event}"
            cases.append(Case(name, mod, baud, halfbands, esn0, ppm, carrier, symbols,
                              seed + len(cases), channel=900 + len(cases), event=event,
                              event_at=EVENT_AT, fade=FADE_SPAN if event == "fade" else 0))
    return cases


def burst_cases(symbols=800, seed=1600):
    """QPSK bursts after 64 symbols in which only noise 30 dB below the burst arrives."""
    cases = []
    for repeat in range(4):
        for rate_name, baud, halfbands in (SETTINGS[0], SETTINGS[2]):
            ppm, carrier = OFFSETS[repeat]
            name = case_name(symbol.MOD_QPSK, rate_name, halfbands, 30.0, ppm, carrier)
            cases.append(Case(f"{name}_burst_{repeat}", symbol.MOD_QPSK, baud, halfbands, 30.0,
                              ppm, carrier, symbols, seed + len(cases), channel=950 + len(cases),
                              event="fade", event_at=0, fade=SILENCE))
    return cases


def relock_time(case, timing_lock, carrier_lock):
    """Records from the end of the event to the start of the final run of both flags.

    None when the flags were not both set before the event or are not both
    set at the end of the run.
    """
    both = np.asarray(timing_lock, bool) & np.asarray(carrier_lock, bool)
    end = case.event_at + case.fade
    if not both[:case.event_at].any() or not both[-1]:
        return None
    unlocked = np.nonzero(~both)[0]
    held = int(unlocked[-1]) + 1 if len(unlocked) else 0
    return max(0, held - end)


def run_relock(case, cfg=symbol.LoopConfig()):
    samples, rate_step, per_job, _ = stimulus(case)
    records = run_model(case, samples, rate_step, per_job, cfg)
    timing = [r.timing_lock for r in records]
    carrier = [r.carrier_lock for r in records]
    cleared = [n for n in range(case.event_at, len(records)) if not carrier[n]]
    return case, relock_time(case, timing, carrier), cleared[0] if cleared else None


def folded_gears():
    """8PSK gears with the folded detector in place of the cross product.

    The folded detector's mean slope at 10 dB is about 2^-5 of the cross
    product's (see detector_stats), so its shift offsets are 5 lower.
    """
    rows = []
    for row in symbol.CARRIER_GEARS[3]:
        if row[3] == symbol.FLL_CROSS:
            row = row[:3] + (symbol.FLL_FOLDED, row[4] - 5) + row[5:]
        rows.append(row)
    return tuple(rows)


def detector_trace(case):
    """Both frequency detectors of every record with the carrier loop held at 0."""
    cfg = symbol.LoopConfig(pll_kp_shift=24, pll_ki_shift=24, fll_shift=0)
    samples, rate_step, per_job, _ = stimulus(case)
    state = symbol.SymbolState()
    for start in range(0, len(samples), per_job):
        symbol.symbol_job(state, samples[start:start + per_job], case.channel, rate_step,
                          False, start == 0, cfg, mod=case.mod)
        if start == 0:
            state.trace = []
    return np.array(state.trace[200:], dtype=float)


def detector_stats(pool):
    """Slope and noise of both detectors for 8PSK at 10 dB, 25 kbaud."""
    cases = [Case(f"8PSK_25k_10dB_{hz:+d}Hz_{k}", symbol.MOD_8PSK, 25000.0, 0, 10.0, 0, hz,
                  STATS_SPAN, 1200 + 10 * k + hz % 7) for hz in (-STATS_HZ, 0, STATS_HZ)
             for k in range(2)]
    traces = list(pool.map(detector_trace, cases))
    advance = STATS_HZ / 25000.0 * symbol.ANGLE_MODULO
    lines = [f"{'detector':<14} {'slope':>7} {'noise':>7} {'deg/sym RMS':>12} "
             f"{'symbols for 1 deg':>18} {'for 0.5 deg':>12}"]
    for column, name in ((0, "folded"), (1, "cross product")):
        up = np.concatenate([t[:, column] for t, c in zip(traces, cases) if c.carrier_hz > 0])
        down = np.concatenate([t[:, column] for t, c in zip(traces, cases) if c.carrier_hz < 0])
        still = np.concatenate([t[:, column] for t, c in zip(traces, cases) if c.carrier_hz == 0])
        slope = (up.mean() - down.mean()) / (2 * advance)
        noise = still.std()
        spread = noise / slope * 360.0 / symbol.ANGLE_MODULO
        lines.append(f"{name:<14} {slope:>7.3f} {noise:>7.0f} {spread:>12.1f} "
                     f"{spread ** 2:>18.0f} {(2 * spread) ** 2:>12.0f}")
    return lines


BER_SETTINGS = (
    ("25k",  25000.0, 0),
    ("12k5", 12500.0, 0),
    ("12k5", 12500.0, 1),
    ("6k25", 6250.0,  2),
)


def ber_cases(esn0_list=(8.8, 9.8, 10.8, 11.8), symbols=20000, repeats=4, seed=500,
              channel=200):
    cases = []
    for esn0 in esn0_list:
        for repeat in range(repeats):
            rate_name, baud, halfbands = BER_SETTINGS[repeat % len(BER_SETTINGS)]
            ppm, carrier = OFFSETS[(repeat + len(cases) // repeats) % len(OFFSETS)]
            name = f"QPSK_{rate_name}_hb{halfbands}_{esn0:.1f}dB_{ppm:+d}ppm_{carrier:+d}Hz"
            if repeats > len(BER_SETTINGS):
                name += f"_{repeat // len(BER_SETTINGS)}"
            cases.append(Case(name, symbol.MOD_QPSK, baud, halfbands, esn0, ppm, carrier,
                              symbols, seed + len(cases), channel=channel + len(cases)))
    return cases


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def lock_table(results):
    lines = [f"{'case':<44} {'lock':>5} {'held':>5} {'drops':>5} {'slips':>5} {'false':>5} "
             f"{'SER':>9} {'theory':>9}  result"]
    for result in results:
        case = result.case
        locked = result.first_lock < result.records
        lines.append(f"{case.name:<44} {result.first_lock if locked else 'none':>5} "
                     f"{result.held if locked else 'none':>5} {result.losses:>5} "
                     f"{result.slips:>5} {result.false_blocks:>5} {result.ser:>9.2e} "
                     f"{float(theory_ser(case.mod, case.esn0_db)):>9.2e}  "
                     f"{'miss' if result.missed else 'pass'}")
    return lines


def quiet_table(results):
    lines = [f"{'case':<44} {'records':>7} {'carrier lock records':>20}  result"]
    for result in results:
        lines.append(f"{result.case.name:<44} {result.records:>7} {result.carrier_sets:>20}  "
                     f"{'miss' if result.missed else 'pass'}")
    return lines


def ber_table(results):
    lines = [f"{'Es/N0':>6} {'Eb/N0':>6} {'bits':>9} {'errors':>7} {'BER':>9} {'theory':>9} "
             f"{'lock max':>8} {'slips':>5} {'strict':>9}"]
    curve = []
    for esn0 in sorted({r.case.esn0_db for r in results}):
        group = [r for r in results if r.case.esn0_db == esn0]
        bits = sum(r.bits for r in group)
        errors = sum(r.bit_errors for r in group)
        ebn0 = esn0 - 10 * np.log10(2)
        ber = errors / bits if bits else float("nan")
        curve.append((ebn0, ber))
        lines.append(f"{esn0:>6.1f} {ebn0:>6.2f} {bits:>9} {errors:>7} {ber:>9.2e} "
                     f"{float(qpsk_ber(ebn0)):>9.2e} {max(r.first_lock for r in group):>8} "
                     f"{sum(r.slips for r in group):>5} "
                     f"{sum(r.strict_errors for r in group) / max(1, bits):>9.2e}")

    # Eb/N0 at 1e-3 from the measured curve, linear in log10(BER)
    ideal = qpsk_ebn0_at(BER_TARGET)
    needed = float("nan")
    for (x0, b0), (x1, b1) in zip(curve, curve[1:]):
        if b0 >= BER_TARGET >= b1 > 0:
            needed = x0 + (x1 - x0) * (np.log10(b0 / BER_TARGET) / np.log10(b0 / b1))
    loss = needed - ideal
    verdict = "pass" if loss <= LOSS_TARGET else "FAIL"
    lines.append(f"Eb/N0 at BER 1e-3: theory {ideal:.2f} dB, measured {needed:.2f} dB, "
                 f"loss {loss:.2f} dB (target {LOSS_TARGET} dB) {verdict}")
    return lines, loss


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--symbols", type=int, default=800, help="symbols per lock case")
    parser.add_argument("--ber-symbols", type=int, default=20000, help="symbols per BER run")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--skip-ber", action="store_true")
    parser.add_argument("--skip-negative", action="store_true")
    parser.add_argument("--skip-long", action="store_true",
                        help="leave out the 8PSK 10 dB run over 5,000 symbols and the sweep")
    parser.add_argument("--compare-detectors", action="store_true",
                        help="8PSK 10 dB over 5,000 symbols with either FLL detector, four seeds")
    parser.add_argument("--detector-stats", action="store_true",
                        help="slope and noise of both frequency detectors at 8PSK 10 dB")
    parser.add_argument("--config", nargs="*", default=[], metavar="FIELD=VALUE",
                        help="loop settings other than the reset values")
    args = parser.parse_args()

    cfg = symbol.LoopConfig()
    for setting in args.config:
        field, value = setting.split("=")
        cfg = dataclasses.replace(cfg, **{field: int(value, 0)})
    if args.config:
        print(f"Loop settings {cfg}")

    case = partial(run_case, cfg=cfg)
    if args.compare_detectors or args.detector_stats:
        with ProcessPoolExecutor(max_workers=args.jobs) as pool:
            if args.detector_stats:
                print("Frequency detectors at 8PSK 10 dB, 25 kbaud, loop held, per record")
                print("\n".join(detector_stats(pool)))
            if args.compare_detectors:
                cases = [case for seed in range(100, 100 + 1000 * SEED_SETS, 1000)
                         for case in long_cases(seed=seed)]
                for name, gears in (("cross product", symbol.CARRIER_GEARS[3]),
                                    ("folded", folded_gears())):
                    results = list(pool.map(partial(run_case, cfg=cfg, gears=gears), cases))
                    clean = [r for r in results if r.first_lock < r.records and r.losses == 0
                             and r.slips == 0 and r.false_blocks == 0]
                    locked = [r for r in results if r.first_lock < r.records
                              and r.slips == 0 and r.false_blocks == 0]
                    print(f"\nFLL detector {name}: 8PSK 10 dB over {LONG_SPAN} symbols")
                    print("\n".join(lock_table(results)))
                    print(f"{len(locked)} of {len(results)} lock without slip or false lock, "
                          f"{len(clean)} of them without a drop")
        return 0

    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        locks = list(pool.map(case, lock_cases(args.symbols) + other_cases(args.symbols)))
        longs = []
        sweep = []
        if not args.skip_long:
            longs = list(pool.map(case, long_cases()))
            for hz in SWEEP_HZ:
                sweep.append((hz, list(pool.map(case, sweep_cases(hz)))))
        quiet = []
        if not args.skip_negative:
            quiet = list(pool.map(case, noise_cases() + wrong_mod_cases()))
        bers = []
        if not args.skip_ber:
            bers = list(pool.map(case, ber_cases(symbols=args.ber_symbols)))

    print("Symbols to lock (both flags first set), flags held after it, bit-exact model")
    print("\n".join(lock_table(locks)))
    locked = [r.first_lock for r in locks if r.first_lock < r.records]
    print(f"{sum(r.missed for r in locks)} of {len(locks)} cases missed, "
          f"latest lock {max(locked) if locked else 'none'}")
    failed = sum(r.missed for r in locks + quiet)
    if longs:
        print(f"\n8PSK at 10 dB over {LONG_SPAN} symbols")
        print("\n".join(lock_table(longs)))
        locked = [r.first_lock for r in longs if r.first_lock < r.records]
        print(f"{len(locked)} of {len(longs)} cases set both flags, latest "
              f"{max(locked) if locked else 'none'}")
    if sweep:
        print(f"\n8PSK at 10 dB, cases locking within {LOCK_TARGET} symbols per carrier offset "
              f"(12 cases of {SWEEP_SPAN} symbols each)")
        largest = None
        for hz, results in sweep:
            good = sum(not r.missed for r in results)
            first = [r.first_lock for r in results if r.first_lock < r.records]
            print(f"{hz:>4} Hz  {good:>2} of {len(results)}  earliest lock "
                  f"{min(first) if first else 'none'}")
            if good == len(results):
                largest = hz
        print(f"largest offset at which all cases lock: "
              f"{'none' if largest is None else f'{largest} Hz'}")
    if quiet:
        print(f"\nCarrier lock over {QUIET_SPAN} symbols of noise or a wrong modulation")
        print("\n".join(quiet_table(quiet)))
        print(f"{sum(r.missed for r in quiet)} of {len(quiet)} cases set carrier lock")
    loss = 0.0
    if bers:
        print("\nQPSK bit error rate after lock, bit-exact model")
        lines, loss = ber_table(bers)
        print("\n".join(lines))
    return 1 if failed or not loss <= LOSS_TARGET else 0


if __name__ == "__main__":
    sys.exit(main())
