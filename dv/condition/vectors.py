#!/usr/bin/env python3
# =============================================================================
# vectors.py : conditioning unit stimulus and expected samples
# =============================================================================

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from gdc_model import FULL as P                      # noqa: E402
from gdc_model import condition                      # noqa: E402

BEATS = P.COND_CTX_BEATS
SLOTS = 16
MF_POINTS = 128


# =============================================================================
# Context layout
# =============================================================================

def history_slots(history):
    """The 16 kept inputs of one stage, newest last in the model's array."""
    newest = len(history) - 1
    odd = [history[newest - 2 * j] for j in range(11)]
    even = [history[newest - 1 - 2 * j] for j in range(5)]
    return odd + even


def context_words(state):
    bits = int(state.phase) & ((1 << P.NCO_PHASE_W) - 1)
    mask = (1 << P.COND_W) - 1
    for stage in range(2):
        re = history_slots(state.history_re[stage])
        im = history_slots(state.history_im[stage])
        for slot in range(SLOTS):
            sample = (int(re[slot]) & mask) | ((int(im[slot]) & mask) << P.COND_W)
            bits |= sample << (64 + 48 * (SLOTS * stage + slot))
    return [(bits >> (64 * beat)) & ((1 << 64) - 1) for beat in range(BEATS)]


# =============================================================================
# Tests
# =============================================================================

class Job:
    def __init__(self, channel, fine_freq, halfbands, restart, samples, truncate=False):
        self.channel = channel
        self.fine_freq = fine_freq & 0xFFFF
        self.halfbands = halfbands
        self.restart = restart
        self.re, self.im = samples
        self.truncate = truncate


def noise(rng, level):
    top = (1 << (P.MF_W - 1)) - 1
    re = np.clip(np.round(rng.normal(0, level, MF_POINTS)), -top - 1, top).astype(np.int64)
    im = np.clip(np.round(rng.normal(0, level, MF_POINTS)), -top - 1, top).astype(np.int64)
    return re, im


def tone(rng, level, cycles_per_sample):
    t = np.arange(MF_POINTS)
    phase = rng.uniform(0, 2 * np.pi)
    re = np.round(level * np.cos(2 * np.pi * cycles_per_sample * t + phase)).astype(np.int64)
    im = np.round(level * np.sin(2 * np.pi * cycles_per_sample * t + phase)).astype(np.int64)
    return re, im


def interleaved(rng, channels, rounds, level=2.0e5):
    jobs = []
    for round_number in range(rounds):
        for channel, fine_freq, halfbands in channels:
            jobs.append(Job(channel, fine_freq, halfbands, round_number == 0, noise(rng, level)))
    return jobs


def test_jobs(name, rng):
    if name == "interleave":
        channels = [(5, 0x01A2, 0), (117, -0x0C31, 1), (2047, 0x7FFF, 2), (0, -0x8000, 2),
                    (64, 0x0000, 1), (1000, 0x2345, 0)]
        return interleaved(rng, channels, 4), {}
    if name == "halfband_tone":
        jobs = []
        for round_number in range(6):
            for channel, freq, halfbands in ((3, 0x0400, 1), (4, -0x0400, 2)):
                sample = tone(rng, 3.0e6, freq * 4 / (1 << 24))
                jobs.append(Job(channel, freq, halfbands, round_number == 0, sample))
        return jobs, {}
    if name == "restart":
        jobs = interleaved(rng, [(10, 0x1111, 2), (11, -0x2222, 1), (12, 0x3333, 0)], 3)
        jobs[4].restart = True
        jobs[6].restart = True
        return jobs, {}
    if name == "full_scale":
        top = (1 << (P.MF_W - 1)) - 1
        jobs = []
        for round_number in range(3):
            for channel, halfbands in ((20, 0), (21, 1), (22, 2)):
                sign = rng.choice([-1, 1], size=(2, MF_POINTS))
                jobs.append(Job(channel, 0x1000 * (channel - 19), halfbands, round_number == 0,
                                (sign[0] * top, sign[1] * top)))
        return jobs, {}
    if name == "three_halfbands":
        return interleaved(rng, [(30, 0x0777, 3), (31, -0x0777, 2)], 3), {}
    if name == "gaps_fast_load":
        return interleaved(rng, [(40, 0x0100, 1), (41, 0x0200, 2), (42, -0x0300, 0)], 3), \
            {"latency": 1, "gap": 40, "ready": 100}
    if name in ("reset_mid_job", "reset_one"):
        jobs = interleaved(rng, [(50, 0x0123, 2), (51, -0x0456, 1)], 2)
        jobs[3].truncate = True
        after = interleaved(rng, [(50, 0x0123, 2), (51, -0x0456, 1)], 2)
        return jobs + after, {}
    if name == "random_channels":
        channels = [(int(c), int(rng.integers(-0x8000, 0x8000)), int(rng.integers(0, 4)))
                    for c in rng.choice(P.CHANNELS, size=12, replace=False)]
        jobs = []
        for round_number in range(6):
            for channel, fine_freq, halfbands in rng.permutation(channels).tolist():
                level = float(rng.choice([1.0e3, 1.0e5, 4.0e6]))
                jobs.append(Job(channel, fine_freq, halfbands, round_number == 0, noise(rng, level)))
        return jobs, {"gap": 3, "ready": 35}
    raise ValueError(name)


# =============================================================================
# Expected values
# =============================================================================

def write_test(out, name, seed):
    rng = np.random.default_rng(seed)
    jobs, options = test_jobs(name, rng)
    states = {}
    expected = []
    for job in jobs:
        if job.truncate:
            continue
        state = states.setdefault(job.channel, condition.ConditionState())
        first = P.MF_FIRST
        x_re = job.re[first:first + P.MF_SAMPLES]
        x_im = job.im[first:first + P.MF_SAMPLES]
        w_re, w_im = condition.condition_job(state, x_re, x_im, job.fine_freq, job.halfbands,
                                             job.restart)
        for index, (re, im) in enumerate(zip(w_re, w_im)):
            expected.append(f"{job.channel} {index} {int(re)} {int(im)}")

    lines = [f"{options.get('latency', P.COND_LOAD_LATENCY_MAX)} {options.get('gap', 0)} "
             f"{options.get('ready', 50)}", str(len(jobs))]
    for job in jobs:
        lines.append(f"{job.channel} {job.fine_freq} {job.halfbands} {int(job.restart)} "
                     f"{int(job.truncate)}")
        lines += [f"{int(re)} {int(im)}" for re, im in zip(job.re, job.im)]
    (out / f"{name}.stim").write_text("\n".join(lines) + "\n")
    (out / f"{name}.exp").write_text(f"{len(expected)}\n" + "\n".join(expected) + "\n")

    contexts = [f"{len(states)}"]
    for channel, state in sorted(states.items()):
        contexts += [f"{channel} {beat} {word:016x}" for beat, word in enumerate(context_words(state))]
    (out / f"{name}.ctx").write_text("\n".join(contexts) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    tests = pathlib.Path(__file__).with_name("tests.txt").read_text().split("\n")
    for line in tests:
        words = line.split()
        if words and not words[0].startswith("#"):
            write_test(out, words[0], int(words[1]))


if __name__ == "__main__":
    main()
