#!/usr/bin/env python3
# =============================================================================
# vectors.py : input samples and expected results of the top-level tests
# =============================================================================

import argparse
import re
import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np
import scipy.fft as sp_fft
import scipy.signal as signal

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from gdc_model import admission, filters, front, params, plans, pool  # noqa: E402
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
        make_test("reset_mid", reset_set, reset=True, random_state=True, frames=2),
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


def rrc_pulse(per_symbol, rolloff, span=8):
    t = (np.arange(-span * per_symbol, span * per_symbol + 1) / per_symbol).astype(float)
    pulse = np.empty_like(t)
    for index, value in enumerate(t):
        if abs(value) < 1e-12:
            pulse[index] = 1.0 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(4 * rolloff * value) - 1.0) < 1e-9:
            pulse[index] = rolloff / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                                                  + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            pulse[index] = ((np.sin(np.pi * value * (1 - rolloff))
                             + 4 * rolloff * value * np.cos(np.pi * value * (1 + rolloff)))
                            / (np.pi * value * (1 - (4 * rolloff * value) ** 2)))
    return pulse


def rrc_signal(count, baud, frequency, rng, rolloff=0.25):
    """QPSK with a root-raised-cosine pulse, at the input rate and unit power."""
    per_symbol = int(round(INPUT_RATE / baud))
    symbols = count // per_symbol + 20
    data = np.exp(1j * (np.pi / 4 + np.pi / 2 * rng.integers(0, 4, symbols)))
    impulses = np.zeros(symbols * per_symbol, dtype=complex)
    impulses[::per_symbol] = data
    pulse = rrc_pulse(per_symbol, rolloff)
    start = int(rng.integers(0, per_symbol)) + len(pulse) // 2
    shaped = signal.fftconvolve(impulses, pulse)[start:start + count]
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

    # Lock changes of the run that reaches the end
    script = Script()
    script.at("end")
    drain_events(script, lock_events(second.jobs if test.reset else result.jobs))
    (directory / "script.txt").write_text(script.text())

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


# -----------------------------------------------------------------------------
# Scripted tests
# -----------------------------------------------------------------------------

def header_values():
    """Plain numeric defines of the register header, without the GDC_ prefix."""
    text = (ROOT / "include" / "gdc_regs.h").read_text()
    values = {}
    for name, value in re.findall(r"#define\s+GDC_(\w+)\s+(0x[0-9a-fA-F]+|\d+)u?\b", text):
        values[name] = int(value, 0)
    return values


REG = header_values()

# Interrupt bits and event kinds of the interface section
IRQ_COMMIT_APPLIED  = 1 << 0
IRQ_COMMIT_REJECTED = 1 << 1
IRQ_INPUT_OVERFLOW  = 1 << 2
IRQ_ADC_OVERLOAD    = 1 << 3
IRQ_RECORD_DROP     = 1 << 4
IRQ_SUBBAND_OVERRUN = 1 << 5
IRQ_EVENT_PENDING   = 1 << 6
IRQ_EVENT_LOST      = 1 << 7
IRQ_LOCK_CHANGE     = 1 << 8

EVENT_LOCK_CHANGE     = 1
EVENT_COMMIT_APPLIED  = 2
EVENT_COMMIT_REJECTED = 3
EVENT_INPUT_OVERFLOW  = 4
EVENT_ADC_OVERLOAD    = 5
EVENT_RECORD_DROP     = 6
EVENT_SUBBAND_OVERRUN = 7

COMMIT_PENDING  = 1
COMMIT_APPLIED  = 2
COMMIT_REJECTED = 4

FLAG_TUSER = 1
FLAG_BURST = 2
FLAG_GAP   = 4
FLAG_PAIR  = 8
FLAG_PAUSE = 16

ALL = 0xFFFFFFFF


def event(kind, info):
    return kind << 28 | info


class Script:
    """Register traffic of a test, keyed by the input sample that releases it."""

    def __init__(self):
        self.lines = []
        self.when = "pre"

    def at(self, when):
        self.when = when
        return self

    def add(self, action, *args):
        self.lines.append((self.when, " ".join([action] + [str(a) for a in args])))

    @staticmethod
    def address(register):
        return f"{REG[register] if isinstance(register, str) else register:04x}"

    def write(self, register, data, error=0):
        self.add("write", self.address(register), f"{data & ALL:08x}", error)

    def strobe(self, register, data, strobes, error):
        self.add("strobe", self.address(register), f"{data & ALL:08x}", f"{strobes:x}", error)

    def read(self, register, value, mask=ALL, error=0):
        self.add("read", self.address(register), f"{value & ALL:08x}", f"{mask:08x}", error)

    def within(self, register, mask, low, high):
        self.add("range", self.address(register), f"{mask:08x}", low, high)

    def poll(self, register, mask, value, clocks):
        self.add("poll", self.address(register), f"{mask:08x}", f"{value:08x}", clocks)

    def irq_enable(self, mask):
        self.add("irqen", f"{mask:08x}")

    def irq(self, level):
        self.add("irq", int(level))

    def wait_irq(self, level, clocks):
        self.add("waitirq", int(level), clocks)

    def ready(self, percent):
        self.add("ready", percent)

    def clocks(self, count):
        self.add("clocks", count)

    def prot(self, on):
        self.add("prot", int(on))

    def status(self, channel, choices, repeat=1, tag="-"):
        pairs = sorted(set(choices))
        self.add("status", channel, repeat, tag, len(pairs),
                 *[f"{w0:08x} {w1:08x}" for w0, w1 in pairs])

    def events(self, values, mask=ALL):
        self.add("events", len(values), f"{mask:08x}", *[f"{v & ALL:08x}" for v in values])

    def entry(self, entry, error=0):
        self.write("CHAN_INDEX", entry.channel)
        for word, value in enumerate(entry.words()):
            self.write(f"CHAN_DATA{word}", value, error)

    def text(self):
        def order(item):
            when = item[0]
            return (0, 0) if when == "pre" else (2, 0) if when == "end" else (1, int(when))
        return "".join(f"{when} {line}\n" for when, line in sorted(self.lines, key=order))


@dataclass
class Case:
    name: str
    entries: list                 # plan committed before RUN
    x_re: np.ndarray
    x_im: np.ndarray
    result: object
    script: Script
    flags: dict = field(default_factory=dict)
    ready_percent: int = 50
    frames: int = 0
    overload: bool = False
    adc_period_milli: int = 0     # fixed mean sample period, 0 for the nominal 7 and 8 clocks
    pool_overruns: int = 0
    coef: np.ndarray = None       # prototype and profiles, the stock tables if None
    profiles: np.ndarray = None
    lock_rows: list = None        # (channel, symbols, label) of the lock target check


def pfb_sample(pfb_frame, p):
    return p.PFB_DECIMATION * pfb_frame


def slot_sample(frame, slot, p):
    """First input sample of a slot of frame n."""
    return pfb_sample(front.first_frame(p) + p.FRAME_PFB_FRAMES * frame + slot * p.SLOT_PFB_FRAMES, p)


# A channel job has stored its status this many PFB frames after its slot starts
JOB_DONE_PFB_FRAMES = 40


def job_start(job, p):
    return pfb_sample(front.job_end(job.entry.subband, job.frame, p), p)


def job_done(job, p):
    return job_start(job, p) + pfb_sample(JOB_DONE_PFB_FRAMES, p)


def status_choices(result, channel, sample, p):
    """STATUS words that a read at an input sample may return."""
    done = [job for job in result.jobs if job.channel == channel and job_done(job, p) <= sample]
    running = [job for job in result.jobs
               if job.channel == channel and job_start(job, p) <= sample < job_done(job, p)]
    choices = [done[-1].status if done else (0, 0)]
    choices += [job.status for job in running]
    return choices


def lock_events(jobs):
    """Lock-change events of the given channel jobs, in job order."""
    events = []
    for job in jobs:
        (timing_before, carrier_before), (timing_after, carrier_after) = job.locks
        if timing_before != timing_after:
            events.append(event(EVENT_LOCK_CHANGE, job.channel | timing_after << 13))
        if carrier_before != carrier_after:
            events.append(event(EVENT_LOCK_CHANGE, job.channel | 1 << 12 | carrier_after << 13))
    return events


def drain_events(script, events, depth=REG["EVENT_QUEUE_DEPTH"]):
    """Read the queue at a quiet time, expecting the given events in any order."""
    if len(events) <= depth:
        script.read("EVENT_STATUS", len(events))
        script.events(events)
    else:
        script.read("EVENT_STATUS", depth | 1 << 31)
        script.events([event(EVENT_LOCK_CHANGE, 0)] * depth, 0xF000_0000)
        script.write("EVENT_STATUS", 1 << 31)
    script.read("EVENT_STATUS", 0)


def noise(count, rms, rng):
    return rms / np.sqrt(2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def quantize(total):
    x_re = np.clip(np.round(total.real), -32768, 32767).astype(np.int64)
    x_im = np.clip(np.round(total.imag), -32768, 32767).astype(np.int64)
    return x_re, x_im


def psk_sum(specs, count, rng, shape=psk_signal):
    total = np.zeros(count, dtype=complex)
    for entry, baud in specs:
        total += AMPLITUDE * shape(count, baud, channel_frequency(entry), rng)
    return total


def final_status(result):
    return {ch: result.status[ch] for ch in result.status}


def write_case(case, out, p):
    if not case.overload:
        assert not np.any(front.overload(case.x_re, case.x_im, p=p).frames), "input would flag overload"
    directory = out / case.name
    directory.mkdir(parents=True, exist_ok=True)
    coef = filters.load_prototype(p) if case.coef is None else case.coef
    profiles = filters.load_profiles(p) if case.profiles is None else case.profiles
    config = {"subbands": p.SUBBANDS, "frames": case.frames, "ready_percent": case.ready_percent,
              "random_state": 0, "phases": 1, "f0": front.first_frame(p)}
    config.update(loop_registers(LoopConfig()))
    config["commit_sample_0"] = -1
    config["samples_0"] = len(case.x_re)
    config["records_0"], config["jobs_0"] = write_phase(directory, 0, case.result)
    config["adc_period_milli"] = case.adc_period_milli
    config["pool_overruns"] = case.pool_overruns
    if case.lock_rows is not None:
        config["lock_limit"] = LOCK_LIMIT
        with open(directory / "lock_channels.txt", "w") as handle:
            for channel_number, symbols, label in case.lock_rows:
                handle.write(f"{channel_number} {symbols} {label}\n")

    with open(directory / "samples.txt", "w") as handle:
        words = ((case.x_im & 0xFFFF) << 16) | (case.x_re & 0xFFFF)
        handle.write("\n".join(f"{int(w):08x}" for w in words) + "\n")
    with open(directory / "sample_flags.txt", "w") as handle:
        for index in sorted(case.flags):
            handle.write(f"{index} {case.flags[index]:x}\n")
    with open(directory / "channels.txt", "w") as handle:
        for entry in case.entries:
            handle.write(f"{entry.channel} {int(entry.enable)} {entry.mod} {entry.subband} "
                         f"{entry.bin_offset} {entry.fine_freq} {entry.profile} "
                         f"{entry.halfbands} {entry.rate_step}\n")
    (directory / "script.txt").write_text(case.script.text())
    (directory / "coef.txt").write_text("\n".join(str(int(v)) for v in coef) + "\n")
    (directory / "profiles.txt").write_text(
        "\n".join(str(int(v)) for v in np.asarray(profiles).reshape(-1)) + "\n")
    (directory / "config.txt").write_text("".join(f"{k} {v}\n" for k, v in config.items()))
    return config


def no_jobs(p):
    return records(np.zeros(0, np.int64), np.zeros(0, np.int64), [Epoch(0, {})], 0, None, None, p=p)


def low_noise(count, rng):
    x_re = rng.integers(-0x3FF, 0x400, count)
    x_im = rng.integers(-0x3FF, 0x400, count)
    return x_re.astype(np.int64), x_im.astype(np.int64)


def registers_case(p, coef, profiles):
    """Refused accesses, commit rejection, interrupts and the event queue."""
    rng = np.random.default_rng(11)
    s = Script()
    s.prot(1)

    # Unmapped and unaligned addresses
    for address in (0x0018, 0x001C, 0x002C, 0x003C, 0x0058, 0x005C, 0x007C, 0x0090,
                    0x00FC, 0x0100, 0x8000, 0xFFFC, 0x0005, 0x0016, 0x0063):
        s.read(address, 0, ALL, 1)
        s.write(address, 0xFFFF_FFFF, 1)
    s.read("CTRL", 0)
    s.read("IRQ_ENABLE", 0)

    # Interrupt bits 31:9 do not exist
    s.write("IRQ_ENABLE", 0xFFFF_FE00)
    s.read("IRQ_ENABLE", 0)
    s.write("IRQ_STATUS", 0xFFFF_FE00)
    s.read("IRQ_STATUS", 0)

    # Read-only registers
    for register in ("ID", "COMMIT_STATUS", "STATUS_DATA0", "STATUS_DATA1", "EVENT_DATA"):
        s.write(register, 0x5A5A_5A5A, 1)
    s.read("ID", REG["ID_VALUE"])
    s.read("EVENT_STATUS", 0)

    # Strobes
    s.write("OVERLOAD_THRESHOLD", 0x1234)
    for strobes in (0x0, 0x1, 0x7, 0xE, 0x8):
        s.strobe("OVERLOAD_THRESHOLD", 0x5555, strobes, 1)
    s.read("OVERLOAD_THRESHOLD", 0x1234)
    s.write("OVERLOAD_THRESHOLD", 0x7000)
    s.write("PROFILE_INDEX", 5)
    s.strobe("PROFILE_DATA", 0x0777, 0xE, 1)
    s.read("PROFILE_INDEX", 5)
    s.read("PROFILE_DATA", int(np.asarray(profiles).reshape(-1)[5]) & REG["PROFILE_DATA_MASK"])
    s.read("PROFILE_INDEX", 6)
    s.strobe("CHAN_INDEX", 7, 0x3, 1)
    s.read("CHAN_INDEX", 0)

    # Index ranges and wrap
    s.write("CHAN_INDEX", 5)
    s.write("CHAN_INDEX", p.CHANNELS, 1)
    s.read("CHAN_INDEX", 5)
    s.write("STATUS_INDEX", 9)
    s.write("STATUS_INDEX", p.CHANNELS, 1)
    s.read("STATUS_INDEX", 9)
    s.write("PROFILE_INDEX", 1024, 1)
    s.read("PROFILE_INDEX", 6)
    s.write("PFB_COEF_INDEX", 3072, 1)
    s.write("PFB_COEF_INDEX", 3071)
    s.read("PFB_COEF_DATA", int(coef[3071]) & REG["PFB_COEF_DATA_MASK"])
    s.read("PFB_COEF_INDEX", 0)
    s.write("PROFILE_INDEX", 1023)
    s.read("PROFILE_DATA", int(np.asarray(profiles).reshape(-1)[1023]) & REG["PROFILE_DATA_MASK"])
    s.read("PROFILE_INDEX", 0)

    # COMMIT with bit 0 clear does nothing
    s.write("COMMIT", 0)
    s.read("COMMIT", COMMIT_APPLIED)

    # Rejected commits, one bad field each, and the first offending channel
    def bad(channel, **fields):
        values = dict(enable=True, mod=MOD_QPSK, subband=5, bin_offset=3, profile=1, halfbands=1,
                      rate_step=rate_step(12500, 1, p))
        values.update(fields)
        return Entry(channel=channel, **values)

    def reject(entries, reason, channel, clear_after=()):
        for entry in entries:
            s.entry(entry)
        s.write("COMMIT", 1)
        s.write("COMMIT", 1, 1)
        s.write("CHAN_DATA0", 0, 1)
        s.read("CHAN_DATA0", entries[-1].words()[0])
        s.read("COMMIT", COMMIT_PENDING, COMMIT_PENDING)
        s.poll("COMMIT", COMMIT_PENDING, 0, 20000)
        s.read("COMMIT", COMMIT_REJECTED)
        s.read("COMMIT_STATUS", reason | channel << 16)
        s.read("IRQ_STATUS", IRQ_COMMIT_REJECTED, IRQ_COMMIT_REJECTED)
        s.events([event(EVENT_COMMIT_REJECTED, reason | channel << 4)])
        for entry in clear_after:
            s.entry(Entry(channel=entry, enable=False, mod=0, subband=0, bin_offset=0, fine_freq=0,
                          profile=0, halfbands=0, rate_step=0))

    # Channel numbers of the full build, scaled to the channels of the build
    first, second, third, fourth = (number * p.CHANNELS // 2048 for number in (300, 700, 900, 150))
    reject([bad(first, halfbands=3)], 3, first, clear_after=[first])
    reject([bad(second, mod=5)], 4, second, clear_after=[second])
    reject([bad(third, halfbands=3), bad(fourth, mod=7)], 4, fourth, clear_after=[third, fourth])
    reject([bad(p.CHANNELS - 1, mod=6)], 4, p.CHANNELS - 1, clear_after=[p.CHANNELS - 1])

    # The rejections left the index where the last entry was written
    s.write("CHAN_INDEX", first)
    s.read("CHAN_DATA0", 0)

    # Rejected and applied interrupts, masked and cleared
    s.irq_enable(IRQ_COMMIT_REJECTED)
    s.clocks(2)
    s.irq(1)
    s.irq_enable(0)
    s.irq(0)
    s.irq_enable(IRQ_COMMIT_REJECTED)
    s.write("IRQ_STATUS", IRQ_COMMIT_REJECTED)
    s.clocks(2)
    s.irq(0)
    s.read("IRQ_STATUS", 0, IRQ_COMMIT_REJECTED)
    s.irq_enable(0)

    s.write("COMMIT", 1)
    s.poll("COMMIT", COMMIT_PENDING, 0, 20000)
    s.read("COMMIT", COMMIT_APPLIED)
    s.read("COMMIT_STATUS", 0)
    s.read("IRQ_STATUS", IRQ_COMMIT_APPLIED | IRQ_EVENT_PENDING, ALL)
    s.irq_enable(IRQ_COMMIT_APPLIED)
    s.clocks(2)
    s.irq(1)
    s.write("IRQ_STATUS", IRQ_COMMIT_APPLIED)
    s.clocks(2)
    s.irq(0)
    s.irq_enable(IRQ_EVENT_PENDING)
    s.clocks(2)
    s.irq(1)
    s.write("IRQ_STATUS", IRQ_EVENT_PENDING)
    s.read("IRQ_STATUS", IRQ_EVENT_PENDING, IRQ_EVENT_PENDING)
    s.events([event(EVENT_COMMIT_APPLIED, REG["EVENT_APPLIED_AT_ONCE_MASK"])])
    s.clocks(2)
    s.irq(0)
    s.read("IRQ_STATUS", 0)
    s.read("EVENT_DATA", 0)
    s.irq_enable(0)

    # Event queue overflow by 65 rejected commits
    depth = REG["EVENT_QUEUE_DEPTH"]
    s.entry(bad(40, halfbands=3))
    for _ in range(depth + 1):
        s.write("COMMIT", 1)
        s.poll("COMMIT", COMMIT_PENDING, 0, 20000)
    s.read("EVENT_STATUS", depth | 1 << 31)
    s.read("IRQ_STATUS", IRQ_COMMIT_REJECTED | IRQ_EVENT_PENDING | IRQ_EVENT_LOST)
    s.irq_enable(IRQ_EVENT_LOST)
    s.clocks(2)
    s.irq(1)
    s.write("EVENT_STATUS", 1 << 31)
    s.read("EVENT_STATUS", depth)
    s.read("IRQ_STATUS", IRQ_EVENT_LOST, IRQ_EVENT_LOST)
    s.write("IRQ_STATUS", IRQ_EVENT_LOST | IRQ_COMMIT_REJECTED)
    s.clocks(2)
    s.irq(0)
    s.irq_enable(0)
    s.events([event(EVENT_COMMIT_REJECTED, 3 | 40 << 4)] * depth)
    s.read("EVENT_STATUS", 0)
    s.entry(Entry(channel=40, enable=False, mod=0, subband=0, bin_offset=0, fine_freq=0,
                  profile=0, halfbands=0, rate_step=0))

    # Prototype access refused while running, index kept
    s.write("PFB_COEF_INDEX", 100)
    s.at(256)
    s.read("CTRL", REG["CTRL_RUN_MASK"])
    s.write("PFB_COEF_DATA", 0x0123, 1)
    s.read("PFB_COEF_DATA", 0, ALL, 1)
    s.read("PFB_COEF_INDEX", 100)
    s.write("PFB_COEF_INDEX", 101)
    s.read("PFB_COEF_INDEX", 101)
    s.prot(0)

    x_re, x_im = low_noise(4096, rng)
    return Case("registers", [], x_re, x_im, no_jobs(p), s)


def input_case(p, coef, profiles):
    """Over-range, overload windows, input gaps and input overflow."""
    rng = np.random.default_rng(12)
    count = 8192
    x_re, x_im = low_noise(count, rng)
    tuser = np.zeros(count, dtype=bool)
    flags = {}
    window, limit = 64, 4

    # Three hits in window 2, values just below the threshold are no hits
    tuser[[130, 150]] = True
    x_re[170] = 0x7000
    x_re[171] = 0x6FFF
    x_im[172] = -0x6FFF

    # Long gaps with over-range and full scale on the lines, none taken
    for index in (200, 260, 300, 330, 1500, 1600):
        flags[index] = FLAG_GAP

    # Four hits in window 6, and another overloaded window while the flag is set
    x_im[390] = -0x7000
    x_re[400] = -0x7FFF
    tuser[410] = True
    x_re[420] = 0x7000
    tuser[520:524] = True

    # After the clear, window 16
    tuser[1030:1034] = True

    # Window 24, cleared while still overloaded, so the next sample posts again
    tuser[1540:1544] = True

    for index in np.nonzero(tuser)[0]:
        flags[int(index)] = flags.get(int(index), 0) | FLAG_TUSER

    detected = front.overload(x_re, x_im, tuser, window=window, limit=limit, clears=[700, 1300, 1565],
                              p=p)
    assert [count for _, count in detected.events] == [1, 3, 4, 4], detected.events

    s = Script()
    s.write("OVERLOAD_WINDOW", window)
    s.write("OVERLOAD_LIMIT", limit)
    s.read("OVERLOAD_THRESHOLD", 0x7000)

    s.at(700)
    s.read("IRQ_STATUS", IRQ_ADC_OVERLOAD | IRQ_EVENT_PENDING)
    s.irq_enable(IRQ_ADC_OVERLOAD)
    s.clocks(2)
    s.irq(1)
    s.events([event(EVENT_ADC_OVERLOAD, detected.events[0][1])])
    s.write("IRQ_STATUS", IRQ_ADC_OVERLOAD)
    s.read("IRQ_STATUS", 0)
    s.clocks(2)
    s.irq(0)
    s.irq_enable(0)

    s.at(1300)
    s.read("IRQ_STATUS", IRQ_ADC_OVERLOAD | IRQ_EVENT_PENDING)
    s.events([event(EVENT_ADC_OVERLOAD, detected.events[1][1])])
    s.write("IRQ_STATUS", IRQ_ADC_OVERLOAD)
    s.read("INPUT_OVERFLOW_COUNT", 0)
    s.read("IRQ_STATUS", 0)

    s.at(1560)
    s.read("IRQ_STATUS", IRQ_ADC_OVERLOAD | IRQ_EVENT_PENDING)
    s.events([event(EVENT_ADC_OVERLOAD, detected.events[2][1])])
    s.write("IRQ_STATUS", IRQ_ADC_OVERLOAD)
    s.at(1620)
    s.read("IRQ_STATUS", IRQ_ADC_OVERLOAD | IRQ_EVENT_PENDING)
    s.events([event(EVENT_ADC_OVERLOAD, detected.events[3][1])])
    s.write("IRQ_STATUS", IRQ_ADC_OVERLOAD)
    s.read("IRQ_STATUS", 0)

    # Two back-to-back bursts, cleared through IRQ_STATUS and through the counter
    for first, clear in ((2000, "IRQ_STATUS"), (5000, "INPUT_OVERFLOW_COUNT")):
        for index in range(first, first + 2000):
            flags[index] = flags.get(index, 0) | FLAG_BURST
        s.at(first + 2500)
        s.read("IRQ_STATUS", IRQ_INPUT_OVERFLOW | IRQ_EVENT_PENDING)
        s.within("INPUT_OVERFLOW_COUNT", 0xFFFF, 1, 2000)
        s.irq_enable(IRQ_INPUT_OVERFLOW)
        s.clocks(2)
        s.irq(1)
        s.events([event(EVENT_INPUT_OVERFLOW, 1)])
        s.write(clear, IRQ_INPUT_OVERFLOW)
        s.read("INPUT_OVERFLOW_COUNT", 0)
        s.read("IRQ_STATUS", 0)
        s.clocks(2)
        s.irq(0)
        s.irq_enable(0)

    return Case("input", [], x_re, x_im, no_jobs(p), s, flags=flags, overload=True)


def locked_by(result, channel, frame):
    jobs = [job for job in result.jobs if job.channel == channel and job.frame == frame]
    return bool(jobs) and jobs[-1].locks[1] == (1, 1)


def event_reads(script, result, frames, slots, p, extra=None, skip=()):
    """Drain the events at slots of every frame at which no channel job runs."""
    taken = 0
    jobs = sorted(result.jobs, key=lambda job: job_done(job, p))
    for frame in range(frames):
        for slot in slots:
            if (frame, slot) in skip:
                continue
            when = slot_sample(frame, slot, p)
            busy = [job.channel for job in result.jobs if job_start(job, p) <= when < job_done(job, p)]
            assert not busy, f"slot {slot} of frame {frame} is not quiet: {busy}"
            done = [job for job in jobs if job_done(job, p) <= when]
            events = lock_events(done[taken:]) + (extra or {}).get((frame, slot), [])
            taken = len(done)
            script.at(when)
            drain_events(script, events)
    script.at("end")
    drain_events(script, lock_events(jobs[taken:]))


def subband_of_slot(slot, p):
    return front.slot_of(slot, p)


def retune_case(p, coef, profiles):
    """Commit of the firmware example, a move, a disable and a late change under traffic."""
    assert p.SUBBANDS == 256, "the retune test needs the full build"
    rng = np.random.default_rng(21)
    commit_frame = 4
    frames = commit_frame + 2

    # Sub-band 255 is served in the last slot, so its jobs of frame n issue after the boundary
    running = [channel(1, 0, -200, 25000, 0), channel(2, 0, 150, 25000, 0, fine_freq=0x0080),
               channel(30, 42, 200, 25000, 0)]
    running += [channel(3 + k, 255, -250 + 64 * k, 25000, 0, fine_freq=0x0030 * k) for k in range(8)]
    number = 40
    for slot in (1, 2, 3, 5, 8, 13, 19, 25, 48, 56, 64, 75, 110, 120, 132, 140):
        subband = subband_of_slot(slot, p)
        running.append(channel(number, subband, -150 + 7 * (slot % 9), 25000, 0,
                               fine_freq=0x0020 * (slot % 5)))
        running.append(channel(number + 1, subband, 110 - 5 * (slot % 7), 25000, 0))
        number += 2
    quiet_slots = (46, 106, 180)

    example = channel(117, 42, -37, 12500, 1, fine_freq=0x01A2, profile=3)
    moved = channel(10, 0, 40, 25000, 0)
    late = channel(9, 255, 136, 25000, 0, fine_freq=0x0100)
    disabled_channel = number - 1
    disabled = Entry(channel=disabled_channel, enable=False, mod=0, subband=0, bin_offset=0,
                     fine_freq=0, profile=0, halfbands=0, rate_step=0)

    before = {entry.channel: entry for entry, _ in running}
    after = dict(before)
    for entry in (example[0], moved[0], late[0], disabled):
        after[entry.channel] = entry
    epochs = [Epoch(0, before), Epoch(commit_frame + 1, after)]

    count = input_samples(frames, p)
    total = psk_sum(running + [example, moved, late], count, rng) + noise(count, NOISE_RMS, rng)
    x_re, x_im = quantize(total)
    result = records(x_re, x_im, epochs, frames, coef, profiles, p=p)

    # Changed channels restart once at the boundary, the others never after frame 0
    for ch, out in result.records.items():
        restarts = [r.sequence for r in out if r.restart]
        assert len(restarts) == (2 if ch in (9, 10) else 1), (ch, restarts)
    locked = [entry.channel for entry, _ in running
              if locked_by(result, entry.channel, commit_frame - 1)]
    assert len(locked) >= 16, f"only {len(locked)} channels locked before the commit: {locked}"

    s = Script()

    # Locks read back before the commit
    check = slot_sample(commit_frame, 60, p)
    s.at(check)
    for ch in locked[:6] + [9, 10]:
        s.status(ch, status_choices(result, ch, check, p))

    # A rejected commit leaves the active plan as it is
    bad = Entry(channel=500, enable=True, mod=6, subband=5, bin_offset=0, fine_freq=0,
                profile=0, halfbands=0, rate_step=rate_step(25000, 0, p))
    s.at(slot_sample(1, 150, p))
    s.entry(bad)
    s.write("COMMIT", 1)
    s.write("COMMIT", 1, 1)
    s.write("CHAN_DATA0", 0, 1)
    s.poll("COMMIT", COMMIT_PENDING, 0, 3 * p.FRAME_PFB_FRAMES * p.PFB_FRAME_CLOCKS)
    s.read("COMMIT", COMMIT_REJECTED)
    s.read("COMMIT_STATUS", 4 | 500 << 16)
    s.read("IRQ_STATUS", IRQ_COMMIT_REJECTED, IRQ_COMMIT_REJECTED)
    s.write("IRQ_STATUS", IRQ_COMMIT_REJECTED)
    s.entry(replace(bad, enable=False, mod=0, rate_step=0))

    # The commit, a second commit and a shadow write while it is pending
    commit_slot = 150
    s.at(slot_sample(commit_frame, commit_slot, p))
    for entry in (example[0], moved[0], disabled, late[0]):
        s.entry(entry)
    s.irq_enable(IRQ_COMMIT_APPLIED)
    s.write("COMMIT", 1)
    s.write("COMMIT", 1, 1)
    s.write("CHAN_DATA1", 0, 1)
    s.read("COMMIT", COMMIT_PENDING | COMMIT_REJECTED)
    s.irq(0)

    # Applied at the next boundary
    boundary = slot_sample(commit_frame + 1, 0, p)
    s.at(boundary + pfb_sample(1, p))
    s.wait_irq(1, p.PFB_FRAME_CLOCKS)
    s.read("COMMIT", COMMIT_APPLIED)
    s.read("COMMIT_STATUS", 0)
    s.write("IRQ_STATUS", IRQ_COMMIT_APPLIED)
    s.clocks(2)
    s.irq(0)
    s.irq_enable(0)
    s.write("CHAN_INDEX", 9)
    for word, value in enumerate(late[0].words()):
        s.read(f"CHAN_DATA{word}", value)

    # Status of the disabled channel, and of changed ones before their first new job
    s.status(disabled_channel, [(0, 0)])
    s.status(117, [(0, 0)])

    # The old-plan jobs of channels 9 and 10 store status after the boundary, which
    # must not show. Channel 10 may have stored its first new job by this read.
    s.at(boundary + pfb_sample(4, p))
    new_job = [job for job in result.jobs if job.channel == 10 and job.frame == commit_frame + 1]
    s.status(10, [(0, 0), new_job[0].status])
    s.at(slot_sample(commit_frame + 1, 30, p))
    s.status(9, [(0, 0)])

    event_reads(s, result, frames, quiet_slots, p,
                extra={(commit_frame + 1, quiet_slots[0]):
                       [event(EVENT_COMMIT_APPLIED, (commit_frame + 1) & 0xFF)],
                       (2, quiet_slots[0]): [event(EVENT_COMMIT_REJECTED, 4 | 500 << 4)]},
                skip={(1, quiet_slots[-1])})
    return Case("retune", [entry for entry, _ in running], x_re, x_im, result, s,
                frames=frames)


NO_LOCK = LoopConfig(timing_lock_threshold=0, carrier_lock_threshold=0)


def drop_case(p, coef, profiles):
    """Record FIFO filled with ready held low, drops counted, records resumed."""
    assert p.SUBBANDS == 256, "the drop test needs the full build"
    depth = REG["RECORD_FIFO_DEPTH"]
    rng = np.random.default_rng(31)
    frames = 2

    # Groups of channels on even slots, far enough apart that the records of
    # one group have all arrived before the next group's first record
    layout = [(8, 25000)] * 15 + [(1, 12500)] + [(1, 25000)] * 9 + [(8, 25000)] * 3
    specs = []
    groups = []
    number = 0
    for index, (size, baud) in enumerate(layout):
        slot = 2 * index
        subband = subband_of_slot(slot, p)
        members = []
        for k in range(size):
            halfbands = 0 if baud == 25000 else 1
            spec = channel(number, subband, -224 + 64 * k, baud, halfbands)
            specs.append(spec)
            members.append(number)
            number += 1
        groups.append((slot, members))
    plan = {entry.channel: entry for entry, _ in specs}

    count = input_samples(frames, p)
    # Scaled so that the sum of 154 channels stays below the overload threshold
    x_re, x_im = quantize(0.25 * psk_sum(specs, count, rng) + noise(count, NOISE_RMS, rng))
    result = records(x_re, x_im, [Epoch(0, plan)], frames, coef, profiles, NO_LOCK, p=p)

    # Records of frame 0 in arrival order, group by group
    by_job = {(job.channel, job.frame): job for job in result.jobs}
    held = 0
    dropped = {}
    drop_jobs = []
    crossing = None
    for slot, members in groups:
        jobs = [by_job[(ch, 0)] for ch in members]
        total = sum(len(job.records) for job in jobs)
        if held + total <= depth:
            held += total
            continue
        if held < depth:
            assert len(jobs) == 1, f"the FIFO fills inside group of slot {slot} with {len(jobs)} jobs"
            keep = depth - held
            assert 0 < keep < total, "the FIFO fills at a job boundary"
            crossing = (jobs[0].channel, keep)
            held = depth
        for job in jobs:
            keep = crossing[1] if job.channel == crossing[0] else 0
            lost = job.records[keep:]
            dropped[job.channel] = dropped.get(job.channel, 0) + len(lost)
            drop_jobs.append(job.channel)
            for record in lost:
                result.records[job.channel].remove(record)
    assert crossing is not None, "the FIFO never fills"
    for ch, lost in dropped.items():
        word0, word1 = result.status[ch]
        result.status[ch] = (word0, word1 | min(lost, 0xFFFF) << 16)
    total_dropped = sum(dropped.values())

    s = Script()
    s.write("LOCK_THRESHOLD", 0)
    s.irq_enable(IRQ_RECORD_DROP)

    # Ready returns once the last group of frame 0 has finished
    resume = slot_sample(0, groups[-1][0] + 20, p)
    s.at(resume)
    s.irq(1)
    s.read("RECORD_DROP_COUNT", total_dropped)
    s.read("IRQ_STATUS", IRQ_RECORD_DROP | IRQ_EVENT_PENDING)
    s.read("EVENT_STATUS", len(drop_jobs))
    s.events([event(EVENT_RECORD_DROP, ch) for ch in drop_jobs])
    s.ready(50)
    s.write("IRQ_STATUS", IRQ_RECORD_DROP)
    s.clocks(2)
    s.irq(0)
    s.irq_enable(0)
    s.write("RECORD_DROP_COUNT", 0)
    s.read("RECORD_DROP_COUNT", 0)
    s.read("IRQ_STATUS", 0)
    return Case("drop", list(plan.values()), x_re, x_im, result, s, ready_percent=0,
                frames=frames)


def gain_track(jobs, cfg=LoopConfig()):
    """AGC gain after every read sample of one channel's jobs, and the job of each sample."""
    from gdc_model.symbol import agc_update
    gain = 0
    track = []
    owner = []
    for index, job in enumerate(jobs):
        if job.restart:
            gain = 0
        for re_part, im_part in zip(job.cond_re, job.cond_im):
            gain = agc_update((int(re_part), int(im_part)), gain, cfg)
            track.append(gain)
            owner.append(index)
    return np.array(track), np.array(owner)


def recovery_bound(deficit, halfbands, cfg=LoopConfig()):
    """Read samples after which the gain is back within 1/8, design description 9.2."""
    shift = cfg.agc_shift
    extra = {0: 0, 1: 11, 2: 16}[halfbands]
    slope = int(np.ceil(2 ** (shift - 2) * max(0.0, deficit - 4)))
    decay = int(np.ceil(np.log(8 * min(deficit, 4)) / -np.log(1 - 2.0 ** -shift))) if deficit > 0.125 else 0
    return extra + slope + decay + max(2, 2 ** (shift - 2))


def overload_case(p, coef, profiles):
    """Full-scale clipping burst into a channel's band, flagged records, AGC recovery."""
    rng = np.random.default_rng(41)
    target_subband = subband_of_slot(3, p)
    target = channel(200, target_subband, 60, 25000, 0)
    others = [channel(201, target_subband, -180, 25000, 0),
              channel(202, subband_of_slot(40, p), 30, 12500, 1),
              channel(203, subband_of_slot(120, p), -90, 25000, 0)]
    plan = {entry.channel: entry for entry, _ in [target] + others}
    slot = 3

    frames = 6
    count = input_samples(frames, p)
    frequency = channel_frequency(target[0]) + 1000.0
    time = np.arange(count)
    tone = AMPLITUDE * np.exp(2j * np.pi * frequency / INPUT_RATE * time)
    clean = tone + psk_sum(others, count, rng) + noise(count, NOISE_RMS, rng)

    # Burst after the input of the target's job of frame 1
    first = front.job_end(target_subband, 1, p) + 10
    length = 80
    burst = clean.copy()
    where = slice(pfb_sample(first, p), pfb_sample(first + length, p))
    burst[where] += 1.6 * 32767 * np.exp(2j * np.pi * frequency / INPUT_RATE * time[where])
    x_re, x_im = quantize(burst)
    clean_re, clean_im = quantize(clean)

    detected = front.overload(x_re, x_im, p=p)
    assert len(detected.events) == 1, detected.events
    flag = lambda job: front.job_overloaded(detected.frames, job.entry.subband, job.frame, p)
    result = records(x_re, x_im, [Epoch(0, plan)], frames, coef, profiles, NO_LOCK, p=p,
                     overload=flag)
    reference = records(clean_re, clean_im, [Epoch(0, plan)], frames, coef, profiles, NO_LOCK, p=p)

    # Recovery of the target by the rule of the design description, on the model
    jobs = [job for job in result.jobs if job.channel == 200]
    flags = [job.overload for job in jobs]
    assert flags[:2] == [False, False] and flags[2], flags
    restart = flags.index(False, 2)
    track, owner = gain_track(jobs)
    track_clean, _ = gain_track([job for job in reference.jobs if job.channel == 200])
    deficit = float(np.max(track_clean - track)) / 65536
    bound = recovery_bound(deficit, 0)
    start = int(np.nonzero(owner == restart)[0][0])
    assert np.all(np.abs(track[start + bound:] - track_clean[start + bound:]) <= 8192), "model misses 9.2"
    ends = [int(np.nonzero(owner == k)[0][-1]) + 1 for k in range(len(jobs))]
    recovered = [k for k in range(restart, len(jobs)) if ends[k] - start >= bound]
    assert recovered, f"no job ends {bound} samples after the count starts"

    def gain_field(job):
        value = job.status[0] >> 16
        return value - (1 << 16) if value & 0x8000 else value

    steady = gain_field(jobs[1])
    assert gain_field(jobs[2]) < steady - 32, "the burst does not pull the gain down"
    for k in recovered:
        assert abs(gain_field(jobs[k]) - steady) <= 32, (k, gain_field(jobs[k]), steady)

    s = Script()
    s.write("LOCK_THRESHOLD", 0)
    s.irq_enable(IRQ_ADC_OVERLOAD)
    for k, job in enumerate(jobs):
        when = slot_sample(job.frame, slot + 30, p)
        s.at(when)
        s.status(200, status_choices(result, 200, when, p), tag="recovery" if k in recovered else "-")

    # Flag, event and interrupt after the burst
    after = pfb_sample(first + length + 8, p)
    s.at(after)
    s.irq(1)
    s.read("IRQ_STATUS", IRQ_ADC_OVERLOAD | IRQ_EVENT_PENDING)
    s.events([event(EVENT_ADC_OVERLOAD, detected.events[0][1])])
    s.write("IRQ_STATUS", IRQ_ADC_OVERLOAD)
    s.read("IRQ_STATUS", 0)
    s.clocks(2)
    s.irq(0)
    s.irq_enable(0)
    print(f"overload: deficit {deficit:.2f}, bound {bound} samples, recovered jobs {recovered}, "
          f"flagged {sum(job.overload for job in result.jobs)} of {len(result.jobs)} jobs")
    return Case("overload", list(plan.values()), x_re, x_im, result, s, frames=frames,
                overload=True)


def lock_case(p, coef, profiles):
    """Lock-set events of opened channels and lock-clear events of a removed signal."""
    rng = np.random.default_rng(51)
    frames = 10
    removal = 6
    specs = []
    for index, slot in enumerate((0, 2, 5, 8, 13, 19, 25)):
        subband = subband_of_slot(slot, p)
        specs.append(channel(300 + 2 * index, subband, -120 + 11 * index, 25000, 0))
        specs.append(channel(301 + 2 * index, subband, 100 - 13 * index, 25000, 0,
                             fine_freq=0x0040 * index))
    plan = {entry.channel: entry for entry, _ in specs}
    count = input_samples(frames, p)

    # Signals of their own, so that removing one leaves the others as they were
    signals = {entry.channel: AMPLITUDE * psk_signal(count, baud, channel_frequency(entry),
                                                     np.random.default_rng(1000 + entry.channel))
               for entry, baud in specs}
    background = noise(count, NOISE_RMS, rng)
    x_re, x_im = quantize(sum(signals.values()) + background)
    first = records(x_re, x_im, [Epoch(0, plan)], removal, coef, profiles, p=p)

    # The carrier lock flag needs a dwell of 64 records after acquisition, so
    # the signals are removed only after six frames (192 symbols at 25 kbaud)
    removed = [ch for ch in sorted(plan) if locked_by(first, ch, removal - 1)][:2]
    assert removed, f"no channel locked by the end of frame {removal - 1}"
    stop = slot_sample(removal, 0, p)
    for ch in removed:
        signals[ch][stop:] = 0
    x_re, x_im = quantize(sum(signals.values()) + background)
    result = records(x_re, x_im, [Epoch(0, plan)], frames, coef, profiles, p=p)

    events = lock_events(result.jobs)
    clears = [e for e in events if not e >> 13 & 1]
    sets = [e for e in events if e >> 13 & 1]
    assert sets and any(e & 0x7FF in removed for e in clears), "no lock clear after the removal"

    s = Script()
    s.irq_enable(IRQ_LOCK_CHANGE)

    # STATUS read back to back while the jobs of a channel end, both words from one job
    def differs(ch, frame):
        when = slot_sample(frame, front.slot_of(plan[ch].subband, p), p)
        choices = status_choices(result, ch, when, p)
        return len({w0 for w0, _ in choices}) == 2 and len({w1 for _, w1 in choices}) == 2

    watched = max(sorted(plan), key=lambda ch: sum(differs(ch, f) for f in range(1, frames)))
    slot = front.slot_of(plan[watched].subband, p)
    for frame in range(1, frames):
        when = slot_sample(frame, slot, p)
        s.at(when)
        s.status(watched, status_choices(result, watched, when, p), repeat=400)
    print(f"lock: STATUS of channel {watched} watched, both words change in "
          f"{sum(differs(watched, f) for f in range(1, frames))} of {frames - 1} frames")

    taken = 0
    jobs = sorted(result.jobs, key=lambda job: job_done(job, p))
    for frame in range(frames):
        when = slot_sample(frame, 46, p)
        done = [job for job in jobs if job_done(job, p) <= when]
        news = lock_events(done[taken:])
        taken = len(done)
        s.at(when)
        if news:
            s.irq(1)
            s.read("IRQ_STATUS", IRQ_LOCK_CHANGE | IRQ_EVENT_PENDING)
            drain_events(s, news)
            s.write("IRQ_STATUS", IRQ_LOCK_CHANGE)
            s.clocks(2)
            s.irq(0)
        s.read("IRQ_STATUS", 0)
    s.at("end")
    s.irq_enable(0)
    drain_events(s, lock_events(jobs[taken:]))
    print(f"lock: {len(sets)} set and {len(clears)} clear events")
    return Case("lock", list(plan.values()), x_re, x_im, result, s, frames=frames)


# Overrun plan, slot -> channels. Admitted from idle, and one more channel in
# slot 0, 1, 2, 5, 7, 254 or 255 is rejected.
OVERRUN_SLOTS = {0: 33, 1: 18, 2: 48, 3: 40, 4: 33, 6: 53, 8: 13, 252: 20, 254: 16, 255: 25}

# One sample per 6.1 clocks, 23% above the nominal rate and inside the input limit
OVERRUN_PERIOD_MILLI = 6100


def overrun_case(p, coef, profiles):
    """An admitted plan at the load limit overruns the pool from a fast source."""
    assert p.SUBBANDS == 256, "the overrun test needs the full build"
    rng = np.random.default_rng(61)
    frames = 2

    counts = plans.by_slot(OVERRUN_SLOTS, p)
    entries = plans.fill(counts, p)
    plan = {entry.channel: entry for entry in entries}
    check = admission.Admission(p)
    assert check.check(plan)[0].applied, "the overrun plan is rejected"
    for slot in (0, 1, 2, 5, 7, 254, 255):
        more = plans.fill(plans.by_slot({**OVERRUN_SLOTS, slot: OVERRUN_SLOTS.get(slot, 0) + 1}, p), p)
        assert not check.check({e.channel: e for e in more})[0].applied, f"slot {slot} takes one more"

    # Which forward jobs find every buffer held, decided with room at both corners
    slot_clocks = pool.slot_clocks_of(OVERRUN_PERIOD_MILLI / 1000, p)
    outcome = pool.claims(counts, frames, slot_clocks, p)
    lost = [(claim.frame, claim.subband) for claim in outcome if claim.dropped]
    assert [claim.frame for claim in outcome if claim.dropped] == [0, 1], lost
    first, second = [claim for claim in outcome if claim.dropped]

    specs = [(entry, 25000.0) for entry in entries]
    count = input_samples(frames, p)
    x_re, x_im = quantize(0.15 * psk_sum(specs, count, rng) + noise(count, NOISE_RMS, rng))
    result = records(x_re, x_im, [Epoch(0, plan)], frames, coef, profiles, NO_LOCK, p=p,
                     dropped=set(lost))
    skipped = [entry.channel for entry in entries if entry.subband == first.subband]

    s = Script()
    s.write("LOCK_THRESHOLD", 0)
    s.irq_enable(IRQ_SUBBAND_OVERRUN)

    # Each drop shows in the counter, the interrupt and one event, and nothing before it
    for claim, total in ((first, 1), (second, 2)):
        s.at(slot_sample(claim.frame, claim.slot - 1, p))
        s.irq(0)
        s.read("SUBBAND_OVERRUN_COUNT", total - 1)
        s.read("EVENT_STATUS", 0)
        s.at(slot_sample(claim.frame, claim.slot + 32, p))
        s.irq(1)
        s.read("SUBBAND_OVERRUN_COUNT", total)
        s.read("IRQ_STATUS", IRQ_SUBBAND_OVERRUN | IRQ_EVENT_PENDING)
        s.read("EVENT_STATUS", 1)
        s.events([event(EVENT_SUBBAND_OVERRUN, claim.subband | (claim.frame & 0xFF) << 8)])
        s.write("IRQ_STATUS", IRQ_SUBBAND_OVERRUN)
        s.clocks(2)
        s.irq(0)
    # The channels of the first drop have not run yet
    s.at(slot_sample(first.frame, first.slot + 32, p))
    s.status(skipped[0], [(0, 0)])

    s.at("end")
    s.irq_enable(0)
    s.read("SUBBAND_OVERRUN_COUNT", len(lost))
    s.write("SUBBAND_OVERRUN_COUNT", 0)
    s.read("SUBBAND_OVERRUN_COUNT", 0)
    s.read("IRQ_STATUS", 0)
    s.read("EVENT_STATUS", 0)
    return Case("overrun", entries, x_re, x_im, result, s, frames=frames,
                adc_period_milli=OVERRUN_PERIOD_MILLI, pool_overruns=len(lost))


# The overrun plan repeated in four groups of slots 64 apart, from a source of
# one sample per 6.25 clocks, 17% above the nominal rate. Each group drops one
# forward job in frame 0, and the groups run alike because slots are a whole
# number of clocks long.
TWO_WAITING_GROUPS = (0, 64, 128, 192)
TWO_WAITING_PERIOD_MILLI = 6250


def two_waiting_case(p, coef, profiles):
    """Rejected commits that end in the clock of an overrun event."""
    assert p.SUBBANDS == 256, "the two_waiting test needs the full build"
    rng = np.random.default_rng(81)
    frames = 1

    slots = {(slot + group) % p.SLOTS: count for group in TWO_WAITING_GROUPS
             for slot, count in OVERRUN_SLOTS.items()}
    counts = plans.by_slot(slots, p)
    entries = plans.fill(counts, p)
    plan = {entry.channel: entry for entry in entries}
    check = admission.Admission(p)
    assert check.check(plan)[0].applied, "the two_waiting plan is rejected"

    slot_clocks = pool.slot_clocks_of(TWO_WAITING_PERIOD_MILLI / 1000, p)
    assert slot_clocks == int(slot_clocks)
    lost = [claim for claim in pool.claims(counts, frames, slot_clocks, p) if claim.dropped]
    assert len(lost) == len(TWO_WAITING_GROUPS), lost

    # A shadow entry with an undefined modulation, so every later commit is
    # rejected by the range check after the count walk
    bad = Entry(channel=p.CHANNELS - 1, mod=5, subband=3, bin_offset=0, profile=0, halfbands=0,
                rate_step=rate_step(25000, 0, p))
    outcome = check.check({**plan, bad.channel: bad})[0]
    assert not outcome.applied
    rejected = event(EVENT_COMMIT_REJECTED, outcome.reason | outcome.channel << 4)
    status = outcome.reason | outcome.channel << 16

    # Noise alone, because the test is about timing and the signals of 1,196
    # channels would take most of the vector time
    count = input_samples(frames, p)
    x_re, x_im = quantize(noise(count, 4 * NOISE_RMS, rng))
    result = records(x_re, x_im, [Epoch(0, plan)], frames, coef, profiles, NO_LOCK, p=p,
                     dropped={(claim.frame, claim.subband) for claim in lost})

    s = Script()
    s.write("LOCK_THRESHOLD", 0)
    s.entry(bad)
    s.at(slot_sample(0, lost[0].slot - 2, p))
    s.add("collide", int(slot_clocks), f"{status:08x}", f"{rejected:08x}", len(lost),
          *[f"{claim.frame} {claim.slot} "
            f"{event(EVENT_SUBBAND_OVERRUN, claim.subband | (claim.frame & 0xFF) << 8):08x}"
            for claim in lost])
    s.at("end")
    s.read("SUBBAND_OVERRUN_COUNT", len(lost))
    s.write("SUBBAND_OVERRUN_COUNT", 0)
    s.read("IRQ_STATUS", IRQ_COMMIT_REJECTED | IRQ_SUBBAND_OVERRUN)
    s.write("IRQ_STATUS", IRQ_COMMIT_REJECTED | IRQ_SUBBAND_OVERRUN)
    s.read("IRQ_STATUS", 0)
    s.read("EVENT_STATUS", 0)
    return Case("two_waiting", entries, x_re, x_im, result, s, frames=frames,
                adc_period_milli=TWO_WAITING_PERIOD_MILLI, pool_overruns=len(lost))


def input_rate_case(p, coef, profiles):
    """Input at the fastest rate that the interface section allows, with no drop."""
    rng = np.random.default_rng(71)
    frames = 2
    specs = [channel(117, 42 if p.SUBBANDS == 256 else 10, -37, 12500, 1, fine_freq=0x01A2, profile=3),
             channel(5, 21, 40, 25000, 0),
             channel(6, 18, -7, 6250, 2, fine_freq=0x0040)]
    plan = {entry.channel: entry for entry, _ in specs}
    count = input_samples(frames, p)
    x_re, x_im = quantize(psk_sum(specs, count, rng) + noise(count, NOISE_RMS, rng))
    result = records(x_re, x_im, [Epoch(0, plan)], frames, coef, profiles, p=p)

    # Groups of 65 samples two clocks apart and a pause of 600 clocks, so that any
    # 130 consecutive samples span at least 780 clocks, over 100 slots of frame 0
    # and over the priming
    flags = {}
    for first, stop in ((pfb_sample(100, p), pfb_sample(400, p)),
                        (slot_sample(0, 100, p), slot_sample(0, 200, p))):
        for group in range(first, stop, 65):
            flags[group] = FLAG_PAUSE
            for index in range(group + 1, min(group + 65, stop)):
                flags[index] = FLAG_PAIR

    s = Script()
    s.at(slot_sample(0, 200, p))
    s.read("INPUT_OVERFLOW_COUNT", 0)
    s.read("IRQ_STATUS", 0, IRQ_INPUT_OVERFLOW)
    s.at("end")
    drain_events(s, lock_events(result.jobs))
    return Case("input_rate", list(plan.values()), x_re, x_im, result, s, flags=flags,
                frames=frames)


# -----------------------------------------------------------------------------
# Lock target
# -----------------------------------------------------------------------------

LOCK_FRAMES       = 10
LOCK_LIMIT        = 300
LOCK_BAUD         = 25000.0
LOCK_AMPLITUDE    = 1500.0
LOCK_ROLLOFF      = 0.35
LOCK_NOISE_EDGE   = 20e3
LOCK_PERIOD_MILLI = 6050
LOCK_PROFILE      = 1
LOCK_SEED         = 45
LOCK_PAD_SYMBOLS  = 16
FRAME_SECONDS     = 512 * 128 / INPUT_RATE


@dataclass
class LockChannel:
    channel: int
    subband: int
    bin_offset: int
    mod: int
    esn0_db: float
    ppm: float
    carrier_hz: float
    offset: float           # centre of symbol 0 after input sample 0, in symbols
    realization: int = 0    # data and noise seed of the channel, with LOCK_SEED

    @property
    def baud(self):
        return LOCK_BAUD * (1.0 + self.ppm * 1e-6)

    def entry(self):
        return Entry(channel=self.channel, mod=self.mod, subband=self.subband,
                     bin_offset=self.bin_offset, profile=LOCK_PROFILE, halfbands=0,
                     rate_step=rate_step(LOCK_BAUD, 0))

    def label(self):
        name = "8PSK" if self.mod == MOD_8PSK else "QPSK"
        return (f"{name}_{self.esn0_db:.0f}dB_{self.ppm:+.0f}ppm_{self.carrier_hz:+.0f}Hz"
                f"_t{self.offset:.2f}")


# Channels 220 and 221 start close to a symbol centre, the hard start of the
# timing loop, and take realizations picked as hard among the first 24 of
# their seeds
LOCK_CHANNELS = [
    LockChannel(200, 6,  -240, MOD_QPSK, 10.0,  200,  300, 0.00),
    LockChannel(201, 6,  -120, MOD_QPSK, 10.0, -200, -300, 0.90),
    LockChannel(202, 6,     0, MOD_QPSK, 10.0,  200, -300, 0.33),
    LockChannel(203, 6,   120, MOD_QPSK, 10.0, -200,  300, 0.54),
    LockChannel(204, 9,  -240, MOD_QPSK, 10.0,  200,  300, 0.75),
    LockChannel(205, 9,     0, MOD_QPSK, 16.0, -200, -300, 0.05),
    LockChannel(206, 9,   240, MOD_QPSK, 16.0,  200, -300, 0.93),
    LockChannel(207, 13, -120, MOD_QPSK, 16.0, -200,  300, 0.19),
    LockChannel(208, 13,    0, MOD_QPSK, 16.0,  200,  300, 0.40),
    LockChannel(209, 13,  120, MOD_QPSK, 16.0, -200, -300, 0.61),
    LockChannel(210, 13,  240, MOD_8PSK, 16.0,  200, -300, 0.82),
    LockChannel(211, 22, -240, MOD_8PSK, 16.0, -200,  300, 0.97),
    LockChannel(212, 22,    0, MOD_8PSK, 16.0,  200,  300, 0.12),
    LockChannel(213, 25, -120, MOD_8PSK, 16.0, -200, -300, 0.47),
    LockChannel(214, 25,  120, MOD_8PSK, 16.0,  200, -300, 0.88),
    LockChannel(220, 22,  120, MOD_8PSK, 16.0, -200,  300, 0.83, realization=3),
    LockChannel(221, 22,  240, MOD_8PSK, 16.0,  200, -300, 0.91, realization=2),
]


def lock_prototype(p):
    """Kaiser-windowed sinc, beta 9, cut-off 200 kHz, peak at the largest code."""
    taps = signal.firwin(p.PFB_TAPS, 200e3, window=("kaiser", 9.0), fs=INPUT_RATE)
    top = 2 ** (p.PFB_COEF_W - 1) - 1
    return np.round(taps * top / np.max(taps)).astype(np.int64)


def lock_profiles(p):
    """The stock profiles with a plain root-raised cosine of roll-off 0.35 in one slot."""
    table = np.array(filters.load_profiles(p), dtype=np.int64).reshape(p.PROFILES, p.PROFILE_BINS)
    freq = (np.arange(p.PROFILE_BINS) - p.PROFILE_BINS // 2) * BIN_STEP
    top = 2 ** (p.PROFILE_COEF_W - 1) - 1
    table[LOCK_PROFILE] = np.round(top * filters.rrc_response(freq, LOCK_BAUD, LOCK_ROLLOFF))
    return table


def lock_signal(spec, count, rng):
    """Root-raised-cosine PSK of one channel with white noise across its own band.

    Signal and noise are built as spectra of a padded record, so the pulse is
    the exact band-limited one and the noise is flat across the matched
    filter. Es is the amplitude squared over the symbol rate.
    """
    pad = int(LOCK_PAD_SYMBOLS * INPUT_RATE / LOCK_BAUD)
    length = sp_fft.next_fast_len(count + 2 * pad)
    freq = np.fft.fftfreq(length, 1.0 / INPUT_RATE)
    spectrum = np.zeros(length, dtype=complex)

    # Data
    order = 8 if spec.mod == MOD_8PSK else 4
    first = -LOCK_PAD_SYMBOLS // 2
    last = int(np.ceil(count / INPUT_RATE * spec.baud)) + LOCK_PAD_SYMBOLS // 2
    index = rng.integers(0, order, last - first)
    if spec.mod == MOD_8PSK:
        data = np.exp(1j * np.pi / 4 * index)
    else:
        data = np.exp(1j * (np.pi / 4 + np.pi / 2 * index))
    centres = pad / INPUT_RATE + (np.arange(first, last) + spec.offset) / spec.baud
    band = np.nonzero(np.abs(freq) < (1 + LOCK_ROLLOFF) * spec.baud / 2)[0]
    shape = filters.rrc_response(freq[band], spec.baud, LOCK_ROLLOFF) * INPUT_RATE / spec.baud
    spectrum[band] = LOCK_AMPLITUDE * shape * (np.exp(-2j * np.pi * np.outer(freq[band], centres)) @ data)

    # Noise
    inside = np.nonzero(np.abs(freq) < LOCK_NOISE_EDGE)[0]
    density = LOCK_AMPLITUDE ** 2 / spec.baud / 10 ** (spec.esn0_db / 10)
    scale = np.sqrt(density * length * INPUT_RATE / 2)
    spectrum[inside] += scale * (rng.standard_normal(len(inside)) + 1j * rng.standard_normal(len(inside)))

    baseband = sp_fft.ifft(spectrum)[pad:pad + count]
    turn = 2 * np.pi * (channel_frequency(spec.entry()) + spec.carrier_hz) / INPUT_RATE
    return baseband * np.exp(1j * (turn * np.arange(count) + rng.uniform(0, 2 * np.pi)))


def lock_symbols(spec, frames):
    """Elapsed time times the channel's symbol rate, rounded as in the load tests."""
    return int(round(frames * FRAME_SECONDS * spec.baud))


def lock_rows(result, channels, frames):
    """Records, first record with both flags and drops after it, per channel."""
    rows = []
    for spec in channels:
        out = result.records.get(spec.channel, [])
        both = np.array([r.timing_lock and r.carrier_lock for r in out], dtype=bool)
        first = int(np.argmax(both)) if both.any() else -1
        drops = int(np.sum(both[first:-1] & ~both[first + 1:])) if first >= 0 else 0
        met = (0 <= first <= LOCK_LIMIT and drops == 0
               and abs(len(out) - lock_symbols(spec, frames)) <= 1)
        rows.append((spec, len(out), first, drops, met))
    return rows


def lock_target_case(p, coef, profiles):
    """Seventeen PSK channels at the lock target's offsets, lock within 300 symbols."""
    frames = LOCK_FRAMES
    channels = LOCK_CHANNELS
    plan = {spec.channel: spec.entry() for spec in channels}
    coef = lock_prototype(p)
    profiles = lock_profiles(p)

    # No forward job may find the pool full at this source rate
    counts = {}
    for spec in channels:
        counts[spec.subband] = counts.get(spec.subband, 0) + 1
    slot_clocks = pool.slot_clocks_of(LOCK_PERIOD_MILLI / 1000, p)
    assert not any(claim.dropped for claim in pool.claims(counts, frames, slot_clocks, p))

    # Made over whole frames, so that both builds take the same samples
    count = input_samples(frames, p)
    span = p.PFB_DECIMATION * (front.first_frame(p) + p.FRAME_PFB_FRAMES * frames)
    total = np.zeros(span, dtype=complex)
    for spec in channels:
        rng = np.random.default_rng((LOCK_SEED, spec.channel, spec.realization))
        total += lock_signal(spec, span, rng)
    x_re, x_im = quantize(total[:count])
    result = records(x_re, x_im, [Epoch(0, plan)], frames, coef, profiles, p=p)

    print("lock_target: model, channel, records, elapsed time times rate, lock record, drops")
    for spec, got, first, drops, met in lock_rows(result, channels, frames):
        exact = frames * FRAME_SECONDS * spec.baud
        print(f"lock_target: {spec.channel:4d} {spec.label():34s} {got:4d} {exact:8.3f} "
              f"{first if first >= 0 else 'none':>5} {drops:3d} {'met' if met else 'missed'}")

    s = Script()
    s.at("end")
    drain_events(s, lock_events(result.jobs))
    rows = [(spec.channel, lock_symbols(spec, frames), spec.label()) for spec in channels]
    return Case("lock_target", list(plan.values()), x_re, x_im, result, s, frames=frames,
                adc_period_milli=LOCK_PERIOD_MILLI, coef=coef, profiles=profiles, lock_rows=rows)


def build_of_testbench():
    text = (ROOT / "dv" / "top" / "tb.f").read_text()
    if "+define+GDC_REDUCED" in text or "gdc_reduced.f" in text:
        return "reduced"
    return "full"


SCENARIOS = {
    "registers": registers_case,
    "input": input_case,
    "retune": retune_case,
    "drop": drop_case,
    "overload": overload_case,
    "lock": lock_case,
    "overrun": overrun_case,
    "input_rate": input_rate_case,
    "two_waiting": two_waiting_case,
    "lock_target": lock_target_case,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--test", action="append")
    parser.add_argument("--build", choices=("full", "reduced"), default=None)
    args = parser.parse_args()

    p = params.build(args.build or build_of_testbench())
    table = tests(p)
    names = args.test or sorted(set(table) | set(SCENARIOS))
    for name in names:
        if name in SCENARIOS:
            case = SCENARIOS[name](p, filters.load_prototype(p), filters.load_profiles(p))
            config = write_case(case, args.out, p)
        elif name in table:
            config = write_test(table[name], args.out, p)
        else:
            parser.error(f"unknown test {name}")
        print(f"{name}: {config['samples_0']} samples, "
              f"{config.get('records_1', config['records_0'])} records")
    return 0


if __name__ == "__main__":
    sys.exit(main())
