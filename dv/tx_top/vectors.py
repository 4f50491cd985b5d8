#!/usr/bin/env python3
# =============================================================================
# vectors.py : plans, symbol seeds and expected output of the transmitter tests
# =============================================================================

import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from gdc_model import tx_filters, tx_params, tx_spectrum, tx_top  # noqa: E402
from gdc_model.tx_modulator import Block  # noqa: E402
from gdc_model.tx_params import (MOD_8PSK, MOD_BPSK, MOD_DQPSK, MOD_PI4QPSK,  # noqa: E402
                                 MOD_QPSK, UNITY_GAIN, UNITY_SCALE, TxEntry, rate_step)

MASK32 = 0xFFFF_FFFF

PFB_FRAME_CLOCKS = 960
FRAME_CLOCKS     = 512 * PFB_FRAME_CLOCKS
HOST_DELAY       = FRAME_CLOCKS // 10

# Extra PFB frames written after the checked ones, for the bank's run-ahead
RUN_AHEAD = 5

# No job may issue in this many PFB frames either side of the end of a phase
QUIET_BEFORE = 2
QUIET_AFTER  = 8

# A STATUS and event read in mid-run sees no job within this many PFB frames,
# which covers the bank's run-ahead and a job's latency
PROBE_GUARD = 10


# -----------------------------------------------------------------------------
# Symbol blocks, the same mix as the testbench
# -----------------------------------------------------------------------------

def mix32(value):
    h = value & MASK32
    h ^= h >> 16
    h = (h * 0x85EB_CA6B) & MASK32
    h ^= h >> 13
    h = (h * 0xC2B2_AE35) & MASK32
    h ^= h >> 16
    return h


def block_part(seed, channel, sequence, part):
    key = (channel * 0x9E37_79B1 + sequence * 0x7FEB_352D + part) & MASK32
    return mix32(seed ^ mix32(key))


def block_symbols(seed, channel, sequence):
    return block_part(seed, channel, sequence, 1) | (block_part(seed, channel, sequence, 2) & 0xFFFF) << 32


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

def build_params(name=None):
    """Transmitter constants of the build that tb.f compiles."""
    if name is None:
        text = (ROOT / "dv" / "tx_top" / "tb.f").read_text()
        name = "reduced" if "GDC_REDUCED" in text or "gdc_tx_reduced.f" in text else "full"
    if name == "reduced":
        return tx_params.make(SUBBANDS=32, CHANNELS=256)
    return tx_params.TX


def rev(subband, p):
    return tx_spectrum.subband_slot(subband, p)


def test_profiles(p):
    """Eight different profiles, so that a channel that reads the wrong one
    shows. Profile 0 is flat at unity, 1 to 6 taper towards the band edges
    over different widths, and 7 is flat with every fourth bin negated."""
    unity = 1 << p.TX_PLACE_SHIFT
    offset = np.arange(p.TX_PROFILE_BINS) - p.TX_PROFILE_BINS // 2
    shapes = [np.ones(p.TX_PROFILE_BINS)]
    for width in (60, 52, 44, 36, 28, 20):
        edge = np.clip((np.abs(offset) - width) / (64 - width), 0.0, 1.0)
        shapes.append(np.cos(0.5 * np.pi * edge) ** 2)
    shapes.append(np.where(offset % 4 == 0, -1.0, 1.0))
    return np.array([np.floor(unity * shape + 0.5) for shape in shapes], dtype=np.int64)


# -----------------------------------------------------------------------------
# Test definitions
# -----------------------------------------------------------------------------

@dataclass
class Phase:
    entries: list
    seed: int
    blocks_after_start: int = 2
    reset_sample: int = -1


@dataclass
class Test:
    name: str
    phases: list = field(default_factory=list)
    consumer: int = 0
    request_ready: int = 100
    record_gap: int = 25
    host_delay: int = HOST_DELAY
    out_scale: int = UNITY_SCALE


def entry(p, channel, subband, bin_offset, baud, mod, fine_freq=0, profile=0, gain=UNITY_GAIN):
    return TxEntry(channel=channel % p.CHANNELS, mod=mod, subband=subband % p.SUBBANDS,
                   bin_offset=bin_offset, fine_freq=fine_freq & 0xFFFF, profile=profile, gain=gain,
                   rate_step=rate_step(baud, p))


def basic_plan(p):
    return [
        entry(p, 5, 32, 0, 25000, MOD_QPSK),
        entry(p, 6, 32, 100, 25000, MOD_QPSK, fine_freq=0x0040),
        entry(p, 40, 16, -200, 25000, MOD_QPSK, fine_freq=-0x0100),
        entry(p, 201, 160, 36, 25000, MOD_QPSK, gain=0x3000),
    ]


# Every modulation, 6.25 to 25 kbaud, odd sub-bands and bin offsets, and
# windows that wrap past bin 0
def mixed_plan(p):
    return [
        entry(p, 3, 32, 3, 6250, MOD_BPSK, fine_freq=0x0123, profile=4),
        entry(p, 17, 129, -37, 25000, MOD_QPSK, profile=0, gain=0x3000),
        entry(p, 129, 129, 45, 12500, MOD_8PSK, profile=2, fine_freq=0x0200),
        entry(p, 130, 65, -5, 18750, MOD_PI4QPSK, fine_freq=-0x0200, profile=1),
        entry(p, 211, 16, 511, 25000, MOD_DQPSK, profile=7),
        entry(p, 1022, 16, -301, 9600, MOD_QPSK, profile=6, gain=0x5000),
        entry(p, 1500, 1, 0, 25000, MOD_BPSK, profile=1),
        entry(p, 2047, 65, 64, 6250, MOD_8PSK, profile=5, fine_freq=0x07FF),
        entry(p, 700, 1, -512, 12500, MOD_DQPSK, profile=3),
    ]


def tests(p):
    basic = basic_plan(p)
    mixed = mixed_plan(p)
    # The reset lands just after the jobs of frame 2 issue, while their records
    # are on the way
    reset_sample = 128 * (1024 + 20)
    return [
        Test("basic", [Phase(basic, seed=0x1001)]),
        Test("mixed", [Phase(mixed, seed=0x2002, blocks_after_start=3)], out_scale=0x1600),
        Test("jitter", [Phase(mixed, seed=0x3003, blocks_after_start=3)], consumer=1,
             request_ready=60, record_gap=50, out_scale=0x0C00),
        Test("reset_mid", [Phase(basic, seed=0x4004, reset_sample=reset_sample),
                           Phase(basic, seed=0x4005, blocks_after_start=2)]),
        Test("registers", []),
    ]


# -----------------------------------------------------------------------------
# Transmitter run against the model
# -----------------------------------------------------------------------------

# Blocks that the host holds for each channel, far more than a run requests
HOST_BLOCKS = 64

EVENT_CODES = {"burst_start": 1, "underrun": 4, "burst_end": 5, "subband_overrun": 7}


@dataclass
class Run:
    samples: np.ndarray
    clips: np.ndarray
    requests: list
    events: list
    jobs: list
    underruns: int


def first_frame(subband, p):
    """Frame of a sub-band's first block after RUN, whose job restarts its channels."""
    return 0 if rev(subband, p) >= p.TX_LEAD else 1


def issue_frame(subband, n, p):
    return tx_top.issue_pfb_frame(n, rev(subband, p), p)


def checked_frames(phase, p):
    """PFB frames that cover the wanted blocks after every burst start, and end
    where no job issues."""
    last = 0
    for item in phase.entries:
        start = first_frame(item.subband, p) + 1
        end = start + phase.blocks_after_start
        last = max(last, tx_top.first_read(item.subband, end, p))
    issues = sorted({issue_frame(item.subband, n, p) for item in phase.entries
                     for n in range(0, last // p.TX_FRAME_PFB_FRAMES + 3)})
    frames = last
    while any(frames - QUIET_BEFORE <= issue <= frames + QUIET_AFTER for issue in issues):
        frames += 1
    return frames


def probe_frame(phase, frames, p):
    """A PFB frame in frame 2 at which no job is near, or -1."""
    issues = {issue_frame(item.subband, n, p) for item in phase.entries
              for n in range(0, frames // p.TX_FRAME_PFB_FRAMES + 2)}
    for frame in range(2 * p.TX_FRAME_PFB_FRAMES + 64, frames - 4 * PROBE_GUARD):
        if not any(frame - PROBE_GUARD <= issue <= frame + PROBE_GUARD for issue in issues):
            return frame
    return -1


def event_word(kind, channel_or_subband, frame):
    code = EVENT_CODES[kind]
    if kind == "underrun":
        return code << 28 | channel_or_subband
    if kind == "subband_overrun":
        return code << 28 | (frame & 0xFF) << 8 | channel_or_subband
    return code << 28 | (frame & 0xFF) << 16 | channel_or_subband


def status_words(jobs, p, before):
    """STATUS of each channel after its last job that issues before a PFB frame.

    A block requested by a job is in the queue from the channel's next job on,
    as the model's host has it, so the level after a job counts the blocks of
    the new window that were requested before it.
    """
    status = {}
    state = {}
    for pfb, job in jobs:
        if pfb >= before:
            continue
        ch = state.setdefault(job.channel, dict(generation=0, running=False, start=0, underruns=0,
                                                requested=0, base=0))
        if job.restart:
            ch.update(generation=(ch["generation"] + 1) % 16, running=False, start=0, underruns=0,
                      base=ch["requested"])
        for kind in job.events:
            if kind == "burst_start":
                ch.update(running=True, start=job.frame & 0xFF)
            elif kind == "burst_end":
                ch["running"] = False
        ch["underruns"] = min(ch["underruns"] + job.underruns, 0xFFFF)
        ch["base"] += job.advance
        level = min(max(ch["requested"] - ch["base"], 0), p.TX_WINDOW_BLOCKS)
        ch["requested"] = ch["base"] + p.TX_WINDOW_BLOCKS
        word0 = int(ch["running"]) | level << 8 | ch["underruns"] << 16
        word1 = ch["start"] << 16 | ch["generation"] << 24
        status[job.channel] = (word0, word1)
    return status


def transmit(phase, pulse, profiles, prototype, scale, frames, p):
    """Output samples, requests, events and final status of a run from CTRL.RUN.

    The host answers every request before the channel's next job, which a
    delay of a tenth of a frame always meets.
    """
    blocks = {item.channel: {q: Block.from_word(block_symbols(phase.seed, item.channel, q))
                             for q in range(HOST_BLOCKS)} for item in phase.entries}
    result = tx_top.simulate(phase.entries, profiles, pulse, prototype, blocks, frames + RUN_AHEAD,
                             scale, delay=1, p=p)
    samples = (result.im & 0xFFFF) << 16 | (result.re & 0xFFFF)

    requests = [(r.pfb_frame, r.channel, r.generation, r.sequence) for r in result.requests]
    assert all(r.sequence < HOST_BLOCKS for r in result.requests)
    events = [(pfb, event_word(kind, number, frame)) for pfb, kind, number, frame in result.events]

    # Issue PFB frame of each job, from the jobs' sub-band and frame
    jobs = [(issue_frame(job.subband, job.frame, p), job) for job in result.jobs]
    underruns = sum(job.underruns for job in result.jobs
                    if issue_frame(job.subband, job.frame, p) < frames)
    return Run(samples, np.asarray(result.clip, dtype=bool), requests, events, jobs, underruns)


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def write_list(path, values, form="{}"):
    path.write_text("".join(form.format(int(value)) + "\n" for value in values))


def write_test(test, folder, tables, p):
    pulse, profiles, prototype = tables
    folder.mkdir(parents=True, exist_ok=True)
    config = dict(subbands=p.SUBBANDS, channels=p.CHANNELS, phases=len(test.phases),
                  consumer=test.consumer, request_ready=test.request_ready,
                  record_gap=test.record_gap, host_delay=test.host_delay, out_scale=test.out_scale)
    write_list(folder / "pulse.txt", pulse)
    write_list(folder / "profiles.txt", np.asarray(profiles).reshape(-1))
    write_list(folder / "coef.txt", prototype)

    for number, phase in enumerate(test.phases):
        frames = checked_frames(phase, p)
        run = transmit(phase, pulse, profiles, prototype, test.out_scale, frames, p)
        checked = frames * p.TX_PFB_FRAME
        if phase.reset_sample >= 0:
            checked = min(checked, phase.reset_sample)
        config[f"samples_{number}"] = checked
        config[f"seed_{number}"] = phase.seed
        config[f"reset_sample_{number}"] = phase.reset_sample
        config[f"clips_low_{number}"] = int(np.count_nonzero(run.clips[:frames * p.TX_PFB_FRAME]))
        config[f"clips_high_{number}"] = int(np.count_nonzero(run.clips))

        # The testbench expects the model's events, which hold no clip event
        if np.any(run.clips):
            raise SystemExit(f"{test.name}: phase {number} clips, which the event checks do not cover")
        config[f"underruns_{number}"] = run.underruns
        probe = probe_frame(phase, frames, p) if phase.reset_sample < 0 else -1
        config[f"probe_{number}"] = probe

        with open(folder / f"channels_{number}.txt", "w") as handle:
            for item in phase.entries:
                handle.write(f"{item.channel} {int(item.enable)} {item.mod} {item.subband} "
                             f"{item.bin_offset} {signed16(item.fine_freq)} {item.profile} "
                             f"{item.gain} {item.rate_step}\n")
        with open(folder / f"samples_{number}.txt", "w") as handle:
            for word, clip in zip(run.samples[:checked], run.clips[:checked]):
                handle.write(f"{int(word):08x} {int(clip)}\n")

        # Requests, events and status of jobs that issue before the end of the phase
        with open(folder / f"requests_{number}.txt", "w") as handle:
            for issue, channel, generation, sequence in run.requests:
                if issue < frames:
                    handle.write(f"{channel} {generation} {sequence} {issue}\n")
        with open(folder / f"events_{number}.txt", "w") as handle:
            for issue, word in run.events:
                if issue < frames:
                    handle.write(f"{word:08x} {issue}\n")
        with open(folder / f"status_{number}.txt", "w") as handle:
            for channel, (word0, word1) in sorted(status_words(run.jobs, p, frames).items()):
                handle.write(f"{channel} {word0:08x} {word1:08x}\n")
        with open(folder / f"probe_status_{number}.txt", "w") as handle:
            for channel, (word0, word1) in sorted(status_words(run.jobs, p, max(probe, 0)).items()):
                handle.write(f"{channel} {word0:08x} {word1:08x}\n")

    with open(folder / "config.txt", "w") as handle:
        for key, value in config.items():
            handle.write(f"{key} {value}\n")


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", nargs="*", default=[])
    parser.add_argument("--build", choices=["full", "reduced"], default=None)
    args = parser.parse_args()

    p = build_params(args.build)
    tables = (tx_filters.pulse(p=p), test_profiles(p), tx_filters.prototype(p))
    out = Path(args.out)
    for test in tests(p):
        if args.test and test.name not in args.test:
            continue
        write_test(test, out / test.name, tables, p)
        print(f"{test.name}: written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
