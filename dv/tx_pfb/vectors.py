#!/usr/bin/env python3
# =============================================================================
# vectors.py : synthesis bank stimulus and expected samples from the model
# =============================================================================

import argparse
from pathlib import Path

import numpy as np

from gdc_model import fixed
from gdc_model.tx_bank import synthesize
from gdc_model.tx_filters import prototype
from gdc_model.tx_params import TX, UNITY_SCALE

FRAMES      = 48
LONG_FRAMES = 530

# Sub-band samples of this size keep the bank sum well inside TX_BANK_W with a
# full-range random prototype, so only the loud frame below clips
QUIET = 1 << 12
LOUD_FRAMES = (40,)

# PFB frame from which the scale case runs at its second scale
SCALE_FRAME = 20


def hex_lines(values, digits):
    mask = (1 << (4 * digits)) - 1
    return "".join(f"{int(value) & mask:0{digits}x}\n" for value in values)


def random_prototype(rng):
    top = 1 << (TX.TX_PFB_COEF_W - 1)
    return rng.integers(-top, top, TX.TX_PFB_TAPS)


def random_subbands(rng, frames, size=QUIET, loud=()):
    shape = (frames, TX.TX_BRANCHES)
    re = rng.integers(-size, size, shape)
    im = rng.integers(-size, size, shape)
    top = 1 << (TX.TX_SUB_W - 1)
    for frame in loud:
        re[frame] = rng.integers(-top, top, TX.TX_BRANCHES)
        im[frame] = rng.integers(-top, top, TX.TX_BRANCHES)
    return re, im


def tone_subbands(frames, subband=5, cycles=0.0371, level=0.25):
    """One sub-band carrying a complex tone, with the sender's (-1)^m rotation."""
    re = np.zeros((frames, TX.TX_BRANCHES), dtype=np.int64)
    im = np.zeros((frames, TX.TX_BRANCHES), dtype=np.int64)
    frame = np.arange(frames)
    amplitude = level * ((1 << (TX.TX_SUB_W - 1)) - 1)
    sign = np.where((subband % 2 == 1) & (frame % 2 == 1), -1, 1)
    re[:, subband] = np.floor(amplitude * np.cos(2 * np.pi * cycles * frame) + 0.5) * sign
    im[:, subband] = np.floor(amplitude * np.sin(2 * np.pi * cycles * frame) + 0.5) * sign
    return re, im


def write_case(out, name, coef, scale, sub_re, sub_im, change=None):
    """change = (frame, scale) switches OUT_SCALE from that PFB frame on."""
    result = synthesize(sub_re, sub_im, coef, scale, TX)
    frames = sub_re.shape[0]
    info = [frames, scale]
    if change is not None:
        first, later = change
        after = synthesize(sub_re, sub_im, coef, later, TX)
        cut = first * TX.TX_PFB_FRAME
        for field in ("re", "im", "clip"):
            getattr(result, field)[cut:] = getattr(after, field)[cut:]
        info += [first, later]
    sub_mask = (1 << TX.TX_SUB_W) - 1
    words = [((int(im) & sub_mask) << TX.TX_SUB_W) | (int(re) & sub_mask)
             for re, im in zip(sub_re.ravel(), sub_im.ravel())]
    out_mask = (1 << TX.TX_OUT_W) - 1
    samples = [(int(clip) << (2 * TX.TX_OUT_W)) | ((int(im) & out_mask) << TX.TX_OUT_W)
               | (int(re) & out_mask)
               for re, im, clip in zip(result.re, result.im, result.clip)]
    (out / f"coef_{name}.hex").write_text(hex_lines(coef, 8))
    (out / f"input_{name}.hex").write_text(hex_lines(words, (2 * TX.TX_SUB_W + 3) // 4))
    (out / f"expect_{name}.hex").write_text(hex_lines(samples, 9))
    (out / f"info_{name}.hex").write_text(hex_lines(info, 8))
    return int(np.count_nonzero(result.clip))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    rng = np.random.default_rng(4711)
    coef = random_prototype(rng)

    # Random prototype and samples, with one full-range frame near the end
    sub_re, sub_im = random_subbands(rng, FRAMES, loud=LOUD_FRAMES)
    clips = write_case(out, "random", coef, UNITY_SCALE, sub_re, sub_im)
    assert 0 < clips < FRAMES * TX.TX_PFB_FRAME // 4, clips

    # Tone through the lowpass prototype
    sub_re, sub_im = tone_subbands(FRAMES)
    clips = write_case(out, "tone", fixed.as_int(prototype(TX)), UNITY_SCALE, sub_re, sub_im)
    assert clips == 0, clips

    # Largest output scale
    sub_re, sub_im = random_subbands(rng, FRAMES)
    clips = write_case(out, "clip", coef, (1 << TX.TX_SCALE_W) - 1, sub_re, sub_im)
    assert clips > FRAMES * TX.TX_PFB_FRAME // 4, clips

    # OUT_SCALE raised in mid-run, into clipping
    sub_re, sub_im = random_subbands(rng, FRAMES)
    clips = write_case(out, "scale", coef, UNITY_SCALE, sub_re, sub_im, (SCALE_FRAME, 0x7000))
    assert clips > 0, clips

    # Second data set for restarts, and the long run past a frame boundary
    sub_re, sub_im = random_subbands(rng, FRAMES)
    write_case(out, "second", coef, UNITY_SCALE, sub_re, sub_im)
    sub_re, sub_im = random_subbands(rng, LONG_FRAMES)
    write_case(out, "long", coef, UNITY_SCALE, sub_re, sub_im)


if __name__ == "__main__":
    main()
