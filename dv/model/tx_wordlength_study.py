#!/usr/bin/env python3
# =============================================================================
# tx_wordlength_study.py : word lengths of the transmitter by greedy search
# =============================================================================

import argparse
import json
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from gdc_model import tx_filters, tx_top, tx_twin  # noqa: E402
from gdc_model.tx_modulator import Block  # noqa: E402
from gdc_model.tx_params import TX, WIDTHS, TxEntry, make, rate_step  # noqa: E402

BUDGET_DB     = 55.0
MARGIN_DB     = 3.0
PURITY_DB     = 75.0
STOPBAND_DB   = 80.0
LEVEL_DBFS    = -50.0
UNITY_DBFS    = -25.0
START         = 4
FLOOR_DB      = 0.05
FRAMES        = 3
PURITY_FRAMES = 5
MOVES         = (1, 0, -1, -2, -3)
LEVELS        = (-50.0, -40.0, -30.0, -20.0, -10.0, -6.0)

# Channels of the accuracy measurement, each alone
CHANNELS = [
    TxEntry(channel=1, subband=3, bin_offset=-37, fine_freq=300, profile=0,
            rate_step=rate_step(25000)),
    TxEntry(channel=2, subband=77, bin_offset=-255, fine_freq=0xFF00, profile=1,
            rate_step=rate_step(12500)),
    TxEntry(channel=3, subband=130, bin_offset=255, fine_freq=0xFE00, profile=2,
            rate_step=rate_step(6250)),
]

# Channels of the purity check, alone at unity gain and scale. The second sits at
# the edge of an even sub-band, so the offset of the 1,024-point instance at the
# sub-band centre falls in one of its windows. Sub-bands 128 and 192 sit at a
# carrier of fs/2 and -fs/4, where every branch of the 256-point instance takes
# the same rounding error.
PURITY_CHANNELS = [
    TxEntry(channel=4, subband=200, bin_offset=41, profile=0, rate_step=rate_step(25000)),
    TxEntry(channel=5, subband=2, bin_offset=-256, profile=0, rate_step=rate_step(25000)),
    TxEntry(channel=6, subband=1, bin_offset=-255, profile=1, rate_step=rate_step(12500)),
    TxEntry(channel=7, subband=128, bin_offset=0, profile=0, rate_step=rate_step(25000)),
    TxEntry(channel=8, subband=192, bin_offset=255, profile=0, rate_step=rate_step(25000)),
]

# Memory bits plus multiplier bit products per LSB, full build. The sub-band
# buffer and the history are counted apart, in whole macro columns, and the
# 256-point instance follows the history LSB.
AREA_PER_LSB = {
    "point":     4 * 2 * 18,
    "pulse":     512 + 4 * 2 * 16,
    "mod":       2 * 16 + 4 * 18 + 12 * 15 + 2 * 128,
    "profile":   8 * 128 + 2 * 24,
    "pool":      4 * 1024 * 2 + 2 * 1024 + 12 * 15,
    "sub":       0,
    "hist":      4 * 2 * 18 + 2 * 256 + 12 * 15,
    "prototype": 3072 + 4 * 2 * 20,
    "bank":      2 * 16,
    "twiddle":   2 * (128 + 1024 + 256) // 4 + 3 * 12 * 24,
}
KNOBS = list(AREA_PER_LSB)

# Sub-band tails and completed half-blocks, one complex sample per word
BUFFER_WORDS = 256 * 512 * 3
MACRO_DEPTH  = 2048
MACRO_WIDTH  = 39

# History of 26 slots of 32 rows in each of 8 banks, 128 x 64 macros
HISTORY_BANKS        = 8
HISTORY_BANK_WORDS   = 26 * 32
HISTORY_MACRO_DEPTH  = 128
HISTORY_MACRO_WIDTH  = 64


# -----------------------------------------------------------------------------
# Chain with moved LSBs
# -----------------------------------------------------------------------------

# Starting widths of the search, before the chosen ones replaced them in the package
STARTING = dict(WIDTHS, TX_POINT_W=16, TX_PULSE_W=18, TX_SHAPE_SHIFT=16, TX_PLACE_SHIFT=14,
                TX_POOL_W=24, TX_FFT1024_W=26, TX_SUB_W=20, TX_SUB_SHIFT=0, TX_FFT256_W=24,
                TX_HIST_W=20, TX_HIST_SHIFT=0,
                TX_PFB_COEF_W=18, TX_BANK_SHIFT=17, TX_BANK_W=24, TX_SCALE_SHIFT=12)


# Positions chosen by the search with both instances rounding half up. The
# rerun starts there and moves only the knobs of the sub-band path, because
# every other knob saves at most 10,420 units per LSB against 15,335,424 for
# the second macro column of the sub-band buffer.
PREVIOUS = dict(point=-3, pulse=-2, mod=0, profile=0, pool=2, sub=2, hist=2, prototype=-4,
                bank=3, twiddle=0)
MOVED    = ("sub", "hist")


def package_knobs():
    """Knob positions of the package widths against the starting widths."""
    names = {"point": "TX_POINT_W", "pulse": "TX_PULSE_W", "mod": "TX_MOD_W",
             "profile": "TX_PROFILE_COEF_W", "pool": "TX_POOL_W", "sub": "TX_SUB_W",
             "hist": "TX_HIST_W", "prototype": "TX_PFB_COEF_W", "bank": "TX_BANK_W"}
    knobs = {knob: WIDTHS[name] - STARTING[name] for knob, name in names.items()}
    knobs["twiddle"] = 0
    return knobs


# Arithmetic that the package replaced, for comparison at the package widths.
# early_256 halves in the first stages of the 256-point instance in place of
# the last.
VARIANTS = {
    "half_up":   {"TX_FFT_EVEN": 0},
    "early_256": {},
}
FFT256_STAGES = 8


def key_of(knobs):
    return tuple(knobs.get(knob, 0) for knob in KNOBS) + (knobs.get("variant", ""),)


def params(knobs):
    """Starting values with each group's LSB moved by knobs[group] bits, MSBs kept."""
    w = dict(STARTING, **VARIANTS.get(knobs.get("variant", ""), {}))
    f = {knob: knobs.get(knob, 0) for knob in KNOBS}
    w["TX_POINT_W"] += f["point"]
    w["TX_SHAPE_SHIFT"] += f["point"] + f["pulse"] - f["mod"]
    w["TX_PULSE_W"] += f["pulse"]
    w["TX_MOD_W"] += f["mod"]
    w["TX_FFT128_W"] += f["mod"]
    w["TX_CHAN_BIN_W"] += f["mod"]
    w["TX_PROFILE_COEF_W"] += f["profile"]
    w["TX_PLACE_SHIFT"] += f["mod"] + f["profile"] - f["pool"]
    w["TX_POOL_W"] += f["pool"]
    w["TX_FFT1024_W"] += f["pool"]
    w["TX_SUB_SHIFT"] += f["pool"] - f["sub"]
    w["TX_SUB_W"] += f["sub"]
    halves, out_shift = fft256_halves(f["sub"], f["hist"])
    if knobs.get("variant") == "early_256":
        w["TX_FFT256_SHIFTS"] = (1 << halves) - 1
    else:
        w["TX_FFT256_SHIFTS"] = ((1 << halves) - 1) << (FFT256_STAGES - halves)
    w["TX_FFT256_W"] = STARTING["TX_SUB_W"] + f["sub"] + FFT256_STAGES - halves
    w["TX_HIST_SHIFT"] = out_shift
    w["TX_HIST_W"] += f["hist"]
    w["TX_PFB_COEF_W"] += f["prototype"]
    w["TX_BANK_SHIFT"] += f["hist"] + f["prototype"] - f["bank"]
    w["TX_BANK_W"] += f["bank"]
    w["TX_SCALE_SHIFT"] += f["bank"]
    return make(**w, TWIDDLE_W=TX.TWIDDLE_W + f["twiddle"])


def fft256_halves(sub, hist):
    """Halving stages of the 256-point instance and the shift of its output.

    The starting widths halve in the last four stages. Each LSB that the
    history gains on the sub-band word drops the first of these halvings and
    widens the engine by one bit. Beyond the eight stages, the output shift
    takes the rest, and a negative shift scales up, which only the study does.
    """
    halves = 4 + sub - hist
    stages = min(max(halves, 0), FFT256_STAGES)
    return stages, halves - stages


def coefficients(knobs, p):
    """Pulse, profiles and prototype quantized at the knob widths, each scaled to its width."""
    pulse = tx_filters.quantize(tx_filters.pulse_ideal(p=p), p.TX_PULSE_W)
    profiles = tx_filters.quantize(tx_filters.rate_profiles(p), p.TX_PROFILE_COEF_W)
    prototype = tx_filters.quantize(tx_filters.prototype_ideal(p=p), p.TX_PFB_COEF_W)
    return pulse, profiles, prototype


def buffer_macros(knobs):
    """Macros of the sub-band buffer, whole columns of 2 TX_SUB_W bits."""
    columns = -(-2 * params(knobs).TX_SUB_W // MACRO_WIDTH)
    return BUFFER_WORDS // MACRO_DEPTH * columns


def history_macros(knobs):
    """Macros of the synthesis history, whole columns of 2 TX_HIST_W bits."""
    columns = -(-2 * params(knobs).TX_HIST_W // HISTORY_MACRO_WIDTH)
    per_bank = -(-HISTORY_BANK_WORDS // HISTORY_MACRO_DEPTH)
    return HISTORY_BANKS * per_bank * columns


def area(knobs):
    """Area proxy relative to the starting widths, with the macro bits of both memories."""
    linear = sum(AREA_PER_LSB[knob] * knobs.get(knob, 0) for knob in KNOBS)
    return (linear + buffer_macros(knobs) * MACRO_DEPTH * MACRO_WIDTH
            + history_macros(knobs) * HISTORY_MACRO_DEPTH * HISTORY_MACRO_WIDTH)


def moves(knobs, moved=KNOBS):
    """One LSB of every moved knob, and the sub knob down to its next macro step."""
    for knob in moved:
        trial = dict(knobs)
        trial[knob] -= 1
        yield knob, trial
    if "sub" not in moved:
        return
    trial = dict(knobs)
    while fits(trial) and buffer_macros(trial) == buffer_macros(knobs):
        trial["sub"] -= 1
    if trial["sub"] < knobs["sub"] - 1 and fits(trial):
        yield "sub", trial


def fits(knobs):
    """A move is allowed while every width keeps at least 8 bits."""
    p = params(knobs)
    return all(getattr(p, name) >= 8 for name in WIDTHS if name.endswith("_W")) \
        and p.TWIDDLE_W >= 8


def prototype_stopband(knobs):
    """Largest prototype response beyond 287.5 kHz, dB below DC."""
    p = params(knobs)
    coef = coefficients(knobs, p)[2].astype(float)
    response = np.abs(np.fft.rfft(coef, 1 << 20))
    freq = np.fft.rfftfreq(1 << 20, 1.0 / tx_twin.OUTPUT_RATE)
    return -20 * np.log10(response[freq >= 287.5e3].max() / response[0])


def table_range(knobs):
    """Smallest level the pulse and profile tables can hold, dB below their unity.

    Both tables are loaded by the user, so they must be able to hold a
    stopband as deep as the prototype's limit, whatever the test designs need.
    """
    p = params(knobs)
    return 20 * np.log10(float(1 << (min(p.TX_PULSE_W, p.TX_PROFILE_COEF_W) - 2)))


def level_gain(entry, level):
    """Gain and OUT_SCALE that put a channel at a level, from its twin output at unity."""
    pfb_frames = FRAMES * TX.TX_FRAME_PFB_FRAMES
    steady = slice((FRAMES - 1) * TX.TX_FRAME_PFB_FRAMES * TX.TX_PFB_FRAME, None)
    blocks = random_blocks(entry.channel)
    probe = tx_twin.simulate_twin([entry], tx_filters.rate_profiles(), tx_filters.pulse_ideal(),
                                  tx_filters.prototype_ideal(), blocks, pfb_frames)
    y = (probe.re + 1j * probe.im)[steady]
    unity = 10 * np.log10(np.mean(np.abs(y) ** 2) / 32767.0 ** 2)
    gain = (1 << 14) * 10 ** ((level - unity) / 20)
    scale = 1 << 12
    while gain >= (1 << 16) - 1:
        gain /= 2
        scale *= 2
    return int(round(gain)), scale


def random_blocks(channel, count=128):
    rng = np.random.default_rng(channel)
    return {channel: {q: Block(tuple(int(v) for v in rng.integers(0, 4, 16)))
                      for q in range(count)}}


# -----------------------------------------------------------------------------
# Error against the twin
# -----------------------------------------------------------------------------

_worker = None


def _start_worker(level):
    global _worker
    _worker = Evaluator(level)


def _accuracy(knobs):
    return _worker.accuracy(knobs)


def _purity(knobs):
    return _worker.purity(knobs)


def _level_errors(level, sets):
    at_level = Evaluator(level)
    return tuple(at_level.accuracy(knobs) for knobs in sets)


class Evaluator:
    """Worst in-band error of the accuracy channels and worst purity margin, cached."""

    def __init__(self, level=LEVEL_DBFS, jobs=1):
        self.level = level
        self.pool = None
        if jobs > 1:
            self.pool = ProcessPoolExecutor(jobs, initializer=_start_worker, initargs=(level,))
        self.cases = []
        pfb_frames = FRAMES * TX.TX_FRAME_PFB_FRAMES
        steady = slice((FRAMES - 1) * TX.TX_FRAME_PFB_FRAMES * TX.TX_PFB_FRAME, None)
        for entry in CHANNELS:
            gain, scale = level_gain(entry, level)
            entry = TxEntry(**{**entry.__dict__, "gain": gain})
            blocks = random_blocks(entry.channel)
            twin = tx_twin.simulate_twin([entry], tx_filters.rate_profiles(),
                                         tx_filters.pulse_ideal(), tx_filters.prototype_ideal(),
                                         blocks, pfb_frames, scale=scale)
            self.cases.append((entry, scale, blocks, (twin.re + 1j * twin.im)[steady], steady))
        self.accuracy_cache = {}
        self.purity_cache = {}

    def prefetch(self, trials, purity=False):
        """Fill the cache for several knob sets at once, on the worker processes."""
        if self.pool is None:
            return
        cache = self.purity_cache if purity else self.accuracy_cache
        function = _purity if purity else _accuracy
        todo = {}
        for knobs in trials:
            todo.setdefault(key_of(knobs), knobs)
        todo = {key: knobs for key, knobs in todo.items() if key not in cache}
        for key, value in zip(todo, self.pool.map(function, todo.values())):
            cache[key] = value

    def accuracy(self, knobs):
        key = key_of(knobs)
        if key not in self.accuracy_cache:
            p = params(knobs)
            pulse, profiles, prototype = coefficients(knobs, p)
            worst = np.inf
            for entry, scale, blocks, reference, steady in self.cases:
                out = tx_top.simulate([entry], profiles, pulse, prototype, blocks,
                                      FRAMES * TX.TX_FRAME_PFB_FRAMES, scale=scale, p=p)
                ours = (out.re + 1j * out.im)[steady]
                edge = tx_twin.pulse_edge(entry.rate_step)
                worst = min(worst, tx_twin.band_error_db(
                    ours, reference, tx_twin.channel_frequency(entry), edge))
            self.accuracy_cache[key] = worst
        return self.accuracy_cache[key]

    def purity_each(self, knobs):
        """Purity margin and worst window offset of every purity channel."""
        p = params(knobs)
        pulse, profiles, prototype = coefficients(knobs, p)
        result = []
        for entry in PURITY_CHANNELS:
            margin, where, _, _ = tx_twin.purity_case(entry, profiles, pulse, prototype,
                                                      frames=PURITY_FRAMES, seed=entry.channel,
                                                      p=p)
            result.append((entry.subband, entry.bin_offset, margin, where))
        return result

    def purity(self, knobs):
        key = key_of(knobs)
        if key not in self.purity_cache:
            p = params(knobs)
            pulse, profiles, prototype = coefficients(knobs, p)
            worst = np.inf
            for entry in PURITY_CHANNELS:
                margin, _, _, _ = tx_twin.purity_case(entry, profiles, pulse, prototype,
                                                      frames=PURITY_FRAMES, seed=entry.channel,
                                                      p=p)
                worst = min(worst, margin)
            self.purity_cache[key] = worst
        return self.purity_cache[key]


# -----------------------------------------------------------------------------
# Search
# -----------------------------------------------------------------------------

def limits_met(knobs):
    return (fits(knobs) and prototype_stopband(knobs) >= STOPBAND_DB
            and table_range(knobs) >= STOPBAND_DB)


def allowed(evaluate, knobs):
    return (limits_met(knobs)
            and evaluate.accuracy(knobs) >= BUDGET_DB + MARGIN_DB
            and evaluate.purity(knobs) >= PURITY_DB + MARGIN_DB)


def sensitivity(evaluate, rows=KNOBS):
    """Accuracy and purity with one knob moved and every other knob START LSBs finer."""
    table = {}
    trials = []
    for knob in rows:
        for move in MOVES:
            knobs = {k: START for k in KNOBS}
            knobs[knob] = move
            if fits(knobs):
                trials.append(knobs)
    evaluate.prefetch(trials)
    evaluate.prefetch(trials, purity=True)
    for knob in rows:
        row = {}
        for move in MOVES:
            knobs = {k: START for k in KNOBS}
            knobs[knob] = move
            row[move] = (evaluate.accuracy(knobs), evaluate.purity(knobs)) if fits(knobs) else None
        table[knob] = row
    return table


def greedy(evaluate, knobs, moved):
    """Remove LSBs of the moved knobs from the given positions, best merit first."""
    knobs = dict(knobs)
    error = evaluate.accuracy(knobs)
    steps = []
    while True:
        best = None
        trials = [trial for _, trial in moves(knobs, moved) if limits_met(trial)]
        evaluate.prefetch(trials)
        evaluate.prefetch([trial for trial in trials
                           if evaluate.accuracy(trial) >= BUDGET_DB + MARGIN_DB], purity=True)
        for knob, trial in moves(knobs, moved):
            if not allowed(evaluate, trial):
                continue
            result = evaluate.accuracy(trial)
            saved = area(knobs) - area(trial)
            if saved <= 0:
                continue
            merit = saved / max(error - result, FLOOR_DB)
            if best is None or merit > best[0]:
                best = (merit, knob, trial, result, saved)
        if best is None:
            return knobs, error, steps
        _, knob, trial, result, saved = best
        steps.append({"knob": knob, "position": trial[knob], "accuracy": result,
                      "purity": evaluate.purity(trial), "saved": saved, "loss": error - result})
        knobs, error = trial, result
        print(f"  {len(steps):>3} {knob:<10} {trial[knob]:+d} {result:6.1f} dB "
              f"{evaluate.purity(trial):6.1f} dB {saved:>9,}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/model/tx_wordlength.json")
    parser.add_argument("--jobs", type=int, default=2, help="worker processes")
    args = parser.parse_args()

    evaluate = Evaluator(jobs=args.jobs)
    start = {k: START for k in KNOBS}
    print(f"start {START} LSBs finer: {evaluate.accuracy(start):.1f} dB, "
          f"purity {evaluate.purity(start):.1f} dB", flush=True)
    table = sensitivity(evaluate, MOVED)
    print(f"sensitivity (accuracy dB / purity dB), moves {MOVES}")
    for knob, row in table.items():
        cells = ["     -     " if v is None else f"{v[0]:5.1f}/{v[1]:5.1f}" for v in row.values()]
        print(f"  {knob:<10} " + "  ".join(cells), flush=True)
    print("at the starting widths: prototype stopband "
          f"{prototype_stopband({}):.1f} dB, table range {table_range({}):.1f} dB")

    print(f"greedy steps of {', '.join(MOVED)} from {PREVIOUS}")
    knobs, error, steps = greedy(evaluate, PREVIOUS, MOVED)
    chosen = vars(params(knobs))
    print(f"chosen moves {knobs}, accuracy {error:.1f} dB, purity {evaluate.purity(knobs):.1f} dB, "
          f"prototype {prototype_stopband(knobs):.1f} dB, tables {table_range(knobs):.1f} dB")
    package = package_knobs()
    print(f"sub-band buffer macros: starting {buffer_macros({})}, chosen {buffer_macros(knobs)}, "
          f"package {buffer_macros(package)}")
    for name, trial in (("previous", PREVIOUS), ("package", package)):
        words = 2 * params(trial).TX_SUB_W
        print(f"  {name}: {words}-bit words, {buffer_macros(trial)} macros, "
              f"{100 * words / (MACRO_WIDTH * -(-words // MACRO_WIDTH)):.0f}% of their bits used")
    print(f"history macros: chosen {history_macros(knobs)}, package {history_macros(package)}")
    names = list(WIDTHS) + ["TWIDDLE_W"]
    widths = {**WIDTHS, "TWIDDLE_W": TX.TWIDDLE_W}
    for name in names:
        if chosen[name] != widths[name]:
            print(f"  {name:<20} package {widths[name]:>6}, chosen {chosen[name]}")

    # Columns: starting, chosen and package widths
    sets = ({}, knobs, package)
    if evaluate.pool is None:
        errors = [_level_errors(level, sets) for level in LEVELS]
    else:
        errors = evaluate.pool.map(_level_errors, LEVELS, [sets] * len(LEVELS))
    levels = dict(zip(LEVELS, errors))
    for level, row in levels.items():
        print(f"  level {level:6.1f} dBFS: starting {row[0]:6.1f} dB, chosen {row[1]:6.1f} dB, "
              f"package {row[2]:6.1f} dB", flush=True)
    evaluate.prefetch(sets, purity=True)
    purity = tuple(evaluate.purity(k) for k in sets)
    print(f"  purity at unity: starting {purity[0]:6.1f} dB, chosen {purity[1]:6.1f} dB, "
          f"package {purity[2]:6.1f} dB")

    # The history at the sub-band LSB halves in the last four stages, and the
    # history of the first search in the last one
    variants = {name: dict(package, variant=name) for name in VARIANTS}
    variants["hist_at_sub"] = dict(package, hist=package["sub"])
    variants["first_hist"] = dict(package, hist=PREVIOUS["hist"])
    evaluate.prefetch(variants.values())
    evaluate.prefetch(variants.values(), purity=True)
    compared = {}
    for name, trial in variants.items():
        compared[name] = (evaluate.accuracy(trial), evaluate.purity(trial))
        print(f"  package widths, {name}: accuracy {compared[name][0]:6.1f} dB, "
              f"purity {compared[name][1]:6.1f} dB", flush=True)

    positions = {}
    for name, trial in (("package", package), ("hist_at_sub", variants["hist_at_sub"]),
                        ("first_hist", variants["first_hist"])):
        positions[name] = evaluate.purity_each(trial)
        for subband, offset, margin, where in positions[name]:
            print(f"  {name}: sub-band {subband:3d}, bin offset {offset:4d}: purity {margin:5.1f} dB, "
                  f"worst window {where / 1e3:8.1f} kHz from the channel", flush=True)

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(json.dumps({
        "moves": knobs, "package": package, "accuracy_db": error, "purity_db": purity,
        "chosen": {name: chosen[name] for name in names},
        "sensitivity": {k: {str(m): v for m, v in row.items()} for k, row in table.items()},
        "steps": steps, "levels": {str(k): v for k, v in levels.items()},
        "variants": compared, "positions": positions}, indent=2))
    if evaluate.pool is not None:
        evaluate.pool.shutdown()


if __name__ == "__main__":
    main()
