#!/usr/bin/env python3
# =============================================================================
# wordlength_study.py : per-stage sensitivity and greedy bit removal
# =============================================================================

import argparse
import json
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from gdc_model import filters, front, metrics, twin  # noqa: E402
from gdc_model.params import FULL  # noqa: E402

# Channels of the accuracy measurement, each alone with a tone at -50 dBFS
CHANNELS = [
    front.Channel(0, 3, -37, 1),
    front.Channel(1, 130, 256, 0),
    front.Channel(2, 77, -255, 5),
    front.Channel(3, 200, 0, 3),
]
LEVEL = -50.0
FRAMES = (0, 1, 2)
BUDGET_DB = 55.0
MARGIN_DB = 3.0
STOPBAND_DB = 80.0
WIDE = 4
SENSITIVITY_STEPS = (2, 0, -1, -2, -3, -4)
MIN_LOSS_DB = 0.05
UNITY_FFT256_SHIFTS = 0b1111_1110

# Each knob moves the LSB of a group of stages. An engine takes its input
# LSB, because its input is only sign-extended, and the three instances
# share one twiddle width.
KNOBS = {
    "coef":    ("coef",),
    "fold":    ("fold", "fft256"),
    "sub":     ("sub", "fft1024"),
    "spec":    ("spec",),
    "profile": ("profile",),
    "window":  ("window", "fft128"),
    "mf":      ("mf",),
    "twiddle": ("twiddle256", "twiddle1024", "twiddle128"),
}

# An output LSB may not be finer than the LSB of the engine that feeds it
OUTPUTS = (("sub", "fold"), ("spec", "sub"), ("mf", "window"))


def area_per_bit(p=FULL):
    """Area proxy per LSB of each knob: memory bits plus multiplier bit products."""
    return {
        "coef":    p.PFB_TAPS + p.PFB_LANES * 2 * p.IN_W,
        "fold":    2 * p.PFB_BRANCHES + 2 * (2 * p.FFT256_POINTS - 1) + 3 * 4 * p.TWIDDLE_W,
        "sub":     2 * p.SUBBANDS * p.SUB_DEPTH + 2 * (p.FFT1024_POINTS - 1) + 4 * 4 * p.TWIDDLE_W,
        "spec":    2 * p.SPEC_POOL * p.SPEC_BINS,
        "profile": p.PROFILES * p.PROFILE_BINS + 2 * p.SPEC_W,
        "window":  2 * (2 * p.FFT128_POINTS - 1) + 2 * 4 * p.TWIDDLE_W,
        "mf":      2,
        "twiddle": (2 * 3 * (p.FFT256_POINTS + p.FFT1024_POINTS + p.FFT128_POINTS) // 4
                    + 4 * (3 * p.FFT256_W + 4 * p.FFT1024_W + 2 * p.FFT128_W)),
    }


def stage_frac(knobs):
    return {stage: knobs[knob] for knob, stages in KNOBS.items() for stage in stages}


def prototype_stopband(frac, p=FULL):
    """Largest prototype response beyond the stopband edge, dB below DC."""
    chain = front.Chain(p, {"coef": frac})
    coef = chain.quantize_prototype(filters.prototype_ideal(p)).astype(float)
    response = np.abs(np.fft.rfft(coef, 1 << 20))
    freq = np.fft.rfftfreq(1 << 20, 1.0 / filters.INPUT_RATE)
    return -20 * np.log10(response[freq >= filters.PFB_STOP_EDGE].max() / response[0])


def profile_stopband(frac, p=FULL):
    """Largest profile bin 12.5 kHz beyond a channel edge, dB below the centre."""
    chain = front.Chain(p, {"profile": frac})
    table = np.abs(chain.quantize_profiles(filters.profiles_ideal(p)).astype(float))
    freq = np.abs(np.arange(p.PROFILE_BINS) - p.PROFILE_BINS // 2) * filters.BIN_SPACING
    worst = np.inf
    for index, design in enumerate(filters.PROFILE_RRC):
        stop = freq >= metrics.band_edge(index) + 12.5e3
        if design is None or not stop.any():
            continue
        level = table[index][stop].max() / table[index][p.PROFILE_BINS // 2]
        worst = min(worst, np.inf if level == 0 else -20 * np.log10(level))
    return worst


UPSTREAM = ("coef", "fold", "fft256", "sub", "twiddle256")
MIDSTREAM = UPSTREAM + ("fft1024", "spec", "twiddle1024")


class Evaluator:
    """Worst-channel error below signal at the matched-filter output, with caching.

    Each channel gets its own input holding one tone at the study level, as
    in the accuracy measurement.
    """

    def __init__(self, even=False, p=FULL):
        self.p = p
        self.even = even
        self.coef_ideal = filters.prototype_ideal(p)
        self.profiles_ideal = filters.profiles_ideal(p)
        self.cases = []
        for entry in CHANNELS:
            frames = list(FRAMES)
            length = front.input_length(max(FRAMES) + 1, p)
            freq = metrics.channel_frequency(entry) + 1234.5
            x_re, x_im = metrics.quantize_input(metrics.tones(length, [freq], [LEVEL]))
            reference = twin.matched_filter_jobs(x_re, x_im, [entry], frames, p=p)
            ends = [front.job_end(entry.subband, frame, p) for frame in frames]
            self.cases.append({
                "entry": entry, "x": (x_re, x_im), "frames": frames,
                "reference": metrics.job_outputs(reference, entry.channel),
                "low": min(ends) - p.SUB_DEPTH, "high": max(ends),
                "sub": {}, "spec": {},
            })
        self.calls = 0

    def _spectra(self, case, chain):
        key_sub = tuple(chain.frac[stage] for stage in UPSTREAM)
        if key_sub not in case["sub"]:
            coef = chain.quantize_prototype(self.coef_ideal)
            case["sub"] = {key_sub: front.subband_samples(
                *case["x"], coef, case["low"], case["high"] - case["low"], chain)}
        key_spec = tuple(chain.frac[stage] for stage in MIDSTREAM)
        if key_spec not in case["spec"]:
            if len(case["spec"]) > 64:
                case["spec"].clear()
            jobs = [(case["entry"].subband, frame) for frame in case["frames"]]
            case["spec"][key_spec] = front.spectra(case["sub"][key_sub], jobs, chain)
        return case["spec"][key_spec]

    def __call__(self, frac):
        self.calls += 1
        chain = front.Chain(self.p, frac, self.even)
        profiles = chain.quantize_profiles(self.profiles_ideal)
        scale = 2.0 ** -chain.frac["mf"]
        first, last = self.p.MF_FIRST, self.p.MF_FIRST + self.p.MF_SAMPLES
        worst = np.inf
        for case in self.cases:
            entry, frames = case["entry"], case["frames"]
            spectrum = self._spectra(case, chain)
            count = len(frames)
            x_re, x_im = front.window(spectrum.re, spectrum.im, [entry.bin_offset] * count,
                                      profiles[[entry.profile] * count], frames, chain)
            y = front.matched_filter(x_re, x_im, chain)
            ours = (y.re[:, first:last] + 1j * y.im[:, first:last]).ravel() * scale
            ref = case["reference"]
            snr = 10 * np.log10(np.sum(np.abs(ref) ** 2) / np.sum(np.abs(ours - ref) ** 2))
            worst = min(worst, snr)
        return worst


def allowed(knobs, p=FULL, cache={}):
    for output, engine in OUTPUTS:
        if knobs[output] > knobs[engine]:
            return False
    for knob, check in (("coef", prototype_stopband), ("profile", profile_stopband)):
        key = (knob, knobs[knob], p.FFT256_SHIFTS)
        if key not in cache:
            cache[key] = check(knobs[knob], p)
        if cache[key] < STOPBAND_DB:
            return False
    return True


def sensitivity(evaluate, wide):
    table = {}
    for knob in KNOBS:
        table[knob] = [evaluate(stage_frac({**wide, knob: step})) for step in SENSITIVITY_STEPS]
    return evaluate(stage_frac(wide)), table


def greedy(evaluate, wide, area, p=FULL):
    knobs = dict(wide)
    current = evaluate(stage_frac(knobs))
    steps = []
    target = BUDGET_DB + MARGIN_DB
    while True:
        best = None
        for knob in KNOBS:
            trial = {**knobs, knob: knobs[knob] - 1}
            if not allowed(trial, p):
                continue
            snr = evaluate(stage_frac(trial))
            if snr < target:
                continue
            score = area[knob] / max(current - snr, MIN_LOSS_DB)
            if best is None or score > best[0]:
                best = (score, knob, snr)
        if best is None:
            return knobs, current, steps
        score, knob, snr = best
        knobs[knob] -= 1
        steps.append((knob, knobs[knob], snr, area[knob], current - snr))
        current = snr


def package_values(knobs, p=FULL):
    """Package constants that give the chosen LSB positions."""
    k = knobs
    return [
        ("PFB_COEF_W",     p.PFB_COEF_W,     p.PFB_COEF_W + k["coef"]),
        ("PFB_ACC_W",      p.PFB_ACC_W,      p.PFB_ACC_W + k["coef"]),
        ("FOLD_W",         p.FOLD_W,         p.FOLD_W + k["fold"]),
        ("FOLD_SHIFT",     p.FOLD_SHIFT,     p.FOLD_SHIFT + k["coef"] - k["fold"]),
        ("FFT256_W",       p.FFT256_W,       p.FFT256_W + k["fold"]),
        ("FFT256_SHIFTS",  FULL.FFT256_SHIFTS, p.FFT256_SHIFTS),
        ("SUB_W",          p.SUB_W,          p.SUB_W + k["sub"]),
        ("SUB_SHIFT",      p.SUB_SHIFT,      p.SUB_SHIFT + k["fold"] - k["sub"]),
        ("FFT1024_W",      p.FFT1024_W,      p.FFT1024_W + k["sub"]),
        ("SPEC_W",         p.SPEC_W,         p.SPEC_W + k["spec"]),
        ("SPEC_SHIFT",     p.SPEC_SHIFT,     p.SPEC_SHIFT + k["sub"] - k["spec"]),
        ("PROFILE_COEF_W", p.PROFILE_COEF_W, p.PROFILE_COEF_W + k["profile"]),
        ("WINDOW_W",       p.WINDOW_W,       p.WINDOW_W + k["window"]),
        ("WINDOW_SHIFT",   p.WINDOW_SHIFT,   p.WINDOW_SHIFT + k["spec"] + k["profile"] - k["window"]),
        ("FFT128_W",       p.FFT128_W,       p.FFT128_W + k["window"]),
        ("MF_W",           p.MF_W,           p.MF_W + k["mf"]),
        ("MF_SHIFT",       p.MF_SHIFT,       p.MF_SHIFT + k["window"] - k["mf"]),
        ("TWIDDLE_W",      p.TWIDDLE_W,      p.TWIDDLE_W + k["twiddle"]),
    ]


def with_shifts(mask):
    return SimpleNamespace(**{**vars(FULL), "FFT256_SHIFTS": mask})


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--even", action="store_true", help="round ties to even")
    parser.add_argument("--skip-greedy", action="store_true")
    parser.add_argument("--out", default="build/model/wordlength.json",
                        help="where the chosen LSB positions are written")
    args = parser.parse_args()
    rounding = "ties to even" if args.even else "half up"
    package = {knob: 0 for knob in KNOBS}

    # Scaling by the package mask, or one shift less for unity sub-band gain
    print(f"Rounding {rounding}, one tone at {LEVEL:.0f} dBFS per channel, {len(CHANNELS)} channels, "
          f"frames {list(FRAMES)}, target {BUDGET_DB:.0f} dB + {MARGIN_DB:.0f} dB margin")
    print(f"{'FFT256_SHIFTS':<14} {'error dB':>8}")
    best = None
    for mask in (FULL.FFT256_SHIFTS, UNITY_FFT256_SHIFTS):
        candidate = Evaluator(args.even, with_shifts(mask))
        snr = candidate(stage_frac(package))
        print(f"{mask:#014_b} {snr:>8.1f}")
        if best is None or snr > best[0]:
            best = (snr, candidate)
    evaluate = best[1]
    p = evaluate.p
    area = area_per_bit(p)
    wide = {knob: WIDE for knob in KNOBS}
    print()

    base, table = sensitivity(evaluate, wide)
    print(f"Sensitivity with FFT256_SHIFTS {p.FFT256_SHIFTS:#011_b}: error dB with one knob "
          f"moved, others {WIDE} LSBs finer (all finer {base:.1f} dB)")
    header = " ".join(f"{'%+d' % step:>6}" for step in SENSITIVITY_STEPS)
    print(f"{'knob':<8} {'area/LSB':>8} {header}")
    for knob in KNOBS:
        values = " ".join(f"{value:>6.1f}" for value in table[knob])
        print(f"{knob:<8} {area[knob]:>8} {values}")
    print()
    if args.skip_greedy:
        return 0

    knobs, final, steps = greedy(evaluate, wide, area, p)
    print("Greedy removal, one LSB per step")
    print(f"{'step':>4} {'knob':<8} {'LSBs vs package':>15} {'error dB':>8} {'area':>7} {'dB lost':>7}")
    for index, (knob, value, snr, saved, lost) in enumerate(steps, 1):
        print(f"{index:>4} {knob:<8} {value:>+15d} {snr:>8.1f} {saved:>7} {lost:>7.2f}")
    print()

    saved = sum(area[knob] * -knobs[knob] for knob in KNOBS)
    print(f"Chosen: error {final:.1f} dB, prototype stopband {prototype_stopband(knobs['coef'], p):.1f} dB, "
          f"area proxy {-saved:+d} against the package")
    print(f"{'constant':<15} {'package':>10} {'chosen':>10}")
    for name, old, new in package_values(knobs, p):
        if name == "FFT256_SHIFTS":
            old, new = f"{old:08b}", f"{new:08b}"
        print(f"{name:<15} {old:>10} {new:>10}")
    print(f"evaluations {evaluate.calls}")
    Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    Path(args.out).write_text(json.dumps(
        {"fft256_shifts": p.FFT256_SHIFTS, "even": args.even, "frac": stage_frac(knobs)},
        indent=2) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
