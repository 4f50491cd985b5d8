#!/usr/bin/env python3
# =============================================================================
# vectors.py : fold stimulus and expected folds from the model
# =============================================================================

import argparse
from pathlib import Path

import numpy as np

from gdc_model import fixed
from gdc_model.front import first_fold, fold_acc
from gdc_model.params import FULL as P

FRAMES = 40


def hex_lines(values, digits):
    mask = (1 << (4 * digits)) - 1
    return "".join(f"{int(value) & mask:0{digits}x}\n" for value in values)


def prototype():
    taps = P.PFB_TAPS
    n = np.arange(taps) - (taps - 1) / 2
    ideal = np.sinc(n / P.PFB_BRANCHES) * np.kaiser(taps, 9.0)
    ideal *= ((1 << (P.PFB_COEF_W - 1)) - 1) / np.max(np.abs(ideal))
    return np.floor(ideal + 0.5).astype(np.int64)


def write_case(out, name, coef, x_re, x_im):
    first = first_fold(P)
    acc_re, acc_im = fold_acc(x_re, x_im, coef, first, FRAMES - first, P)
    u_re = fixed.rq(acc_re, P.FOLD_SHIFT, P.FOLD_W).reshape(-1)
    u_im = fixed.rq(acc_im, P.FOLD_SHIFT, P.FOLD_W).reshape(-1)
    mask = (1 << P.FOLD_W) - 1
    folds = [((int(re) & mask) << P.FOLD_W) | (int(im) & mask) for re, im in zip(u_re, u_im)]
    sample_mask = (1 << P.IN_W) - 1
    words = [((int(im) & sample_mask) << P.IN_W) | (int(re) & sample_mask)
             for re, im in zip(x_re, x_im)]
    (out / f"coef_{name}.hex").write_text(hex_lines(coef, 8))
    (out / f"input_{name}.hex").write_text(hex_lines(words, 8))
    (out / f"fold_{name}.hex").write_text(hex_lines(folds, (2 * P.FOLD_W + 3) // 4))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    rng = np.random.default_rng(2024)
    samples = FRAMES * P.PFB_DECIMATION
    top = 1 << (P.IN_W - 1)

    # Full-range random data and coefficients reach the fold saturation
    coef = rng.integers(-(1 << (P.PFB_COEF_W - 1)), 1 << (P.PFB_COEF_W - 1), P.PFB_TAPS)
    x_re = rng.integers(-top, top, samples)
    x_im = rng.integers(-top, top, samples)
    write_case(out, "random", coef, x_re, x_im)

    # Tone at -6 dBFS between sub-band centres, with a little noise
    t = np.arange(samples)
    phase = 2 * np.pi * 0.1234 * t
    amplitude = 0.5 * (top - 1)
    x_re = np.floor(amplitude * np.cos(phase) + rng.normal(0, 4, samples) + 0.5).astype(np.int64)
    x_im = np.floor(amplitude * np.sin(phase) + rng.normal(0, 4, samples) + 0.5).astype(np.int64)
    write_case(out, "tone", prototype(), x_re, x_im)


if __name__ == "__main__":
    main()
