#!/usr/bin/env python3
# =============================================================================
# vectors.py : spectrum select stimulus and expected windows
# =============================================================================

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from gdc_model import FULL as P                      # noqa: E402
from gdc_model import filters, front                 # noqa: E402


# =============================================================================
# Scenario building
# =============================================================================

class Scenario:
    def __init__(self, rng, profiles):
        self.rng = rng
        self.profiles = profiles
        self.spectra = []
        self.steps = []
        self.jobs = 0
        self.options = {"contiguous": 0, "accesses": 0, "gap": 0}

    def spectrum(self, subband, frame, overload=0, after=0, dropped=0, scale=1.0):
        top = (1 << (P.SPEC_W - 1)) - 1
        re = np.clip(np.round(self.rng.normal(0, scale * top / 4, P.SPEC_BINS)), -top - 1, top)
        im = np.clip(np.round(self.rng.normal(0, scale * top / 4, P.SPEC_BINS)), -top - 1, top)
        number = len(self.spectra)
        self.spectra.append((re.astype(np.int64), im.astype(np.int64), frame))
        self.steps.append(("F", number, subband, frame, overload, after, dropped, 0))
        return number

    def reset(self, delay, clocks=3):
        self.steps.append(("R", 0, delay, clocks, 0, 0, 0, 0))

    def channels(self, number, offsets, profiles=None, aborted=0):
        frame = self.spectra[number][2]
        for k, offset in enumerate(offsets):
            profile = profiles[k] if profiles is not None else int(self.rng.integers(P.PROFILES))
            last = int(k == len(offsets) - 1)
            channel = int(self.rng.integers(P.CHANNELS))
            self.steps.append(("C", number, channel, int(offset), profile, frame, last,
                               int(k >= len(offsets) - aborted)))
            self.jobs += 1


def random_profiles(rng):
    top = (1 << (P.PROFILE_COEF_W - 1)) - 1
    table = rng.integers(-top - 1, top + 1, size=(P.PROFILES, P.PROFILE_BINS))
    table[0, :4] = [-top - 1, top, -top - 1, 0]
    return table


def scenario(name, rng):
    if name in ("wrap_and_shift", "every_profile", "saturation"):
        profiles = random_profiles(rng)
    else:
        profiles = filters.profiles()
    s = Scenario(rng, profiles)

    if name == "wrap_and_shift":
        for frame in (6, 7):
            number = s.spectrum(subband=3, frame=frame)
            s.channels(number, [0, 1, -1, 2, 63, 64, -64, -65, 511, -512, 510, -511, 450, -450, 7, -8])
    elif name == "every_profile":
        number = s.spectrum(subband=9, frame=33)
        s.channels(number, [5 * k - 17 for k in range(P.PROFILES)], profiles=list(range(P.PROFILES)))
        number = s.spectrum(subband=10, frame=34)
        s.channels(number, [-3 * k + 100 for k in range(P.PROFILES)],
                   profiles=list(reversed(range(P.PROFILES))))
    elif name == "job_lists":
        for count, frame in ((1, 0), (2, 1), (5, 2), (16, 3), (3, 255)):
            number = s.spectrum(subband=count, frame=frame, overload=frame & 1)
            s.channels(number, rng.integers(-512, 512, size=count))
    elif name == "back_to_back":
        s.options["contiguous"] = 1
        for frame in (11, 12):
            number = s.spectrum(subband=20 + frame, frame=frame)
            s.channels(number, rng.integers(-512, 512, size=12))
    elif name == "pool_full":
        numbers = [s.spectrum(subband=40 + k, frame=k) for k in range(4)]
        s.spectrum(subband=99, frame=4, dropped=1)
        for number in numbers:
            s.channels(number, rng.integers(-512, 512, size=2))
        number = s.spectrum(subband=77, frame=5, after=s.jobs)
        s.channels(number, rng.integers(-512, 512, size=3))
    elif name == "saturation":
        number = s.spectrum(subband=1, frame=9, scale=8.0)
        s.channels(number, [0, 1, -1, 33], profiles=[0, 0, 0, 0])
    elif name == "profile_access":
        s.options["accesses"] = 1
        s.options["gap"] = 60
        for frame in (20, 21, 22):
            number = s.spectrum(subband=frame, frame=frame)
            s.channels(number, rng.integers(-512, 512, size=4))
    elif name == "access_during_jobs":
        s.options["contiguous"] = 1
        s.options["accesses"] = 2
        numbers = [s.spectrum(subband=100 + k, frame=40 + k) for k in range(4)]
        for number in numbers:
            s.channels(number, rng.integers(-512, 512, size=50))
    elif name in ("reset_mid_traffic", "reset_one"):
        number = s.spectrum(subband=5, frame=1)
        s.channels(number, [3, -7, 11], aborted=2)
        s.reset(64, clocks=1 if name == "reset_one" else 3)
        numbers = [s.spectrum(subband=60 + k, frame=k) for k in range(4)]
        s.spectrum(subband=98, frame=4, dropped=1)
        for number in numbers:
            s.channels(number, rng.integers(-512, 512, size=2))
    elif name == "random_lists":
        ends = []
        for k in range(8):
            after = ends[k - 3] if k >= 3 else 0
            number = s.spectrum(subband=int(rng.integers(P.SUBBANDS)), frame=int(rng.integers(256)),
                                overload=int(rng.integers(2)), after=after)
            s.channels(number, rng.integers(-512, 512, size=int(rng.integers(1, 17))))
            ends.append(s.jobs)
    else:
        raise ValueError(name)
    return s


# =============================================================================
# Expected windows
# =============================================================================

def write_test(out, name, seed):
    rng = np.random.default_rng(seed)
    s = scenario(name, rng)
    lines = [f"{s.options['contiguous']} {s.options['accesses']} {s.options['gap']}"]
    lines += [" ".join(str(int(v) & 0xFFFF) for v in row) for row in s.profiles]
    lines.append(str(len(s.spectra)))
    for re, im, _ in s.spectra:
        lines += [f"{int(a)} {int(b)}" for a, b in zip(re, im)]
    lines.append(str(len(s.steps)))
    expected = []
    for step in s.steps:
        lines.append(" ".join(str(v) for v in step))
        if step[0] == "C" and step[7] == 0:
            _, number, _, offset, profile, frame, _, _ = step
            re, im, _ = s.spectra[number]
            x_re, x_im = front.window(re[None, :], im[None, :], offset, s.profiles[profile][None, :],
                                      frame)
            expected += [f"{int(a)} {int(b)}" for a, b in zip(x_re[0], x_im[0])]
    (out / f"{name}.stim").write_text("\n".join(lines) + "\n")
    (out / f"{name}.exp").write_text(f"{len(expected)}\n" + "\n".join(expected) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for line in pathlib.Path(__file__).with_name("tests.txt").read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            write_test(out, words[0], int(words[1]))


if __name__ == "__main__":
    main()
