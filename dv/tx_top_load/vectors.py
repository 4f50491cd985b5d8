#!/usr/bin/env python3
# =============================================================================
# vectors.py : stimulus and expectations of the transmitter load tests
# =============================================================================

import argparse
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from gdc_model import tx_filters, tx_params, tx_spectrum, tx_top, tx_twin  # noqa: E402
from gdc_model.tx_bank import synthesize  # noqa: E402
from gdc_model.tx_modulator import Block  # noqa: E402
from gdc_model.tx_params import (MOD_8PSK, MOD_BPSK, MOD_DQPSK, MOD_PI4QPSK,  # noqa: E402
                                 MOD_QPSK, UNITY_GAIN, UNITY_SCALE, TxEntry, rate_step)

MASK32           = 0xFFFF_FFFF
PFB_FRAME_CLOCKS = 960
FRAME_CLOCKS     = 512 * PFB_FRAME_CLOCKS
FULL_SCALE       = 32767.0

# Host delays: the bound of the Transmitter Ports and Registers, section 3.3,
# and a tenth of it for the requests of the restart jobs (see the README)
HOST_DELAY      = FRAME_CLOCKS
HOST_DELAY_FILL = FRAME_CLOCKS // 10

# PFB frames after the last checked one that the model still makes, for the
# bank's run-ahead (4 PFB frames of FIFO) and the issue lead (32 PFB frames)
RUN_AHEAD = 40

# Throughput: four frames after every burst has started
LOAD_FIRST_FRAME = 3
LOAD_FRAMES      = 4

# Measured span of the signal tests. A burst's first block carries the
# channel in its second half only, so the span starts once every channel's
# second block is read and the bank history has filled.
MEASURE_FIRST  = 1344
MEASURE_FRAMES = 512

GUARD         = 12.5e3
PURITY_TARGET = 75.0
ERROR_TARGET  = 55.0

PURITY_OFFSETS = (-256, -255, -128, -37, 0, 41, 255, 256)
PURITY_PHASES  = 2
MODULATIONS    = (MOD_BPSK, MOD_QPSK, MOD_8PSK, MOD_PI4QPSK, MOD_DQPSK)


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


def rev(subband, p):
    return tx_spectrum.subband_slot(subband, p)


# -----------------------------------------------------------------------------
# Build and tables
# -----------------------------------------------------------------------------

def build_params(name=None):
    if name is None:
        text = (ROOT / "dv" / "tx_top_load" / "tb.f").read_text()
        name = "reduced" if "GDC_REDUCED" in text or "gdc_tx_reduced.f" in text else "full"
    if name == "reduced":
        return tx_params.make(SUBBANDS=32, CHANNELS=256)
    return tx_params.TX


def tables(p):
    """Pulse, profiles and prototype. Profiles 0 to 2 are the lowpass profiles
    of 25, 12.5 and 6.25 kbaud, and the rest are flat."""
    profiles = tx_filters.quantize(tx_filters.rate_profiles(p), p.TX_PROFILE_COEF_W)
    return tx_filters.pulse(p=p), profiles.astype(np.int64), tx_filters.prototype(p)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@dataclass
class Phase:
    entries: list
    seed: int
    out_scale: int = UNITY_SCALE
    levels: dict = field(default_factory=dict)


@dataclass
class Test:
    name: str
    kind: str
    phases: list
    consumer: int = 0
    record_gap: int = 25
    load_first: int = LOAD_FIRST_FRAME
    load_frames: int = LOAD_FRAMES


def entry(p, channel, subband, bin_offset, mod, baud=25000, fine_freq=0, profile=0, gain=UNITY_GAIN):
    return TxEntry(channel=channel, mod=mod, subband=subband % p.SUBBANDS, bin_offset=bin_offset,
                   fine_freq=fine_freq & 0xFFFF, profile=profile, gain=gain,
                   rate_step=rate_step(baud, p))


def load_plan(p):
    """Eight channels of 25 kbaud in every sub-band on a 64-bin (25 kHz) raster,
    with every modulation, the three lowpass and two flat profiles, gains of
    -16 to -10 dB and small fine frequencies."""
    rng = np.random.default_rng(0x10AD)
    plan = []
    per_subband = p.CHANNELS // p.SUBBANDS
    for channel in range(p.CHANNELS):
        subband, position = divmod(channel, per_subband)
        offset = -224 + 64 * position
        gain = int(rng.integers(0x0A00, 0x1400))
        fine = int(rng.integers(-64, 65)) if channel % 3 == 0 else 0
        plan.append(entry(p, channel, subband, offset, MODULATIONS[channel % 5], fine_freq=fine,
                          profile=channel % 5, gain=gain))
    return plan


def raster_plan(p):
    """The 6.25 kHz raster: 32 channels of 6.25 kbaud in each of sub-bands 64 to
    127, 16 bins apart, every modulation and gains of -16 to -10 dB."""
    rng = np.random.default_rng(0x6250)
    plan = []
    for channel in range(p.CHANNELS):
        subband, position = divmod(channel, 32)
        gain = int(rng.integers(0x0A00, 0x1400))
        plan.append(entry(p, channel, 64 + subband % 64, 16 * position - 248,
                          MODULATIONS[channel % 5], baud=6250, profile=2, gain=gain))
    return plan


def purity_phases(p):
    """64 positions in 2 phases of 32 channels.

    Group k holds sub-bands 32 j - k, so sub-bands 0, 255, 128 and 127 (the
    centre and both ends of the output band) are all among them, and each
    group takes every bin offset once. Groups 0 to 3 run in the first phase
    and groups 4 to 7 in the second.
    """
    group = p.SUBBANDS // 8
    phases = []
    for number in range(PURITY_PHASES):
        entries = []
        for k in range(number * 8 // PURITY_PHASES, (number + 1) * 8 // PURITY_PHASES):
            for j in range(8):
                subband = (group * j - k) % p.SUBBANDS
                offset = PURITY_OFFSETS[(j + k) % 8]
                entries.append(entry(p, 8 * k + j, subband, offset, MOD_QPSK, profile=0))
        phases.append(Phase(entries, seed=0x5000 + number))
    return phases


def accuracy_phases(p, tables_):
    """Channels at -6 to -50 dBFS in three phases, set by OUT_SCALE and the gain.

    A channel alone at unity gain and scale is near -26 dBFS, and gains above
    about 2.5 saturate the modulator for the modulations with points on the
    axes, so the loud channels take their level from OUT_SCALE.
    """
    specs = [
        (0x4000, [(7, 5, -100, MOD_QPSK, 0x0123, -6.0), (300, 70, 37, MOD_8PSK, -0x0040, -20.0),
                  (1500, 140, -211, MOD_DQPSK, 0, -40.0)]),
        (0x2000, [(44, 9, 150, MOD_PI4QPSK, -0x0200, -12.0), (1023, 101, -3, MOD_BPSK, 0x0071, -30.0),
                  (2047, 200, 255, MOD_QPSK, 0, -50.0)]),
        (0x0800, [(512, 33, -64, MOD_QPSK, 0x0010, -35.0), (1800, 230, 100, MOD_8PSK, 0, -50.0)]),
    ]
    phases = []
    for number, (scale, channels) in enumerate(specs):
        entries, levels = [], {}
        for channel, subband, offset, mod, fine, level in channels:
            item = entry(p, channel % p.CHANNELS, subband, offset, mod, fine_freq=fine, profile=0)
            unity = unity_level(item, tables_, p)
            gain = UNITY_GAIN * 10 ** ((level - unity) / 20) * UNITY_SCALE / scale
            gain = int(min(round(gain), (1 << p.TX_GAIN_W) - 1))
            entries.append(TxEntry(**{**item.__dict__, "gain": gain}))
            levels[item.channel] = level
        phases.append(Phase(entries, seed=0x6000 + number, out_scale=scale, levels=levels))
    return phases


def unity_level(item, tables_, p):
    """Level in dBFS of a channel alone at unity gain and scale, from the twin."""
    pulse, profiles, prototype = tables_
    run = transmit(Phase([item], seed=0x77), pulse, profiles, prototype, UNITY_SCALE,
                   MEASURE_FIRST + MEASURE_FRAMES, p, twin=True)
    x = measured(run.re + 1j * run.im, p)
    return 10 * np.log10(np.mean(np.abs(x) ** 2) / FULL_SCALE ** 2)


def tests(p, tables_):
    plan = load_plan(p)
    return [
        Test("throughput", "load", [Phase(plan, seed=0x7001, out_scale=0x0600)]),
        Test("throughput_jitter", "load", [Phase(plan, seed=0x7001, out_scale=0x0600)], consumer=1),
        Test("raster", "load", [Phase(raster_plan(p), seed=0x7003, out_scale=0x0600)],
             load_first=3, load_frames=2),
        Test("purity", "purity", purity_phases(p)),
        Test("accuracy", "accuracy", lambda: accuracy_phases(p, tables_)),
    ]


# -----------------------------------------------------------------------------
# Model runs
# -----------------------------------------------------------------------------

class CountingTransmitter(tx_top.Transmitter):
    """The bit-exact model, noting the timing of every job before and after."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.timings = []

    def modulate(self, state, desc, base, blocks):
        before = int(state.timing) if state.running and not desc.restart else None
        job = super().modulate(state, desc, base, blocks)
        self.timings.append((before, int(job.state.timing), bool(job.state.running)))
        return job


class MeasuredTransmitter(tx_top.Transmitter):
    """The bit-exact model with the bank run only over the measured span and
    the history that its first frame reads. The samples before the span are
    left at zero, and those of the span are the same bits as a full run's."""

    def output(self, blocks, pfb_frames):
        p = self.p
        first = MEASURE_FIRST - (p.TX_HISTORY - 1)
        sub_re, sub_im = self.subband_stream(blocks, pfb_frames)
        out = synthesize(sub_re[first:], sub_im[first:], self.prototype, self.scale, p)
        skipped = (first + p.TX_HISTORY - 1) * p.TX_PFB_FRAME
        span = slice((p.TX_HISTORY - 1) * p.TX_PFB_FRAME, None)
        re = np.zeros(skipped + len(out.re[span]), dtype=np.int64)
        im = np.zeros_like(re)
        clip = np.zeros(len(re), dtype=bool)
        re[skipped:], im[skipped:], clip[skipped:] = out.re[span], out.im[span], out.clip[span]
        return re, im, clip


def host_blocks(phase, frames, p):
    count = 8 + 3 * (frames // p.TX_FRAME_PFB_FRAMES + 2)
    return {item.channel: {q: Block.from_word(block_symbols(phase.seed, item.channel, q))
                           for q in range(count)} for item in phase.entries}


def transmit(phase, pulse, profiles, prototype, scale, frames, p, twin=False, span_only=False):
    blocks = host_blocks(phase, frames, p)
    if twin:
        return tx_twin.simulate_twin(phase.entries, profiles, pulse, prototype, blocks, frames,
                                     scale, delay=1, p=p)
    epochs = [tx_top.Epoch(0, list(phase.entries))]
    kind = MeasuredTransmitter if span_only else CountingTransmitter
    model = kind(epochs, profiles, pulse, prototype, tx_top.Host(blocks, 1), scale, (), p)
    result = model.run(frames)
    result.timings = getattr(model, "timings", [])
    return result


# Model runs by plan, seed, scale and length. The two throughput tests differ
# only in the consumer, which the model does not see, so they share one run.
_runs = {}


def model_run(phase, tables_, frames, p):
    pulse, profiles, prototype = tables_
    key = (tuple(phase.entries), phase.seed, phase.out_scale, frames)
    if key not in _runs:
        _runs[key] = transmit(phase, pulse, profiles, prototype, phase.out_scale, frames, p)
    return _runs[key]


def measured(x, p):
    first = MEASURE_FIRST * p.TX_PFB_FRAME
    return x[first:first + MEASURE_FRAMES * p.TX_PFB_FRAME]


def symbols_sent(result, first, frames, p):
    """Symbols each channel sent in the jobs of issue frames first on, for
    frames frames: the due symbols, less the underruns."""
    one = 1 << p.TX_TIMING_FRAC_W
    sent = {}
    for job, (before, after, running) in zip(result.jobs, result.timings):
        if not first <= job.frame < first + frames:
            continue
        if before is None or not running:
            sent[job.channel] = None
            continue
        due = -(-after // one) - -(-before // one)
        if job.channel in sent and sent[job.channel] is None:
            continue
        sent[job.channel] = sent.get(job.channel, 0) + due - job.underruns
    return sent


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def write_list(path, values):
    path.write_text("".join(f"{int(value)}\n" for value in values))


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def write_phase(test, number, phase, folder, tables_, config, p):
    pulse, profiles, prototype = tables_
    if test.kind == "load":
        checked = (test.load_first + test.load_frames) * p.TX_FRAME_PFB_FRAMES
    else:
        checked = MEASURE_FIRST + MEASURE_FRAMES
    began = time.monotonic()
    run = model_run(phase, tables_, checked + RUN_AHEAD, p)
    print(f"{test.name} phase {number}: model of {len(phase.entries)} channels and "
          f"{checked + RUN_AHEAD} PFB frames in {time.monotonic() - began:.0f} s", flush=True)

    samples = (run.im & 0xFFFF) << 16 | (run.re & 0xFFFF)
    clips = np.asarray(run.clip, dtype=bool)
    count = checked * p.TX_PFB_FRAME
    underruns = sum(job.underruns for job in run.jobs)
    config[f"samples_{number}"] = count
    config[f"seed_{number}"] = phase.seed
    config[f"out_scale_{number}"] = phase.out_scale
    config[f"clips_low_{number}"] = int(np.count_nonzero(clips[:count]))
    config[f"clips_high_{number}"] = int(np.count_nonzero(clips))
    config[f"underruns_low_{number}"] = sum(job.underruns for job in run.jobs
                                            if tx_top.issue_pfb_frame(job.frame, rev(job.subband, p), p) < checked)
    config[f"underruns_high_{number}"] = underruns
    config[f"saturations_{number}"] = run.saturations

    with open(folder / f"channels_{number}.txt", "w") as handle:
        for item in phase.entries:
            handle.write(f"{item.channel} {int(item.enable)} {item.mod} {item.subband} {item.bin_offset} "
                         f"{signed16(item.fine_freq)} {item.profile} {item.gain} {item.rate_step}\n")
    with open(folder / f"samples_{number}.txt", "w") as handle:
        handle.writelines(f"{word:08x} {clip}\n" for word, clip in
                          zip(samples[:count].tolist(), clips[:count].astype(np.int64).tolist()))
    with open(folder / f"requests_{number}.txt", "w") as handle:
        for request in run.requests:
            handle.write(f"{request.channel} {request.generation} {request.sequence} {request.pfb_frame}\n")

    if test.kind == "load":
        sent = symbols_sent(run, test.load_first, test.load_frames, p)
        expected = {item.channel: test.load_frames * p.TX_JOB_SAMPLES * item.rate_step / (1 << p.TX_TIMING_FRAC_W)
                    for item in phase.entries}
        missing = [channel for channel in expected if sent.get(channel) is None]
        errors = {channel: abs(sent[channel] - expected[channel]) for channel in expected
                  if sent.get(channel) is not None}
        worst = max(errors, key=errors.get) if errors else -1
        config[f"load_first_{number}"] = test.load_first * p.TX_FRAME_PFB_FRAMES * p.TX_PFB_FRAME
        config[f"load_last_{number}"] = count
        config[f"load_blocks_{number}"] = round(max(expected.values()) / p.TX_BLOCK_SYMBOLS)
        config[f"symbols_missing_{number}"] = len(missing)
        config[f"symbols_worst_channel_{number}"] = worst
        config[f"symbols_worst_milli_{number}"] = round(1000 * errors.get(worst, 0.0))
        config[f"symbols_sent_milli_{number}"] = round(1000 * (sent.get(worst) or 0))
        config[f"symbols_expected_milli_{number}"] = round(1000 * expected.get(worst, 0.0))
        return

    # Measured channels: centre and band edge, both in Hz
    config[f"measure_first_{number}"] = MEASURE_FIRST * p.TX_PFB_FRAME
    config[f"measure_length_{number}"] = MEASURE_FRAMES * p.TX_PFB_FRAME
    with open(folder / f"measure_{number}.txt", "w") as handle:
        for item in phase.entries:
            handle.write(f"{item.channel} {tx_twin.channel_frequency(item):.6f} "
                         f"{tx_twin.pulse_edge(item.rate_step, p=p):.6f} "
                         f"{phase.levels.get(item.channel, 0.0):.1f}\n")
    if test.kind == "purity":
        alone = []
        for item in phase.entries:
            single = transmit(Phase([item], phase.seed), pulse, profiles, prototype, phase.out_scale, checked, p,
                              span_only=True)
            alone.append(measured(single.re + 1j * single.im, p))
        parts = np.stack(alone, axis=1)
        pairs = np.empty((parts.shape[0], 2 * parts.shape[1]), dtype=np.int64)
        pairs[:, 0::2] = parts.real.astype(np.int64)
        pairs[:, 1::2] = parts.imag.astype(np.int64)
        with open(folder / f"alone_{number}.txt", "w") as handle:
            handle.writelines(" ".join(map(str, row)) + "\n" for row in pairs.tolist())
    if test.kind == "accuracy":
        began = time.monotonic()
        reference = transmit(phase, pulse, profiles, prototype, phase.out_scale, checked, p, twin=True)
        print(f"{test.name} phase {number}: twin in {time.monotonic() - began:.0f} s", flush=True)
        x = measured(reference.re + 1j * reference.im, p)
        with open(folder / f"reference_{number}.txt", "w") as handle:
            handle.writelines(f"{value.real:.6f} {value.imag:.6f}\n" for value in x.tolist())


def write_test(test, folder, tables_, p):
    pulse, profiles, prototype = tables_
    folder.mkdir(parents=True, exist_ok=True)
    phases = test.phases() if callable(test.phases) else test.phases
    config = dict(subbands=p.SUBBANDS, channels=p.CHANNELS, phases=len(phases),
                  consumer=test.consumer, record_gap=test.record_gap, host_delay=HOST_DELAY,
                  host_delay_fill=HOST_DELAY_FILL,
                  fill_samples=(p.TX_FRAME_PFB_FRAMES + p.TX_FRAME_PFB_FRAMES // 2) * p.TX_PFB_FRAME,
                  pulse_bits=p.TX_PULSE_W, coef_bits=p.TX_PFB_COEF_W,
                  profile_bits=p.TX_PROFILE_COEF_W, guard_hz=int(GUARD),
                  purity_target_milli=int(1000 * PURITY_TARGET),
                  error_target_milli=int(1000 * ERROR_TARGET))
    write_list(folder / "pulse.txt", pulse)
    write_list(folder / "profiles.txt", np.asarray(profiles).reshape(-1))
    write_list(folder / "coef.txt", prototype)
    for number, phase in enumerate(phases):
        write_phase(test, number, phase, folder, tables_, config, p)
    with open(folder / "config.txt", "w") as handle:
        for key, value in config.items():
            handle.write(f"{key} {value}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", nargs="*", default=[])
    parser.add_argument("--build", choices=["full", "reduced"], default=None)
    args = parser.parse_args()

    p = build_params(args.build)
    tables_ = tables(p)
    out = Path(args.out)
    for test in tests(p, tables_):
        if args.test and test.name not in args.test:
            continue
        began = time.monotonic()
        write_test(test, out / test.name, tables_, p)
        print(f"{test.name}: written in {time.monotonic() - began:.0f} s", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
