#!/usr/bin/env python3
# =============================================================================
# vectors.py : modulator stimulus and expected job blocks
# =============================================================================

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from gdc_model import tx_modulator as modulator      # noqa: E402
from gdc_model.tx_params import TX as P              # noqa: E402
from gdc_model.tx_params import (MOD_BPSK, MOD_QPSK, MOD_8PSK,  # noqa: E402
                                 MOD_PI4QPSK, MOD_DQPSK)

SEQUENCE_MOD = 1 << P.TX_SEQUENCE_W
SYMBOL_MOD   = 1 << P.TX_SYMBOL_INDEX_W
ONE          = 1 << P.TX_TIMING_FRAC_W
RATE_MIN     = ONE >> 3
RATE_MAX     = ONE >> 1
CHANNELS     = 2048
MODS         = [MOD_BPSK, MOD_QPSK, MOD_8PSK, MOD_PI4QPSK, MOD_DQPSK]

EVENT_KIND = {modulator.EVENT_BURST_START: 1,
              modulator.EVENT_UNDERRUN:    4,
              modulator.EVENT_BURST_END:   5}

NEVER = 1 << 30


# =============================================================================
# Pulse tables
# =============================================================================

def rrc_table(rng, rolloff):
    """Root-raised-cosine pulse over 8 symbols at 64 phases, peak near 0.7."""
    t = np.arange(P.TX_PULSE_ENTRIES) / P.TX_PULSE_PHASES - 4.0
    t = t + 1e-9
    beta = rolloff
    numerator = np.sin(np.pi * t * (1 - beta)) + 4 * beta * t * np.cos(np.pi * t * (1 + beta))
    denominator = np.pi * t * (1 - (4 * beta * t) ** 2)
    h = numerator / denominator
    h *= 0.7 * (1 << (P.TX_PULSE_W - 1)) / np.max(np.abs(h))
    h += rng.normal(0, 20, len(h))
    top = (1 << (P.TX_PULSE_W - 1)) - 1
    return np.clip(np.round(h), -top - 1, top).astype(np.int64)


def random_table(rng):
    top = 1 << (P.TX_PULSE_W - 1)
    return rng.integers(-top, top, P.TX_PULSE_ENTRIES).astype(np.int64)


# =============================================================================
# Channels and their symbol streams
# =============================================================================

class Channel:
    """A channel with its window as the input unit keeps it."""

    def __init__(self, rng, number, options):
        self.rng = rng
        self.number = number
        self.options = options
        self.mod = int(rng.choice(options.get("mods", MODS)))
        self.rate = self.pick_rate()
        self.gain = self.pick_gain()
        self.fine = int(rng.integers(0, 1 << 16))
        self.state = modulator.ChannelState()
        self.jobs = 0
        self.frame = int(rng.integers(0, 256))
        self.restart_pending = True
        self.base = 0
        self.stream = {}
        self.new_window()

    def pick_rate(self):
        if "rate" in self.options:
            return self.options["rate"]
        choice = self.rng.random()
        if choice < 0.15:
            return RATE_MIN
        if choice < 0.3:
            return RATE_MAX
        return int(self.rng.integers(RATE_MIN, RATE_MAX + 1))

    def pick_gain(self):
        if self.options.get("full_gain"):
            return int(self.rng.choice([65535, 49152, int(self.rng.integers(0, 1 << 16))]))
        return int(self.rng.integers(8000, 20000))

    def new_window(self):
        # Windows near the top of the sequence range wrap the symbol index
        if self.rng.random() < 0.3:
            self.base = int(SEQUENCE_MOD - self.rng.integers(1, 6))
        else:
            self.base = int(self.rng.integers(0, SEQUENCE_MOD))
        self.stream = {}
        self.burst_first = True

    def block(self, sequence):
        if sequence not in self.stream:
            options = self.options
            rng = self.rng
            symbols = tuple(int(v) for v in rng.integers(0, 8, 16))
            end = rng.random() < options.get("end_rate", 0.12)
            arrival = 0
            if self.burst_first:
                arrival = self.jobs + int(rng.integers(0, options.get("idle", 3) + 1))
            elif rng.random() < options.get("missing", 0.0):
                arrival = NEVER
            elif rng.random() < options.get("late", 0.0):
                arrival = self.jobs + int(rng.integers(1, 4))
            self.burst_first = end
            self.stream[sequence] = [modulator.Block(symbols, end), arrival]
        return self.stream[sequence]

    def fetch(self):
        blocks = []
        for entry in range(P.TX_FETCH_BLOCKS):
            block, arrival = self.block((self.base + entry) % SEQUENCE_MOD)
            blocks.append(block if arrival <= self.jobs else None)
        return blocks

    def drop_late(self, blocks, result, was_running):
        """A block absent while one of its symbols was due never arrives."""
        if not (was_running or result.state.running or result.advance):
            return
        end_whole = (result.state.timing >> P.TX_TIMING_FRAC_W) % SYMBOL_MOD
        for entry, block in enumerate(blocks):
            if block is None:
                first = (16 * (self.base + entry)) % SYMBOL_MOD
                if (end_whole - first) % SYMBOL_MOD < SYMBOL_MOD // 2:
                    self.stream[(self.base + entry) % SEQUENCE_MOD][1] = NEVER


class Job:
    def __init__(self, channel, desc, base, blocks, gap):
        self.channel = channel
        self.desc = desc
        self.base = base
        self.blocks = blocks
        self.gap = gap
        self.truncate = False
        self.subband = 0
        self.spectrum = 0
        self.bin_offset = 0
        self.profile = 0
        self.result = None


def make_job(rng, channel, pulse, gap):
    restart = channel.restart_pending
    channel.restart_pending = False
    if restart and not channel.options.get("fixed_mod") and channel.rng.random() < 0.5:
        channel.mod = int(rng.choice(channel.options.get("mods", MODS)))
        channel.rate = channel.pick_rate()
    desc = modulator.Descriptor(mod=channel.mod, rate_step=channel.rate, gain=channel.gain,
                                fine_freq=channel.fine, restart=restart,
                                frame=channel.frame)
    blocks = channel.fetch()
    job = Job(channel.number, desc, channel.base, blocks, gap)
    job.subband = int(rng.integers(0, 256))
    job.spectrum = int(rng.integers(0, 4))
    job.bin_offset = int(rng.integers(0, 1024))
    job.profile = int(rng.integers(0, 8))

    was_running = channel.state.running and not restart
    result = modulator.modulator_job(channel.state, desc, channel.base, blocks, pulse)
    job.result = result
    channel.drop_late(blocks, result, was_running)
    channel.state = result.state
    if result.advance:
        for sequence in range(channel.base, channel.base + result.advance):
            channel.stream.pop(sequence % SEQUENCE_MOD, None)
    channel.base = (channel.base + result.advance) % SEQUENCE_MOD
    channel.jobs += 1
    channel.frame = (channel.frame + 1) % 256
    return job


# =============================================================================
# Tests
# =============================================================================

TESTS = {
    "modes":        dict(channels=6, rounds=30, gap=0, table="rrc", fixed_mod=True),
    "underrun":     dict(channels=5, rounds=30, gap=0, table="rrc", missing=0.2, late=0.2),
    "restart":      dict(channels=4, rounds=30, gap=0, table="rrc", restart=0.1, missing=0.05),
    "gaps":         dict(channels=5, rounds=20, gap=300, table="rrc", late=0.1),
    "full_scale":   dict(channels=5, rounds=16, gap=0, table="random", full_gain=True,
                         missing=0.05),
    "reset_mid_job": dict(channels=4, rounds=16, gap=0, table="rrc", reset=True),
    "reset_mid_job_one": dict(channels=4, rounds=16, gap=0, table="rrc", reset=True),
    "pulse_access": dict(channels=4, rounds=20, gap=0, table="rrc", access=True, late=0.1),
    "random_long":  dict(channels=24, rounds=12, gap=40, table="rrc", missing=0.08,
                         late=0.1, restart=0.03, idle=6),
    "underrun_saturation": dict(channels=2, rounds=2100, gap=0, table="rrc", missing=1.0,
                                end_rate=0.0, idle=0, rate=RATE_MAX),
    "dqpsk_pi4":    dict(channels=4, rounds=30, gap=0, table="rrc", missing=0.05,
                         mods=[MOD_PI4QPSK, MOD_DQPSK]),
}


def build_jobs(name, rng):
    options = TESTS[name]
    if options["table"] == "rrc":
        pulse = rrc_table(rng, float(rng.uniform(0.2, 0.5)))
    else:
        pulse = random_table(rng)
    numbers = rng.choice(CHANNELS, size=options["channels"], replace=False)
    if name == "modes":
        numbers[:2] = [0, CHANNELS - 1]
    channels = []
    for position, number in enumerate(numbers):
        channel = Channel(rng, int(number), options)
        if name == "modes":
            channel.mod = MODS[position % len(MODS)]
        channels.append(channel)

    jobs = []
    reset_job = -1
    for round_number in range(options["rounds"]):
        for channel in rng.permutation(len(channels)):
            channel = channels[channel]
            if round_number > 0 and rng.random() < options.get("restart", 0.0):
                channel.restart_pending = True
                channel.new_window()
            gap = int(rng.integers(0, options["gap"] + 1)) if options["gap"] else 0
            if options.get("reset") and round_number == options["rounds"] // 2 and reset_job < 0:
                reset_job = len(jobs)
                gap = 400
            job = make_job(rng, channel, pulse, gap)
            if reset_job == len(jobs):
                job.truncate = True
                channel.restart_pending = True
                channel.new_window()
            jobs.append(job)
    return pulse, jobs, reset_job, options


def write_test(out, name, seed):
    rng = np.random.default_rng(seed)
    pulse, jobs, reset_job, options = build_jobs(name, rng)
    reset_delay = int(rng.integers(0, 200))
    lines = [f"{1 if options.get('access') else 0} {reset_job} {reset_delay}",
             " ".join(str(int(v)) for v in pulse), str(len(jobs))]
    expected = []
    for job in jobs:
        desc = job.desc
        present = sum(1 << e for e, b in enumerate(job.blocks) if b is not None)
        ends = sum(1 << e for e, b in enumerate(job.blocks) if b is not None and b.end_of_burst)
        words = [f"{b.word():012x}" if b is not None else "000000000000" for b in job.blocks]
        lines.append(f"{job.channel} {desc.frame} {job.subband} {job.spectrum} {job.bin_offset} "
                     f"{job.profile} {desc.fine_freq} {desc.gain} {desc.rate_step} {desc.mod} "
                     f"{int(desc.restart)} {job.base} {present} {ends} {' '.join(words)} "
                     f"{job.gap} {int(job.truncate)}")
        if job.truncate:
            continue
        result = job.result
        events = []
        for event in result.events:
            info = job.channel
            if event != modulator.EVENT_UNDERRUN:
                info |= desc.frame << 16
            events.append(f"{EVENT_KIND[event]} {info}")
        expected.append(f"{job.channel} {result.advance} {int(result.state.running)} "
                        f"{result.state.underruns} {result.state.start_frame} {result.underruns} "
                        f"{len(events)} {' '.join(events)}".rstrip())
        expected.append(" ".join(f"{int(re)} {int(im)}" for re, im in zip(result.re, result.im)))
    (out / f"{name}.stim").write_text("\n".join(lines) + "\n")
    (out / f"{name}.exp").write_text(f"{len(jobs) - (1 if reset_job >= 0 else 0)}\n"
                                     + "\n".join(expected) + "\n")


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
