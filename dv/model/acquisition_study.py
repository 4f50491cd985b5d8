#!/usr/bin/env python3
# =============================================================================
# acquisition_study.py : 8PSK acquisition candidates at Es/N0 10 dB, and the
# lock-time sweep over initial timing phases (--phase-sweep)
# =============================================================================

import argparse
import sys
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import loops  # noqa: E402
from gdc_model import symbol  # noqa: E402

WINDOW_BINS = 128
HOP         = 64
PRE_RATE    = 50e3


# -----------------------------------------------------------------------------
# Channel before the matched filter, with its spectra
# -----------------------------------------------------------------------------

def rrc_response(frequency, baud, beta=loops.ROLL_OFF):
    """Magnitude of the root-raised-cosine spectrum, 1 in the pass band."""
    f = np.abs(np.asarray(frequency, dtype=float)) / baud
    low, high = (1 - beta) / 2, (1 + beta) / 2
    edge = np.cos(np.pi / (2 * beta) * (f - low))
    return np.where(f <= low, 1.0, np.where(f >= high, 0.0, edge))


def profile(baud):
    """Profile of the channel's 128 bins, bin 64 at the centre."""
    return rrc_response((np.arange(WINDOW_BINS) - 64) * PRE_RATE / WINDOW_BINS, baud)


def edge_weights(baud):
    """Slope of the profile's squared magnitude, as the difference of the neighbours."""
    power = profile(baud) ** 2
    slope = np.zeros(WINDOW_BINS)
    slope[1:-1] = power[2:] - power[:-2]
    return slope


def stimulus(case):
    """Conditioned samples, rate step, job size, symbol indices and window spectra.

    The channel is built at 50 kHz before the matched filter, so that the
    windows of the bin selector can be taken from it. The matched filter and
    the half-band decimation are ideal.
    """
    rng = np.random.default_rng(case.seed)
    per_symbol = PRE_RATE / case.baud
    decimation = 1 << case.halfbands
    jobs = int(np.ceil(case.symbols * per_symbol / HOP)) + 1
    count = jobs * HOP
    span = loops.SPAN

    mod = case.signal_mod
    index = rng.integers(0, loops.order(mod), int(count / per_symbol) + 4 * span + 8)
    data = loops.transmit(mod, index)
    if case.noise_only:
        data = np.zeros_like(data)

    # Transmit pulse and white noise
    start = rng.uniform(0, 1)
    instants = np.arange(count) / per_symbol + span + start
    channel = np.zeros(count, dtype=complex)
    for offset in range(-span, span + 1):
        k = np.floor(instants).astype(int) + offset
        channel += (data[np.clip(k, 0, len(data) - 1)]
                    * loops.root_raised_cosine(instants - k) / np.sqrt(per_symbol))
    noise_level = 1.0 if case.noise_only else np.sqrt(10 ** (-case.esn0_db / 10.0))
    white = (rng.normal(size=count) + 1j * rng.normal(size=count)) / np.sqrt(2)
    channel += noise_level * white
    phase = 2 * np.pi * (case.carrier_hz / PRE_RATE * np.arange(count) + rng.uniform())
    channel *= np.exp(1j * phase)

    # Matched filter, decimation and level
    taps = loops.root_raised_cosine(np.arange(-span * per_symbol, span * per_symbol + 1)
                                    / per_symbol) / np.sqrt(per_symbol)
    filtered = np.convolve(channel, taps, mode="same")[::decimation] * case.level
    re = np.clip(np.round(filtered.real), -loops.COND_MAX - 1, loops.COND_MAX).astype(np.int64)
    im = np.clip(np.round(filtered.imag), -loops.COND_MAX - 1, loops.COND_MAX).astype(np.int64)
    samples = [(int(a), int(b)) for a, b in zip(re, im)]

    # Window of every job: 128 bins of the 128 samples that end with the job's own
    padded = np.concatenate([np.zeros(HOP, dtype=complex), channel])
    frames = np.stack([padded[j * HOP:j * HOP + WINDOW_BINS] for j in range(jobs)])
    spectra = np.fft.fftshift(np.fft.fft(frames, axis=1), axes=1) * profile(case.baud)

    sample_rate = PRE_RATE / decimation
    rate_step = int(round(loops.RATE_ONE * 2.0 * case.baud / sample_rate * (1 + case.ppm * 1e-6)))
    return samples, rate_step, HOP // decimation, index, spectra


def spectral_turns(case, spectra):
    """Frequency estimate of every job in 2^-24 turn per symbol.

    The edge sum is normalized by the window power and scaled by the gain
    found noise-free for a small offset at the case's symbol rate.
    """
    weights = edge_weights(case.baud)
    power = np.abs(spectra) ** 2
    edge = power @ weights / power.sum(axis=1)
    return edge * edge_gain(case.baud)


def edge_gain(baud, probe_hz=50.0):
    """Turns per symbol per unit of normalized edge sum, from the expected spectra."""
    frequency = (np.arange(WINDOW_BINS) - 64) * PRE_RATE / WINDOW_BINS
    weights = edge_weights(baud)
    shaped = rrc_response(frequency - probe_hz, baud) ** 2 * profile(baud) ** 2
    edge = shaped @ weights / shaped.sum()
    return probe_hz / baud * (1 << 24) / edge


# -----------------------------------------------------------------------------
# Likelihood weights
# -----------------------------------------------------------------------------

def ml_weights(baud, noise=0.1):
    """Score weights dS/df / S^2 of the expected window power S at Es/N0 10 dB."""
    frequency = (np.arange(WINDOW_BINS) - 64) * PRE_RATE / WINDOW_BINS
    shaped = profile(baud) ** 2

    def expected(shift):
        return shaped * (rrc_response(frequency - shift, baud) ** 2 + noise)

    centre = expected(0.0)
    slope = (expected(1.0) - expected(-1.0)) / 2
    used = shaped > 1e-3
    weights = np.where(used, slope / np.where(used, centre, 1.0) ** 2, 0.0)
    return weights, centre


def ml_turns(case, spectra):
    """Frequency estimate of every job by the likelihood weights, in 2^-24 turn per symbol."""
    weights, centre = ml_weights(case.baud)
    power = np.abs(spectra) ** 2
    power = power / power.sum(axis=1, keepdims=True) * centre.sum()
    frequency = (np.arange(WINDOW_BINS) - 64) * PRE_RATE / WINDOW_BINS
    probe = profile(case.baud) ** 2 * (rrc_response(frequency - 50.0, case.baud) ** 2 + 0.1)
    probe = probe / probe.sum() * centre.sum()
    gain = 50.0 / ((probe - centre) @ weights)
    return (power @ weights - centre @ weights) * gain / case.baud * (1 << 24)


# -----------------------------------------------------------------------------
# Closed loop and hypotheses on the bit-exact loop
# -----------------------------------------------------------------------------

# 8PSK gears of the study: first record, kp and ki offsets, FLL detector and
# shift offset, no settling gear, tracking offsets. The spectral estimate
# stands in for the cross product, which is what its FLL term is then
# computed from.
SPECTRAL_ROWS = {
    "S1": ((0, 1, None, symbol.FLL_CROSS, 3, None, None, 1, 2),
           (128, 2, 3, symbol.FLL_CROSS, 5, None, None, 3, 5),
           (256, 2, 3, symbol.FLL_OFF, 0, None, None, 3, 5)),
    "S2": ((0, 1, None, symbol.FLL_CROSS, 2, None, None, 1, 2),
           (96, 1, None, symbol.FLL_CROSS, 4, None, None, 1, 2),
           (192, 2, 3, symbol.FLL_CROSS, 6, None, None, 3, 5)),
    "S3": ((0, 2, 3, symbol.FLL_CROSS, 3, None, None, 3, 5),),
}
NARROW_ROW = ((0, 2, 3, symbol.FLL_OFF, 0, None, None, 3, 5),)

_spectral = [0]


def spectral_detector(q, ymid, freq, p=None):
    return symbol.rq(_spectral[0] - freq, 8, 24)


def lock_detector(shift, set_level, dwell):
    """8PSK lock detector settings of the study, applied to the model module."""
    symbol.LOCK_METRIC_SHIFT = shift
    symbol.LOCK_DWELL = dwell
    original = symbol.carrier_lock_update.__defaults__

    def update(flag, count, lmetric, threshold, order_exponent):
        if order_exponent != 3:
            return _qpsk_update(flag, count, lmetric, threshold, order_exponent)
        counts = lmetric < set_level // 2 if flag else lmetric >= set_level
        if not counts:
            return flag, 0
        if count == dwell - 1:
            return 1 - flag, 0
        return flag, count + 1
    del original
    symbol.carrier_lock_update = update


_qpsk_update = symbol.carrier_lock_update
_defaults = (symbol.LOCK_METRIC_SHIFT, symbol.LOCK_DWELL, symbol.cross_detector)


def reset_model():
    symbol.LOCK_METRIC_SHIFT, symbol.LOCK_DWELL, symbol.cross_detector = _defaults
    symbol.carrier_lock_update = _qpsk_update


def run_loop(case, samples, rate_step, per_job, estimate=None, preset=0, trace=False):
    state = symbol.SymbolState()
    records = []
    metrics = []
    cfg = symbol.LoopConfig()
    for job, start in enumerate(range(0, len(samples), per_job)):
        if estimate is not None:
            _spectral[0] = int(round(estimate[job]))
        block = symbol.symbol_job(state, samples[start:start + per_job], case.channel,
                                  rate_step, False, start == 0, cfg, mod=case.mod)
        if start == 0:
            state.freq = preset
        records += block
        metrics += [state.lmetric] * len(block)
    return records, metrics


def outcome(case, index, records):
    return loops.analyse(case, index, [r.soft_i for r in records], [r.soft_q for r in records],
                         [r.timing_lock for r in records], [r.carrier_lock for r in records])


def spectral_case(args):
    case, rows, detector, estimator = args
    reset_model()
    if detector is not None:
        lock_detector(*detector)
    samples, rate_step, per_job, index, spectra = stimulus(case)
    estimate = (ml_turns if estimator == "ml" else spectral_turns)(case, spectra)
    symbol.CARRIER_GEARS[3] = SPECTRAL_ROWS[rows]
    symbol.cross_detector = spectral_detector
    records, _ = run_loop(case, samples, rate_step, per_job, estimate)
    return outcome(case, index, records)


def hypothesis_case(args):
    """Narrow loops from H preset frequencies, the best lock metric chosen at a record."""
    case, count, spacing_deg, choose_at, detector = args
    reset_model()
    if detector is not None:
        lock_detector(*detector)
    samples, rate_step, per_job, index, _ = stimulus(case)
    symbol.CARRIER_GEARS[3] = NARROW_ROW
    step = spacing_deg / 360.0 * (1 << 24)
    runs = []
    for h in range(count):
        preset = int(round((h - (count - 1) / 2) * step))
        records, metrics = run_loop(case, samples, rate_step, per_job, preset=preset)
        runs.append((metrics[choose_at], records))
    _, records = max(runs, key=lambda run: run[0])
    records = [replace(r, carrier_lock=r.carrier_lock and n >= choose_at)
               for n, r in enumerate(records)]
    return outcome(case, index, records)


def estimate_errors(case):
    """Error of both spectral estimates of every job, in Hz."""
    _, _, _, _, spectra = stimulus(case)
    scale = case.baud / (1 << 24)
    return (spectral_turns(case, spectra) * scale - case.carrier_hz,
            ml_turns(case, spectra) * scale - case.carrier_hz)


def oracle_case(args):
    """Narrow loop started on the true frequency, the bound of any estimate."""
    case, detector = args
    reset_model()
    if detector is not None:
        lock_detector(*detector)
    samples, rate_step, per_job, index, _ = stimulus(case)
    symbol.CARRIER_GEARS[3] = ((0, 3, 5, symbol.FLL_OFF, 0, None, None, 3, 5),)
    preset = int(round(case.carrier_hz / case.baud * (1 << 24)))
    records, _ = run_loop(case, samples, rate_step, per_job, preset=preset)
    return outcome(case, index, records)


def timing_case(case):
    """First record with the timing lock flag, the carrier loop on the true frequency."""
    samples, rate_step, per_job, _, _ = stimulus(case)
    reset_model()
    symbol.CARRIER_GEARS[3] = ((0, 3, 5, symbol.FLL_OFF, 0, None, None, 3, 5),)
    preset = int(round(case.carrier_hz / case.baud * (1 << 24)))
    records, _ = run_loop(case, samples, rate_step, per_job, preset=preset)
    flags = [r.timing_lock for r in records]
    return flags.index(True) if any(flags) else None


def schedule_case(args):
    case, detector = args
    reset_model()
    if detector is not None:
        lock_detector(*detector)
    samples, rate_step, per_job, index, _ = stimulus(case)
    records, _ = run_loop(case, samples, rate_step, per_job)
    return outcome(case, index, records)


# -----------------------------------------------------------------------------
# Lock time over initial timing phases
# -----------------------------------------------------------------------------

SWEEP_CONFIGS = (("8PSK 16 dB", symbol.MOD_8PSK, 16.0),
                 ("QPSK 10 dB", symbol.MOD_QPSK, 10.0),
                 ("QPSK 16 dB", symbol.MOD_QPSK, 16.0))
SWEEP_RATES   = (("25k", 25000.0, 0), ("12k5", 12500.0, 1), ("6k25", 6250.0, 2))
SWEEP_PHASES  = 16
HELD_OUT      = (1000, 32)

# A carrier flag that sets with the loop frequency further than this from the
# carrier, in 2^-16 turn per symbol (about 2 degrees per symbol), is a false set
FALSE_SET_BOUND = 364


@dataclass
class SweepRun:
    held:       int
    timing:     int
    first:      int
    drop:       int
    false_sets: list

    @property
    def missed(self):
        return (self.held is None or self.held > loops.LOCK_TARGET or self.drop is not None
                or bool(self.false_sets))


def traced_records(case, start):
    """Model records of one run and the loop frequency after each of them."""
    frequencies = []
    on_time = symbol._on_time

    def traced(state, *args, **kwargs):
        record = on_time(state, *args, **kwargs)
        frequencies.append(state.freq)
        return record

    symbol._on_time = traced
    try:
        samples, rate_step, per_job, _ = loops.stimulus(case, start=start)
        records = loops.run_model(case, samples, rate_step, per_job)
    finally:
        symbol._on_time = on_time
    return records, frequencies


def sweep_settled(args):
    """First record from which both flags stay set (None if not by the end),
    first timing lock, first record with both flags, first record after it
    without both (the drop), and the carrier flag sets off the carrier as
    (record, error in 2^-16 turn per symbol).

    The flags of a record are those of the update after the record before,
    so a set is judged on the frequency after that record.
    """
    case, start = args
    records, frequencies = traced_records(case, start)
    both = np.array([r.timing_lock and r.carrier_lock for r in records])
    timing = np.array([r.timing_lock for r in records])
    carrier = np.array([r.carrier_lock for r in records])
    unlocked = np.nonzero(~both)[0]
    held = int(unlocked[-1]) + 1 if len(unlocked) else 0
    first = int(np.argmax(both)) if both.any() else None
    drop = None
    if first is not None:
        later = unlocked[unlocked > first]
        drop = int(later[0]) if len(later) else None

    carrier_turns = case.carrier_hz / case.baud * (1 << 24)
    false_sets = []
    for n in np.nonzero(carrier[1:] & ~carrier[:-1])[0] + 1:
        error = (frequencies[n - 1] - carrier_turns) / 256
        if abs(error) > FALSE_SET_BOUND:
            false_sets.append((int(n), int(round(error))))
    return SweepRun(held if held < len(both) else None,
                    int(np.argmax(timing)) if timing.any() else None,
                    first, drop, false_sets)


def sweep_number(seed, phase, ppm, carrier, halfbands, esn0, mod):
    return (10000 + 1000 * seed + 37 * phase + 5 * (ppm > 0) + 3 * (carrier > 0)
            + 11 * halfbands + int(esn0) + 101 * mod)


def sweep_cases(seeds, first_seed, symbols):
    """Both signs of the rate and carrier offsets, SWEEP_PHASES initial timing
    phases over one symbol and several noise seeds per configuration."""
    cases = []
    for name, mod, esn0 in SWEEP_CONFIGS:
        for rate_name, baud, halfbands in SWEEP_RATES:
            for ppm, carrier in loops.OFFSETS:
                for seed in range(first_seed, first_seed + seeds):
                    for phase in range(SWEEP_PHASES):
                        number = sweep_number(seed, phase, ppm, carrier, halfbands, esn0, mod)
                        case = loops.Case(f"{name} {rate_name}", mod, baud, halfbands, esn0, ppm,
                                          carrier, symbols, number)
                        cases.append((case, phase / SWEEP_PHASES))
    return cases


def miss_reasons(run):
    reasons = [f"settled {'none' if run.held is None else run.held}",
               f"timing lock {run.timing}"]
    if run.drop is not None:
        reasons.append(f"both set at {run.first}, cleared at {run.drop}")
    for record, error in run.false_sets:
        reasons.append(f"carrier set at {record} {error:+d} off")
    return ", ".join(reasons)


def phase_sweep_lines(pool, seeds, first_seed, symbols):
    cases = sweep_cases(seeds, first_seed, symbols)
    results = list(pool.map(sweep_settled, cases, chunksize=4))
    groups = {}
    for (case, phase), run in zip(cases, results):
        groups.setdefault(case.name, []).append((run, case, phase))
    lines = [f"{'configuration':<16} {'runs':>5} {'misses':>6} {'drops':>5} {'false':>5} "
             f"{'worst':>6} {'median':>6} {'worst timing lock':>17}"]
    details = []
    total = 0
    for name, rows in groups.items():
        settled = [symbols if run.held is None else run.held for run, _, _ in rows]
        timing = [symbols if run.timing is None else run.timing for run, _, _ in rows]
        missed = [row for row in rows if row[0].missed]
        drops = sum(run.drop is not None for run, _, _ in rows)
        false = sum(bool(run.false_sets) for run, _, _ in rows)
        worst = max(settled)
        total += len(missed)
        lines.append(f"{name:<16} {len(rows):>5} {len(missed):>6} {drops:>5} {false:>5} "
                     f"{'none' if worst >= symbols else worst:>6} {int(np.median(settled)):>6} "
                     f"{max(timing):>17}")
        for run, case, phase in missed:
            details.append(f"  miss {name}: {case.ppm:+.0f} ppm {case.carrier_hz:+.0f} Hz "
                           f"phase {phase:.4f} seed {case.seed}: {miss_reasons(run)}")
    closing = f"{total} of {len(results)} runs missed"
    return lines + details + [closing]


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

NEW_DETECTOR = (6, 1536, 32)
FRAMES       = 16


def spread_lines(pool, cases):
    lines = [f"{'case':<44} {'slope/job':>9} {'slope/16':>9} {'ML/job':>7} {'ML/16':>6}  Hz RMS"]
    for case, (slope, ml) in zip(cases, pool.map(estimate_errors, cases)):
        window = np.ones(FRAMES) / FRAMES
        mean_slope = np.convolve(slope, window, mode="valid")
        mean_ml = np.convolve(ml, window, mode="valid")
        lines.append(f"{case.name:<44} {np.sqrt(np.mean(slope ** 2)):>9.0f} "
                     f"{np.sqrt(np.mean(mean_slope ** 2)):>9.0f} {np.sqrt(np.mean(ml ** 2)):>7.0f} "
                     f"{np.sqrt(np.mean(mean_ml ** 2)):>6.0f}")
    return lines


def closed_loop_lines(pool, cases, hypotheses):
    runs = [("cross-product schedule", schedule_case, lambda c, d: (c, d))]
    for rows in ("S1", "S3"):
        for estimator in ("slope", "ml"):
            runs.append((f"spectral {estimator} {rows}", spectral_case,
                         lambda c, d, r=rows, e=estimator: (c, r, d, e)))
    if hypotheses:
        runs.append(("15 hypotheses, 2.5 deg, at 192", hypothesis_case,
                     lambda c, d: (c, 15, 2.5, 192, d)))
    runs.append(("true frequency, narrow gear", oracle_case, lambda c, d: (c, d)))
    lines = [f"{'candidate':<32} {'detector':<9} {'pass':>4}  lock per case"]
    for name, function, arguments in runs:
        for label, detector in (("present", None), ("new", NEW_DETECTOR)):
            results = list(pool.map(function, [arguments(c, detector) for c in cases]))
            locks = " ".join(f"{r.first_lock:>4}" if r.first_lock < r.records else "   -"
                             for r in results)
            lines.append(f"{name:<32} {label:<9} {sum(not r.missed for r in results):>4}  {locks}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--symbols", type=int, default=400)
    parser.add_argument("--skip-hypotheses", action="store_true",
                        help="leave out the hypothesis search, the longest run")
    parser.add_argument("--phase-sweep", action="store_true",
                        help="only the lock-time sweep of 8PSK 16 dB and QPSK 10 and 16 dB at "
                             "25, 12.5 and 6.25 kbaud over initial timing phases, seeds and "
                             "offset signs")
    parser.add_argument("--seeds", type=int, default=8, help="noise seeds per sweep point")
    parser.add_argument("--first-seed", type=int, default=0)
    parser.add_argument("--held-out", action="store_true",
                        help=f"the phase sweep over {HELD_OUT[1]} noise seeds from {HELD_OUT[0]}, "
                             "which no loop setting was tuned on, in place of --seeds and "
                             "--first-seed")
    args = parser.parse_args()

    if args.phase_sweep or args.held_out:
        symbols = max(args.symbols, 600)
        first_seed, seeds = HELD_OUT if args.held_out else (args.first_seed, args.seeds)
        with ProcessPoolExecutor(max_workers=args.jobs) as pool:
            print(f"Records until both flags stay set, {SWEEP_PHASES} initial timing phases, "
                  f"{seeds} seeds from {first_seed}, +/-200 ppm and +/-300 Hz, "
                  f"{symbols} symbols; a miss settles after record {loops.LOCK_TARGET}, "
                  f"clears a flag after both were set or sets carrier lock more than "
                  f"{FALSE_SET_BOUND} x 2^-16 turn per symbol off the carrier")
            print("\n".join(phase_sweep_lines(pool, seeds, first_seed, symbols)))
        return 0
    cases = loops.long_cases(symbols=args.symbols)

    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        print("Spectral frequency estimate of 8PSK at 10 dB, error per job and over 16 jobs")
        print("\n".join(spread_lines(pool, loops.long_cases(symbols=1200))))
        print(f"\nCases of 8PSK at 10 dB locked within {loops.LOCK_TARGET} symbols, "
              f"no drop, slip or false lock ({args.symbols} symbols)")
        print("\n".join(closed_loop_lines(pool, cases, not args.skip_hypotheses)))
        timing = " ".join(f"{t:>4}" if t is not None else "   -" for t in pool.map(timing_case, cases))
        print(f"{'first timing lock':<42} {'':>4}  {timing}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
