#!/usr/bin/env python3
# =============================================================================
# vectors.py : input samples and expected results of the top-level tests
# =============================================================================

import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
import scipy.signal as signal

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from gdc_model import filters, front, params  # noqa: E402
from gdc_model.schedule import Entry, Epoch, input_samples, rate_step, records  # noqa: E402
from gdc_model.schedule import MOD_8PSK, MOD_BPSK, MOD_DQPSK, MOD_PI4QPSK, MOD_QPSK  # noqa: E402
from gdc_model.symbol import LoopConfig  # noqa: E402

INPUT_RATE   = 51.2e6
SUBBAND_STEP = 200e3
BIN_STEP     = 390.625
CHANNEL_RATE = 50e3

AMPLITUDE = 1200.0
NOISE_RMS = 60.0


# -----------------------------------------------------------------------------
# Test definitions
# -----------------------------------------------------------------------------

@dataclass
class Test:
    name: str
    entries: list
    frames: int = 2
    ready_percent: int = 50
    reset: bool = False
    random_state: bool = False
    seed: int = 1
    psk: bool = True
    symbol_rates: dict = field(default_factory=dict)


def channel(number, subband, bin_offset, baud, halfbands, fine_freq=0, profile=None,
            mod=MOD_QPSK, offset_ppm=0.0):
    if profile is None:
        profile = {25000: 0, 12500: 2, 6250: 4}[int(baud)]
    step = rate_step(baud * (1.0 + offset_ppm * 1e-6), halfbands)
    return Entry(channel=number, enable=True, mod=mod, subband=subband, bin_offset=bin_offset,
                 fine_freq=fine_freq & 0xFFFF, profile=profile, halfbands=halfbands,
                 rate_step=step), baud * (1.0 + offset_ppm * 1e-6)


def make_test(name, specs, **options):
    entries = [spec[0] for spec in specs]
    rates = {spec[0].channel: spec[1] for spec in specs}
    return Test(name, entries, symbol_rates=rates, **options)


def tests(p):
    reduced = p.SUBBANDS < 256
    # The firmware example uses sub-band 42, which only the full build has
    example_subband = 10 if reduced else 42
    example = [channel(117, example_subband, -37, 12500, 1, fine_freq=0x01A2, profile=3)]

    odd_even = [
        channel(3, 7, 13, 12500, 1, fine_freq=0x0100),
        channel(4, 12, -20, 12500, 1, fine_freq=-0x0080),
        channel(5, 21, 40, 25000, 0),
        channel(6, 18, -7, 6250, 2, fine_freq=0x0040),
    ]

    wrap = [
        channel(20, 2, 10, 12500, 1),
        channel(21, 5, -10, 12500, 1),
        channel(22, 9, -63, 12500, 1),
        channel(23, 14, 64, 6250, 2),
        channel(24, 17, 511, 25000, 0),
        channel(25, 30, -512, 25000, 0),
    ]

    mixed = [
        channel(32, 3, -200, 25000, 0, fine_freq=0x0210, offset_ppm=150),
        channel(33, 3, -120, 12500, 0, fine_freq=-0x0100, mod=MOD_BPSK),
        channel(34, 3, 0, 12500, 1, fine_freq=0x0020),
        channel(35, 3, 96, 6250, 1, mod=MOD_8PSK, offset_ppm=-200),
        channel(40, 6, -150, 6250, 2, fine_freq=0x0300, offset_ppm=200),
        channel(41, 6, 33, 25000, 0, mod=MOD_PI4QPSK),
        channel(47, 11, -31, 12500, 1, fine_freq=-0x0400, offset_ppm=-150),
        channel(48, 11, 77, 6250, 2, mod=MOD_DQPSK),
        channel(60, 16, 5, 25000, 0, fine_freq=0x0001),
        channel(61, 16, -250, 12500, 1, offset_ppm=100),
        channel(62, 19, 180, 6250, 1, fine_freq=-0x0010),
        channel(63, 22, -90, 12500, 0, offset_ppm=-100),
        channel(70, 25, 300, 25000, 0, fine_freq=0x0123),
        channel(71, 25, -300, 6250, 2, fine_freq=-0x0123),
        channel(80, 28, 1, 12500, 1, profile=6),
        channel(81, 31, -2, 25000, 0, profile=7),
    ]

    reset_set = example + [channel(9, 4, 3, 25000, 0), channel(10, 13, -44, 6250, 2)]

    # Eight channels in every sub-band, the full load of the budgets
    full_load = [channel(8 * subband + k, subband, -224 + 64 * k, 25000, 0)
                 for subband in range(p.SUBBANDS) for k in range(8)]

    return {test.name: test for test in [
        make_test("firmware_example", example),
        make_test("odd_odd", odd_even),
        make_test("wrap", wrap),
        make_test("mixed16", mixed, ready_percent=30),
        make_test("reset_mid", reset_set, reset=True, frames=2),
        make_test("reset_random", reset_set, reset=True, random_state=True, frames=2, seed=2),
        make_test("throughput", full_load, frames=4, psk=False),
    ]}


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------

def channel_frequency(entry):
    subband = entry.subband if entry.subband < 128 else entry.subband - 256
    fine = entry.fine_freq - ((entry.fine_freq & 0x8000) << 1)
    return subband * SUBBAND_STEP + entry.bin_offset * BIN_STEP + fine * 4 * CHANNEL_RATE / 2 ** 24


def psk_signal(count, baud, frequency, rng):
    """QPSK with a half-sine pulse of two symbols, at the input rate."""
    per_symbol = INPUT_RATE / baud
    symbols = int(count / per_symbol) + 4
    data = np.exp(1j * (np.pi / 4 + np.pi / 2 * rng.integers(0, 4, symbols)))
    impulses = np.zeros(count, dtype=complex)
    where = (np.arange(symbols) * per_symbol + rng.uniform(0, per_symbol)).astype(np.int64)
    keep = where < count
    impulses[where[keep]] = data[keep]
    length = int(2 * per_symbol)
    pulse = np.sin(np.pi * np.arange(length) / length)
    shaped = signal.fftconvolve(impulses, pulse)[:count]
    shaped /= max(1e-9, np.sqrt(np.mean(np.abs(shaped) ** 2)))
    phase = 2 * np.pi * frequency / INPUT_RATE * np.arange(count) + rng.uniform(0, 2 * np.pi)
    return shaped * np.exp(1j * phase)


def stimulus(test, count):
    rng = np.random.default_rng(test.seed)
    total = np.zeros(count, dtype=complex)
    for entry in test.entries if test.psk else []:
        total += AMPLITUDE * psk_signal(count, test.symbol_rates[entry.channel],
                                        channel_frequency(entry), rng)
    noise = NOISE_RMS if test.psk else 20 * NOISE_RMS
    total += noise / np.sqrt(2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    x_re = np.clip(np.round(total.real), -32768, 32767).astype(np.int64)
    x_im = np.clip(np.round(total.imag), -32768, 32767).astype(np.int64)
    assert np.max(np.abs(np.concatenate([x_re, x_im]))) < 0x7000, "input would flag overload"
    return x_re, x_im


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def loop_registers(cfg):
    """Reset values of the loop registers, which the model takes as its settings."""
    return {"agc_config": cfg.agc_reference | cfg.agc_shift << 16,
            "timing_gain": cfg.timing_kp_shift | cfg.timing_ki_shift << 8,
            "carrier_gain": cfg.pll_kp_shift | cfg.pll_ki_shift << 8 | cfg.fll_shift << 16,
            "lock_threshold": cfg.timing_lock_threshold | cfg.carrier_lock_threshold << 16}


def write_phase(directory, phase, result):
    with open(directory / f"records_{phase}.txt", "w") as handle:
        for ch in sorted(result.records):
            for record in result.records[ch]:
                handle.write(f"{ch} {record.sequence} {record.word():016x}\n")
    for name, field in (("mf", "y"), ("cond", "cond")):
        with open(directory / f"{name}_{phase}.txt", "w") as handle:
            for job in result.jobs:
                re_part, im_part = getattr(job, field + "_re"), getattr(job, field + "_im")
                handle.write(f"job {job.channel} {job.frame % 256} {int(job.restart)} "
                             f"{len(re_part)}\n")
                for re, im in zip(re_part, im_part):
                    handle.write(f"{int(re)} {int(im)}\n")
    with open(directory / f"status_{phase}.txt", "w") as handle:
        for ch in sorted(result.status):
            word0, word1 = result.status[ch]
            handle.write(f"{ch} {word0:08x} {word1:08x}\n")
    return sum(len(r) for r in result.records.values()), len(result.jobs)


def write_test(test, out, p):
    directory = out / test.name
    directory.mkdir(parents=True, exist_ok=True)
    plan = {entry.channel: entry for entry in test.entries}
    coef = filters.load_prototype(p)
    profiles = filters.load_profiles(p)

    config = {"subbands": p.SUBBANDS, "frames": test.frames, "ready_percent": test.ready_percent,
              "random_state": int(test.random_state), "phases": 2 if test.reset else 1,
              "f0": front.first_frame(p)}
    config.update(loop_registers(LoopConfig()))

    if test.reset:
        # Phase 0 is cut by reset in frame 0. Phase 1 commits after RUN, in
        # frame 0, so the plan is active from frame 1.
        frames = test.frames + 1
        count = input_samples(frames, p)
        x_re, x_im = stimulus(test, count)
        first = records(x_re, x_im, [Epoch(0, plan)], 1, coef, profiles, p=p)
        config["reset_sample_0"] = p.PFB_DECIMATION * (front.first_frame(p) + 300)
        config["commit_sample_0"] = -1
        config["samples_0"] = config["reset_sample_0"]
        config["records_0"], config["jobs_0"] = write_phase(directory, 0, first)
        second = records(x_re, x_im, [Epoch(1, plan)], frames, coef, profiles, p=p)
        config["commit_sample_1"] = p.PFB_DECIMATION * (front.first_frame(p) + 400)
        config["samples_1"] = count
        config["records_1"], config["jobs_1"] = write_phase(directory, 1, second)
    else:
        count = input_samples(test.frames, p)
        x_re, x_im = stimulus(test, count)
        result = records(x_re, x_im, [Epoch(0, plan)], test.frames, coef, profiles, p=p)
        config["commit_sample_0"] = -1
        config["samples_0"] = count
        config["records_0"], config["jobs_0"] = write_phase(directory, 0, result)

    with open(directory / "samples.txt", "w") as handle:
        words = ((x_im & 0xFFFF) << 16) | (x_re & 0xFFFF)
        handle.write("\n".join(f"{int(w):08x}" for w in words) + "\n")
    with open(directory / "channels.txt", "w") as handle:
        for entry in test.entries:
            handle.write(f"{entry.channel} {int(entry.enable)} {entry.mod} {entry.subband} "
                         f"{entry.bin_offset} {entry.fine_freq} {entry.profile} "
                         f"{entry.halfbands} {entry.rate_step}\n")
    (directory / "coef.txt").write_text("\n".join(str(int(v)) for v in coef) + "\n")
    (directory / "profiles.txt").write_text(
        "\n".join(str(int(v)) for v in np.asarray(profiles).reshape(-1)) + "\n")
    (directory / "config.txt").write_text("".join(f"{k} {v}\n" for k, v in config.items()))
    return config


def build_of_testbench():
    text = (ROOT / "dv" / "top" / "tb.f").read_text()
    if "+define+GDC_REDUCED" in text or "gdc_reduced.f" in text:
        return "reduced"
    return "full"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--test", action="append")
    parser.add_argument("--build", choices=("full", "reduced"), default=None)
    args = parser.parse_args()

    p = params.build(args.build or build_of_testbench())
    table = tests(p)
    names = args.test or sorted(table)
    for name in names:
        if name not in table:
            parser.error(f"unknown test {name}")
        config = write_test(table[name], args.out, p)
        print(f"{name}: {config['samples_0']} samples, "
              f"{config.get('records_1', config['records_0'])} records")
    return 0


if __name__ == "__main__":
    sys.exit(main())
