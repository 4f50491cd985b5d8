#!/usr/bin/env python3
# =============================================================================
# measure.py : selectivity and accuracy of the fixed-point front half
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

# Channels under test in odd and even sub-bands and bin shifts, centre and edge
CHANNELS = [
    front.Channel(0, 3, -37, 1),
    front.Channel(1, 130, 256, 0),
    front.Channel(2, 77, -255, 5),
    front.Channel(3, 200, 0, 3),
]

LEVELS = [-50, -40, -30, -20, -10, -6]
WANTED_OFFSET = 1234.5
SELECTIVITY_LEVEL = -6
BIN_FRACTION = 0.37


def wrap_frequency(freq):
    half = filters.INPUT_RATE / 2
    return (freq + half) % filters.INPUT_RATE - half


def unwanted_positions(entry, count=64):
    """Tone frequencies for the selectivity sweep of one channel."""
    centre = metrics.channel_frequency(entry)
    subband = metrics.subband_centre(entry.subband)
    near = metrics.band_edge(entry.profile) + 12.5e3
    candidates = []

    # Window and PFB alias points, and the nearest allowed offset
    for rel in (near, near + 1.7e3, 25e3, 37.5e3, 50e3, 100e3, 150e3, 200e3, 400e3, 800e3):
        candidates += [centre + rel, centre - rel]

    # Sub-band edges and prototype band edges
    for rel in (100e3, 112.5e3, 200e3, 287.5e3, 300e3, 512.5e3):
        candidates += [subband + rel, subband - rel]

    candidates = [freq for freq in candidates if abs(freq - centre) >= near - 1e-6]
    candidates = list(dict.fromkeys(candidates))

    # Log sweep to the band edge, off the bin grid
    spare = max(count - len(candidates), 0)
    sweep = np.geomspace(near, 25.5e6, (spare + 1) // 2 + 1)[1:]
    for index, rel in enumerate(sweep):
        rel += BIN_FRACTION * filters.BIN_SPACING
        candidates += [centre + rel, centre - rel] if index % 2 == 0 else [centre - rel, centre + rel]
    return [wrap_frequency(freq) for freq in candidates[:count]]


class Setup:
    """Chain and coefficients under test: the package, or a study result."""

    def __init__(self, config=None):
        self.chain = front.BIT_EXACT
        self.coef, self.profiles = filters.load_prototype(), filters.load_profiles()
        if config is None:
            return
        result = json.loads(Path(config).read_text())
        p = SimpleNamespace(**{**vars(FULL), "FFT256_SHIFTS": result["fft256_shifts"]})
        self.chain = front.Chain(p, result["frac"], result.get("even", False))
        self.coef = self.chain.quantize_prototype(filters.prototype_ideal(p))
        self.profiles = self.chain.quantize_profiles(filters.profiles_ideal(p))

    @property
    def p(self):
        return self.chain.p

    def reference_coefficients(self):
        frac = self.chain.frac
        return self.coef * 2.0 ** -frac["coef"], self.profiles * 2.0 ** -frac["profile"]

    def output_scale(self):
        return 2.0 ** -self.chain.frac["mf"]


def run(setup, entries, freqs, levels, frames):
    """Fixed-point and twin jobs for one input."""
    length = front.input_length(max(frames) + 1, setup.p)
    x_re, x_im = metrics.quantize_input(metrics.tones(length, freqs, levels))
    ours = front.matched_filter_jobs(x_re, x_im, entries, frames, setup.coef,
                                     setup.profiles, setup.chain)
    return ours, (x_re, x_im)


def selectivity(setup, entry, count=64, frames=(0, 1)):
    wanted = metrics.channel_frequency(entry) + WANTED_OFFSET
    jobs, _ = run(setup, [entry], [wanted], [SELECTIVITY_LEVEL], frames)
    reference = metrics.power(jobs, entry.channel)
    rows = []
    for freq in unwanted_positions(entry, count):
        jobs, _ = run(setup, [entry], [freq], [SELECTIVITY_LEVEL], frames)
        # An output that rounds to zero counts as rounding noise
        rejection = 10 * np.log10(reference / max(metrics.power(jobs, entry.channel), 1.0 / 12))
        rows.append((freq, rejection))
    return rows


def accuracy(setup, entry, level, frames=(0, 1, 2)):
    wanted = metrics.channel_frequency(entry) + WANTED_OFFSET
    ours, (x_re, x_im) = run(setup, [entry], [wanted], [level], frames)
    same = twin.matched_filter_jobs(x_re, x_im, [entry], frames,
                                    *setup.reference_coefficients(), p=setup.p)
    ideal = twin.matched_filter_jobs(x_re, x_im, [entry], frames, p=setup.p)
    scale = setup.output_scale()
    return (metrics.error_db(ours, same, entry.channel, scale),
            metrics.error_db(ours, ideal, entry.channel, scale))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--positions", type=int, default=64)
    parser.add_argument("--skip-selectivity", action="store_true")
    parser.add_argument("--config", help="word-length study result to measure instead of the package")
    args = parser.parse_args()
    setup = Setup(args.config)
    failures = 0
    print("Widths:", "package" if args.config is None else args.config)

    print("Accuracy: matched-filter error below signal, dB (fixed point against the twin)")
    print(f"{'channel':>7} {'sub-band':>8} {'offset':>6} {'profile':>7} {'level dBFS':>10} "
          f"{'same coef':>9} {'ideal coef':>10}")
    for entry in CHANNELS:
        for level in LEVELS:
            same, ideal = accuracy(setup, entry, level)
            flag = "" if same >= 55.0 else "  FAIL"
            failures += bool(flag)
            print(f"{entry.channel:>7} {entry.subband:>8} {entry.bin_offset:>6} {entry.profile:>7} "
                  f"{level:>10} {same:>9.1f} {ideal:>10.1f}{flag}")

    if not args.skip_selectivity:
        print()
        print("Selectivity: unwanted tone below the wanted tone, dB")
        print(f"{'channel':>7} {'profile':>7} {'positions':>9} {'worst dB':>8} "
              f"{'at offset kHz':>13} {'median dB':>9}")
        for entry in CHANNELS:
            rows = selectivity(setup, entry, args.positions)
            rejection = np.array([row[1] for row in rows])
            worst = int(np.argmin(rejection))
            offset = (rows[worst][0] - metrics.channel_frequency(entry)) / 1e3
            flag = "" if rejection[worst] >= 75.0 else "  FAIL"
            failures += bool(flag)
            print(f"{entry.channel:>7} {entry.profile:>7} {len(rows):>9} {rejection[worst]:>8.1f} "
                  f"{offset:>13.3f} {np.median(rejection):>9.1f}{flag}")

    print()
    print("RESULT", "FAIL" if failures else "PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
