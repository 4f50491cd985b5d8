#!/usr/bin/env python3
# =============================================================================
# vectors.py : sub-band stimulus and expected forward jobs from the model
# =============================================================================

import argparse
from pathlib import Path

import numpy as np

from gdc_model import fixed
from gdc_model.front import Subbands, first_frame, job_end, job_samples
from gdc_model.params import build

# Sub-bands that the stub scheduler issues, in the full and the reduced build
ISSUED = {"full": (0, 1, 2, 3, 5, 16, 17, 128, 255),
          "reduced": (0, 1, 2, 3, 5, 16, 17, 30, 31)}

# PFB frames whose fold tag carries the overload bit. The jobs at PFB frames
# 1064, 1176 and 1304 see them at the edges of their 1,047 frames of input
OVERLOADED = (17, 128, 1303)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", default="full", choices=sorted(ISSUED))
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Enough PFB frames for all of frame 0 and the first slots of frame 1
    P = build(args.build)
    frames = first_frame(P) + P.FRAME_PFB_FRAMES + 4 * P.SLOT_PFB_FRAMES + 1
    issued = ISSUED[args.build]

    rng = np.random.default_rng(77)
    width = P.SUB_W
    top = 1 << (width - 1)
    y_re = rng.integers(-top, top, (frames, P.SUBBANDS))
    y_im = rng.integers(-top, top, (frames, P.SUBBANDS))

    # Some odd rows hold the most negative code, where neg saturates
    y_re[1::16, :] = -top
    y_im[9::16, :] = -top

    # (-1)^m on odd sub-bands, as the model applies it after the transform
    frame = np.arange(frames)
    flip = (frame[:, None] % 2 == 1) & (np.arange(P.SUBBANDS)[None, :] % 2 == 1)
    z_re = np.where(flip, fixed.neg(y_re, width), y_re)
    z_im = np.where(flip, fixed.neg(y_im, width), y_im)
    sub = Subbands(0, z_re, z_im)

    mask = (1 << width) - 1
    with open(out / "subband_input.hex", "w") as handle:
        for m in range(frames):
            for k in range(P.SUBBANDS):
                handle.write(f"{((int(y_im[m, k]) & mask) << width) | (int(y_re[m, k]) & mask):010x}\n")
    overload = np.zeros(frames, dtype=np.int64)
    overload[list(OVERLOADED)] = 1
    (out / "subband_overload.hex").write_text("".join(f"{bit}\n" for bit in overload))

    jobs = []
    n = 0
    while True:
        ends = [(job_end(s, n, P), s) for s in issued]
        ends = [(end, s) for end, s in ends if end <= frames]
        if not ends:
            break
        for end, s in sorted(ends):
            jobs.append((end, s, n))
        n += 1
    jobs.sort()

    with open(out / "subband_jobs.hex", "w") as handle, \
            open(out / "subband_expected.hex", "w") as samples:
        for end, s, n in jobs:
            flagged = int(overload[max(0, end - P.JOB_INPUT_PFB_FRAMES):end].any())
            handle.write(f"{end:08x} {s:02x} {n % (1 << P.FRAME_NUMBER_W):02x} {flagged:x}\n")
            re, im = job_samples(sub, s, n, P)
            for value_re, value_im in zip(re, im):
                samples.write(f"{((int(value_im) & mask) << width) | (int(value_re) & mask):010x}\n")
    (out / "subband_issued.hex").write_text("".join(f"{s:02x}\n" for s in issued))
    print(f"{frames} PFB frames, {len(jobs)} jobs")


if __name__ == "__main__":
    main()
