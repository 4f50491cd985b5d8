#!/usr/bin/env python3
# =============================================================================
# vectors.py : stimulus and expected outputs of the FFT engine tests
# =============================================================================

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from gdc_model import FULL  # noqa: E402
from gdc_model import fft as model  # noqa: E402
from gdc_model.tx_params import TX  # noqa: E402

TAG_W = 8


def even256(re, im):
    return model.fft(re, im, FULL.FFT256_POINTS, True, FULL.FFT256_W, FULL.FFT256_SHIFTS,
                     FULL.TWIDDLE_W, FULL.SUB_W, FULL.SUB_SHIFT, even=True)


def even1024(re, im):
    return model.fft(re, im, TX.TX_SPEC_BINS, True, TX.TX_FFT1024_W, TX.TX_FFT1024_SHIFTS,
                     TX.TWIDDLE_W, TX.TX_SUB_W, TX.TX_SUB_SHIFT, even=True)


# The transmitter's three sets, built with PIPELINE on, the 1,024-point one
# also with ties to even
def pipe128(re, im):
    return model.fft(re, im, TX.TX_PROFILE_BINS, False, TX.TX_FFT128_W, TX.TX_FFT128_SHIFTS,
                     TX.TWIDDLE_W, TX.TX_CHAN_BIN_W, TX.TX_CHAN_BIN_SHIFT)


def pipe256(re, im):
    return model.fft(re, im, TX.TX_BRANCHES, True, TX.TX_FFT256_W, TX.TX_FFT256_SHIFTS,
                     TX.TWIDDLE_W, TX.TX_HIST_W, TX.TX_HIST_SHIFT)


def pipe1024(re, im):
    return model.fft(re, im, TX.TX_SPEC_BINS, True, TX.TX_FFT1024_W, TX.TX_FFT1024_SHIFTS,
                     TX.TWIDDLE_W, TX.TX_SUB_W, TX.TX_SUB_SHIFT, even=True)


# Instance, model function, input width, natural output order
CONFIGS = {
    "fft256":   (FULL.FFT256_POINTS, model.fft256, FULL.FOLD_W, True),
    "fft1024":  (FULL.FFT1024_POINTS, model.fft1024, FULL.SUB_W, False),
    "fft128":   (FULL.FFT128_POINTS, model.fft128, FULL.WINDOW_W, True),
    "even256":  (FULL.FFT256_POINTS, even256, FULL.FOLD_W, True),
    "even1024": (TX.TX_SPEC_BINS, even1024, TX.TX_POOL_W, False),
    "pipe128":  (TX.TX_PROFILE_BINS, pipe128, TX.TX_MOD_W, True),
    "pipe256":  (TX.TX_BRANCHES, pipe256, TX.TX_SUB_W, True),
    "pipe1024": (TX.TX_SPEC_BINS, pipe1024, TX.TX_POOL_W, False),
}

SEEDS = {"fft256": 256, "fft1024": 1024, "fft128": 128, "even256": 2560, "even1024": 10240,
         "pipe128": 1280, "pipe256": 2561, "pipe1024": 10241}


def full_scale(width):
    return (1 << (width - 1)) - 1


# =============================================================================
# Stimulus kinds
# =============================================================================

def impulses(points, width, rng):
    top = full_scale(width)
    cases = [(0, top, 0), (1, 0, top), (points // 2, -top - 1, -top - 1),
             (points - 1, top, -top - 1), (int(rng.integers(points)), top // 3, -top // 5),
             (3, 1, -1)]
    re = np.zeros((len(cases), points), dtype=np.int64)
    im = np.zeros_like(re)
    for row, (position, real, imag) in enumerate(cases):
        re[row, position] = real
        im[row, position] = imag
    return re, im


def tones(points, width, rng):
    # Every bin once, with up to 16 tones per transform
    per_transform = max(1, points // 64)
    transforms = points // per_transform
    amplitude = 0.9 * full_scale(width) / per_transform
    time = np.arange(points)
    re = np.zeros((transforms, points))
    im = np.zeros((transforms, points))
    for row in range(transforms):
        for tone in range(per_transform):
            bin_number = row + tone * transforms
            phase = rng.uniform(0, 2 * np.pi)
            angle = 2 * np.pi * bin_number * time / points + phase
            re[row] += amplitude * np.cos(angle)
            im[row] += amplitude * np.sin(angle)
    return np.round(re).astype(np.int64), np.round(im).astype(np.int64)


def overload(points, width, rng):
    # Corner values drive every saturation: butterflies, twiddles and the output
    top = full_scale(width)
    time = np.arange(points)
    rows = [(np.full(points, top), np.full(points, top)),
            (np.full(points, -top - 1), np.full(points, -top - 1))]
    for bin_number in (1, points // 8 + 3, points - 5):
        angle = 2 * np.pi * bin_number * time / points
        rows.append((np.where(np.cos(angle) >= 0, top, -top - 1),
                     np.where(np.sin(angle) >= 0, top, -top - 1)))
    rows.append((np.where(time % 2 == 0, top, -top - 1), np.where(time % 2 == 0, -top - 1, top)))
    corners = rng.integers(0, 2, (2, 2, points))
    rows += [(np.where(pick[0] == 1, top, -top - 1), np.where(pick[1] == 1, top, -top - 1))
             for pick in corners]
    re = np.array([row[0] for row in rows], dtype=np.int64)
    im = np.array([row[1] for row in rows], dtype=np.int64)
    return re, im


def random_points(points, width, rng, transforms, level):
    top = full_scale(width) if level is None else level
    shape = (transforms, points)
    return (rng.integers(-top - 1, top + 1, shape), rng.integers(-top - 1, top + 1, shape))


# =============================================================================
# Tests
# =============================================================================

def tests(points, width, rng):
    yield "impulse", impulses(points, width, rng), "none"
    yield "tone", tones(points, width, rng), "none"
    yield "overload", overload(points, width, rng), "none"
    yield "full_random", random_points(points, width, rng, 6, None), "between"
    yield "low_random", random_points(points, width, rng, 6, 7), "between"
    yield "back_to_back", random_points(points, width, rng, 8, None), "none"
    yield "gaps", random_points(points, width, rng, 8, None), "random"
    yield "half_rate", random_points(points, width, rng, 4, None), "alternate"
    yield "reset", random_points(points, width, rng, 3, None), "between"
    yield "reset_one", random_points(points, width, rng, 3, None), "between"


def gaps_for(kind, transforms, points, rng):
    gap = np.zeros((transforms, points), dtype=np.int64)
    if kind == "between":
        gap[:, 0] = rng.integers(0, 3 * points, transforms)
    elif kind == "alternate":
        # One point every second clock, in step with the RAM port schedule or not
        gap[:] = 1
        gap[2:, 0] = 2
    elif kind == "random":
        busy = rng.random((transforms, points)) < 0.3
        gap = np.where(busy, rng.integers(1, 6, (transforms, points)), 0)
        # Some transforms start right after the previous one, some while it drains
        gap[:, 0] = rng.choice([0, 1, points // 3, 2 * points, 5000], transforms)
        gap[1::3, :] = np.where(rng.random((len(gap[1::3]), points)) < 0.02, 40, gap[1::3, :])
    return gap


def write_test(out_dir, name, config, stimulus, gap_kind, rng):
    points, function, width, natural = config
    re, im = stimulus
    transforms = re.shape[0]
    result = function(re, im)
    tags = rng.integers(0, 1 << TAG_W, transforms)
    gap = gaps_for(gap_kind, transforms, points, rng)
    with open(out_dir / f"{name}.in", "w") as handle:
        for row in range(transforms):
            for position in range(points):
                handle.write(f"{gap[row, position]} {re[row, position]} {im[row, position]} "
                             f"{tags[row]}\n")
    with open(out_dir / f"{name}.out", "w") as handle:
        for row in range(transforms):
            if natural:
                out_re, out_im, index = result.re[row], result.im[row], np.arange(points)
            else:
                out_re, out_im, index = result.pos_re[row], result.pos_im[row], result.pos_bin
            for position in range(points):
                handle.write(f"{index[position]} {out_re[position]} {out_im[position]} "
                             f"{tags[row]}\n")


def main():
    parser = argparse.ArgumentParser(description="Write FFT engine test vectors.")
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for prefix, config in CONFIGS.items():
        points, _, width, _ = config
        rng = np.random.default_rng(SEEDS[prefix])
        for test, stimulus, gap_kind in tests(points, width, rng):
            write_test(args.out, f"{prefix}_{test}", config, stimulus, gap_kind, rng)


if __name__ == "__main__":
    main()
