#!/usr/bin/env python3
# =============================================================================
# tx_wordlength_study.py : word lengths of the transmitter by greedy search
# =============================================================================

import argparse
import json
import sys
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
# sub-band centre falls in one of its windows.
PURITY_CHANNELS = [
    TxEntry(channel=4, subband=200, bin_offset=41, profile=0, rate_step=rate_step(25000)),
    TxEntry(channel=5, subband=2, bin_offset=-256, profile=0, rate_step=rate_step(25000)),
    TxEntry(channel=6, subband=1, bin_offset=-255, profile=1, rate_step=rate_step(12500)),
]

# Memory bits plus multiplier bit products per LSB, full build
AREA_PER_LSB = {
    "point":     4 * 2 * 18,
    "pulse":     512 + 4 * 2 * 16,
    "mod":       2 * 16 + 4 * 18 + 12 * 15 + 2 * 128,
    "profile":   8 * 128 + 2 * 24,
    "pool":      4 * 1024 * 2 + 2 * 1024 + 12 * 15,
    "sub":       256 * 512 * 2 + 256 * 2 * 512 * 2 + 2 * 256 + 12 * 15,
    "hist":      24 * 256 * 2 + 4 * 2 * 18,
    "prototype": 3072 + 4 * 2 * 20,
    "bank":      2 * 16,
    "twiddle":   2 * (128 + 1024 + 256) // 4 + 3 * 12 * 24,
}
KNOBS = list(AREA_PER_LSB)


# -----------------------------------------------------------------------------
# Chain with moved LSBs
# -----------------------------------------------------------------------------

# Starting widths of the search, before the chosen ones replaced them in the package
STARTING = dict(WIDTHS, TX_POINT_W=16, TX_PULSE_W=18, TX_SHAPE_SHIFT=16, TX_PLACE_SHIFT=14,
                TX_POOL_W=24, TX_FFT1024_W=26, TX_SUB_W=20, TX_FFT256_W=24, TX_HIST_W=20,
                TX_PFB_COEF_W=18, TX_BANK_SHIFT=17, TX_BANK_W=24, TX_SCALE_SHIFT=12)


def params(knobs):
    """Starting values with each group's LSB moved by knobs[group] bits, MSBs kept."""
    w = dict(STARTING)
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
    w["TX_FFT256_W"] += f["sub"]
    w["TX_HIST_SHIFT"] += f["sub"] - f["hist"]
    w["TX_HIST_W"] += f["hist"]
    w["TX_PFB_COEF_W"] += f["prototype"]
    w["TX_BANK_SHIFT"] += f["hist"] + f["prototype"] - f["bank"]
    w["TX_BANK_W"] += f["bank"]
    w["TX_SCALE_SHIFT"] += f["bank"]
    return make(**w, TWIDDLE_W=TX.TWIDDLE_W + f["twiddle"])


def coefficients(knobs, p):
    """Pulse, profiles and prototype quantized at the knob widths."""
    pulse = tx_filters.quantize(tx_filters.pulse_ideal() * 2.0 ** knobs.get("pulse", 0),
                                p.TX_PULSE_W)
    profiles = tx_filters.quantize(tx_filters.rate_profiles(p), p.TX_PROFILE_COEF_W)
    prototype = tx_filters.quantize(tx_filters.prototype_ideal() * 2.0 ** knobs.get("prototype", 0),
                                    p.TX_PFB_COEF_W)
    return pulse, profiles, prototype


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

class Evaluator:
    """Worst in-band error of the accuracy channels and worst purity margin, cached."""

    def __init__(self, level=LEVEL_DBFS):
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

    def accuracy(self, knobs):
        key = tuple(knobs.get(knob, 0) for knob in KNOBS)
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

    def purity(self, knobs):
        key = tuple(knobs.get(knob, 0) for knob in KNOBS)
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

def allowed(evaluate, knobs):
    return (fits(knobs) and prototype_stopband(knobs) >= STOPBAND_DB
            and table_range(knobs) >= STOPBAND_DB
            and evaluate.accuracy(knobs) >= BUDGET_DB + MARGIN_DB
            and evaluate.purity(knobs) >= PURITY_DB + MARGIN_DB)


def sensitivity(evaluate):
    """Accuracy and purity with one knob moved and every other knob START LSBs finer."""
    table = {}
    for knob in KNOBS:
        row = {}
        for move in MOVES:
            knobs = {k: START for k in KNOBS}
            knobs[knob] = move
            row[move] = (evaluate.accuracy(knobs), evaluate.purity(knobs)) if fits(knobs) else None
        table[knob] = row
    return table


def greedy(evaluate):
    knobs = {knob: START for knob in KNOBS}
    error = evaluate.accuracy(knobs)
    steps = []
    while True:
        best = None
        for knob in KNOBS:
            trial = dict(knobs)
            trial[knob] -= 1
            if not allowed(evaluate, trial):
                continue
            result = evaluate.accuracy(trial)
            merit = AREA_PER_LSB[knob] / max(error - result, FLOOR_DB)
            if best is None or merit > best[0]:
                best = (merit, knob, trial, result)
        if best is None:
            return knobs, error, steps
        _, knob, trial, result = best
        steps.append({"knob": knob, "position": trial[knob], "accuracy": result,
                      "purity": evaluate.purity(trial), "loss": error - result})
        knobs, error = trial, result
        print(f"  {len(steps):>3} {knob:<10} {trial[knob]:+d} {result:6.1f} dB "
              f"{evaluate.purity(trial):6.1f} dB", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/model/tx_wordlength.json")
    args = parser.parse_args()

    evaluate = Evaluator()
    start = {k: START for k in KNOBS}
    print(f"start {START} LSBs finer: {evaluate.accuracy(start):.1f} dB, "
          f"purity {evaluate.purity(start):.1f} dB", flush=True)
    table = sensitivity(evaluate)
    print(f"sensitivity (accuracy dB / purity dB), moves {MOVES}")
    for knob, row in table.items():
        cells = ["     -     " if v is None else f"{v[0]:5.1f}/{v[1]:5.1f}" for v in row.values()]
        print(f"  {knob:<10} " + "  ".join(cells), flush=True)
    print("at the package widths: prototype stopband "
          f"{prototype_stopband({}):.1f} dB, table range {table_range({}):.1f} dB")

    print("greedy steps")
    knobs, error, steps = greedy(evaluate)
    chosen = vars(params(knobs))
    print(f"chosen moves {knobs}, accuracy {error:.1f} dB, purity {evaluate.purity(knobs):.1f} dB, "
          f"prototype {prototype_stopband(knobs):.1f} dB, tables {table_range(knobs):.1f} dB")
    names = list(WIDTHS) + ["TWIDDLE_W"]
    package = {**WIDTHS, "TWIDDLE_W": TX.TWIDDLE_W}
    for name in names:
        if chosen[name] != package[name]:
            print(f"  {name:<20} {package[name]:>6} -> {chosen[name]}")

    levels = {}
    for level in LEVELS:
        at_level = Evaluator(level)
        levels[level] = (at_level.accuracy({}), at_level.accuracy(knobs))
        print(f"  level {level:6.1f} dBFS: package {levels[level][0]:6.1f} dB, "
              f"chosen {levels[level][1]:6.1f} dB", flush=True)
    purity = (evaluate.purity({}), evaluate.purity(knobs))
    print(f"  purity at unity: package {purity[0]:6.1f} dB, chosen {purity[1]:6.1f} dB")

    out = Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(json.dumps({
        "moves": knobs, "accuracy_db": error, "purity_db": purity,
        "chosen": {name: chosen[name] for name in names},
        "sensitivity": {k: {str(m): v for m, v in row.items()} for k, row in table.items()},
        "steps": steps, "levels": {str(k): v for k, v in levels.items()}}, indent=2))


if __name__ == "__main__":
    main()
