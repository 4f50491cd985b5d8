#!/usr/bin/env python3
# =============================================================================
# vectors.py : stimulus and expectations of the load tests
# =============================================================================

import argparse
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from gdc_model import admission, filters, front, metrics, params, plans, twin  # noqa: E402
from gdc_model.schedule import Entry, Epoch, frame_number, input_samples, rate_step, records  # noqa: E402
from gdc_model.schedule import MOD_QPSK  # noqa: E402
from gdc_model.symbol import LoopConfig  # noqa: E402

SUBBAND_RATE = 400e3
FRAME_TIME   = 1.28e-3
WANTED_OFFSET = 1234.5
POSITIONS     = 64
BIN_FRACTION  = 0.37

LOAD_INPUT_RMS = 3000.0
LOAD_NOISE_RMS = 30.0


# -----------------------------------------------------------------------------
# Phases and tests
# -----------------------------------------------------------------------------

@dataclass
class Phase:
    entries: list
    x_re: np.ndarray
    x_im: np.ndarray
    records: bool = False
    measure: dict = field(default_factory=dict)   # channel -> (kind, scale, label)
    twin: bool = False
    commit: dict = None                           # commit made while the input plays
    epochs: list = None                           # plans by activation frame, if not one


@dataclass
class Test:
    name: str
    frames: int
    ready_percent: int
    phases: list
    symbols_per_channel: int = 0


def quantize(x):
    x_re, x_im = metrics.quantize_input(x)
    peak = max(np.max(np.abs(x_re)), np.max(np.abs(x_im)))
    assert peak < 0x7000, "input would flag overload"
    return np.asarray(x_re, dtype=np.int64), np.asarray(x_im, dtype=np.int64)


# -----------------------------------------------------------------------------
# Throughput with eight 25 kbaud QPSK channels in every sub-band
# -----------------------------------------------------------------------------

def load_plan(p):
    plan = []
    for subband in range(p.SUBBANDS):
        for k in range(8):
            offset = -224 + 64 * k + (subband * 5 + k * 3) % 17 - 8
            profile = (subband + k) % 2
            plan.append(Entry(channel=8 * subband + k, mod=MOD_QPSK, subband=subband,
                              bin_offset=offset, fine_freq=0, profile=profile, halfbands=0,
                              rate_step=rate_step(25000.0, 0, p)))
    return plan


def rrc_pulse(per_symbol, rolloff, span=8):
    t = (np.arange(span * per_symbol + 1) - span * per_symbol / 2) / per_symbol
    pulse = np.zeros_like(t)
    for index, value in enumerate(t):
        if abs(value) < 1e-9:
            pulse[index] = 1 - rolloff + 4 * rolloff / np.pi
        elif abs(abs(4 * rolloff * value) - 1) < 1e-9:
            pulse[index] = rolloff / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * rolloff))
                                                  + (1 - 2 / np.pi) * np.cos(np.pi / (4 * rolloff)))
        else:
            pulse[index] = ((np.sin(np.pi * value * (1 - rolloff))
                             + 4 * rolloff * value * np.cos(np.pi * value * (1 + rolloff)))
                            / (np.pi * value * (1 - (4 * rolloff * value) ** 2)))
    return pulse / np.sqrt(np.sum(pulse ** 2))


def load_stimulus(plan, count, p, rng):
    """Sum of every channel, built per sub-band at 400 ksample/s and placed by FFT."""
    decimation = p.PFB_DECIMATION
    assert count % decimation == 0
    length = count // decimation
    pulses = {}
    for entry in plan:
        if entry.profile not in pulses:
            rate, rolloff = filters.PROFILE_RRC[entry.profile]
            per_symbol = int(SUBBAND_RATE / rate)
            pulses[entry.profile] = (per_symbol, rrc_pulse(per_symbol, rolloff))
    n = np.arange(length)
    spectrum = np.zeros(count, dtype=complex)
    by_subband = {}
    for entry in plan:
        by_subband.setdefault(entry.subband, []).append(entry)

    for subband, members in by_subband.items():
        baseband = np.zeros(length, dtype=complex)
        for entry in members:
            per_symbol, pulse = pulses[entry.profile]
            symbols = np.exp(1j * (np.pi / 4 + np.pi / 2 * rng.integers(0, 4, length // per_symbol + 1)))
            impulses = np.zeros(length, dtype=complex)
            start = int(rng.integers(0, per_symbol))
            impulses[start::per_symbol] = symbols[:len(impulses[start::per_symbol])]
            shaped = np.convolve(impulses, pulse, mode="same")
            offset = entry.bin_offset * filters.BIN_SPACING
            baseband += shaped * np.exp(1j * (2 * np.pi * offset / SUBBAND_RATE * n
                                              + rng.uniform(0, 2 * np.pi)))
        # Sub-band spacing is exactly half the sub-band rate, so its bins line up
        block = np.fft.fftshift(np.fft.fft(baseband))
        centre = subband * (length // 2) if subband < 128 else (subband - 256) * (length // 2)
        index = (centre + np.arange(length) - length // 2) % count
        np.add.at(spectrum, index, block * decimation)

    x = np.fft.ifft(spectrum)
    x *= LOAD_INPUT_RMS / np.sqrt(np.mean(np.abs(x) ** 2))
    x += LOAD_NOISE_RMS / np.sqrt(2) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return quantize(x)


def throughput_test(p):
    frames = 4
    plan = load_plan(p)
    count = input_samples(frames, p)
    x_re, x_im = load_stimulus(plan, count, p, np.random.default_rng(7))
    return Test("throughput", frames, 50, [Phase(plan, x_re, x_im, records=True)],
                symbols_per_channel=int(round(frames * FRAME_TIME * 25000.0)))


# -----------------------------------------------------------------------------
# Selectivity with one unwanted tone seen by many channels at once
# -----------------------------------------------------------------------------

def wrap_frequency(freq):
    half = filters.INPUT_RATE / 2
    return (freq + half) % filters.INPUT_RATE - half


def selectivity_plan(p):
    """Channels placed so that one tone lands at the listed positions."""
    profile = 1
    near = metrics.band_edge(profile) + 12.5e3
    home = 5
    tone = metrics.subband_centre(home) + 100e3 + BIN_FRACTION * filters.BIN_SPACING
    # Channels sit at least 31 kHz apart, so the in-channel tones of the
    # reference run stay out of each other's bands
    positions = [
        ("sub-band 5 upper edge", near),
        ("sub-band 6 lower edge", -near),
        ("-100 kHz", -100e3),
        ("prototype flat edge", 112.5e3),
        ("150 kHz", 150e3),
        ("adjacent centre", 200e3),
        ("prototype stop edge", -287.5e3),
        ("alias +400 kHz", 400e3),
        ("alias -400 kHz", -400e3),
        ("alias +800 kHz", 800e3),
        ("alias -1.2 MHz", -1.2e6),
        ("far 3.2 MHz", 3.2e6),
        ("far 6.4 MHz", 6.4e6),
        ("far -12.8 MHz", -12.8e6),
        ("band edge wrap", 25.6e6 - 150e3),
    ]

    # A log sweep to the Nyquist edge fills the rest of the 64 positions
    fixed = len(positions)
    sweep = np.concatenate([np.geomspace(250e3, 25.5e6, POSITIONS - fixed),
                            np.geomspace(265e3, 24e6, POSITIONS - fixed)])
    for index, rel in enumerate(sweep):
        rel = rel if index % 2 == 0 else -rel
        positions.append((f"sweep {index}", rel))

    entries, labels, centres = [], {}, []
    for number, (label, rel) in enumerate(positions):
        if len(entries) == POSITIONS:
            break
        centre = wrap_frequency(tone - rel)
        subband = int(np.round(centre / 200e3)) % 256
        offset = (centre - metrics.subband_centre(subband)) / filters.BIN_SPACING
        offset = int(np.floor(offset) if rel > 0 else np.ceil(offset))
        offset = int(np.clip(offset, -256, 256))
        channel = 32 * len(entries) + 1
        entry = Entry(channel=channel, mod=MOD_QPSK, subband=subband % p.SUBBANDS, bin_offset=offset,
                      profile=profile, halfbands=0, rate_step=rate_step(25000.0, 0, p))
        actual = wrap_frequency(tone - metrics.channel_frequency(entry))
        assert abs(actual) >= near - 1e-6, (label, actual)
        clash = [c for c in centres if abs(wrap_frequency(c - metrics.channel_frequency(entry))) < 31e3]
        assert number >= fixed or not clash, (label, actual)
        if clash:
            continue
        centres.append(metrics.channel_frequency(entry))
        entries.append(entry)
        labels[channel] = f"{label} ({actual / 1e3:.3f} kHz)"
    return entries, labels, tone


def selectivity_test(p):
    frames = 2
    count = input_samples(frames, p)
    entries, labels, tone = selectivity_plan(p)

    # In-channel tones share the full-scale budget, and the test scales them back up
    level = -6.0
    share = level - 20 * np.log10(len(entries))
    wanted = [metrics.channel_frequency(entry) + WANTED_OFFSET for entry in entries]
    x0 = quantize(metrics.tones(count, wanted, [share] * len(entries),
                                np.random.default_rng(11).uniform(0, 2 * np.pi, len(entries))))
    x1 = quantize(metrics.tones(count, [tone], [level]))
    scale = 10 ** ((level - share) / 10)
    first = Phase(entries, *x0, measure={e.channel: ("wanted", scale, labels[e.channel])
                                         for e in entries})
    second = Phase(entries, *x1, measure={e.channel: ("unwanted", 1.0, labels[e.channel])
                                          for e in entries})
    return Test("selectivity", frames, 50, [first, second])


# -----------------------------------------------------------------------------
# Accuracy of fixed point against the double-precision twin
# -----------------------------------------------------------------------------

ACCURACY_CHANNELS = [
    (0, 3, -37, 1),
    (1, 30, 200, 0),
    (2, 17, -255, 5),
    (3, 20, 0, 3),
]


def accuracy_test(p):
    frames = 2
    count = input_samples(frames, p)
    entries = [Entry(channel=ch, mod=MOD_QPSK, subband=sb, bin_offset=bo, profile=pr,
                     halfbands=0, rate_step=rate_step(25000.0, 0, p))
               for ch, sb, bo, pr in ACCURACY_CHANNELS]
    phases = []
    for level, target in ((-6.0, entries[0]), (-50.0, entries[2])):
        x = quantize(metrics.tones(count, [metrics.channel_frequency(target) + WANTED_OFFSET],
                                   [level]))
        phases.append(Phase(entries, *x, twin=True,
                            measure={target.channel: ("twin", 1.0, f"{level:.0f} dBFS")}))
    return Test("accuracy", frames, 50, phases)


# -----------------------------------------------------------------------------
# Admission of a plan at the limit and a commit rejected under traffic
# -----------------------------------------------------------------------------

def admission_limit_test(p):
    frames = 4
    plan = plans.limit_plan(p)
    outcome = admission.Admission(p).commit({entry.channel: entry for entry in plan})
    assert outcome.applied, outcome
    count = input_samples(frames, p)
    x_re, x_im = load_stimulus(plan, count, p, np.random.default_rng(17))
    return Test("admission_limit", frames, 50, [Phase(plan, x_re, x_im, records=True)],
                symbols_per_channel=int(round(frames * FRAME_TIME * 25000.0)))


def admission_dense_test(p):
    """Every channel in four adjacent slots, which the load check admits."""
    frames = 4
    plan = plans.dense_plan(p)
    assert admission.Admission(p).commit({entry.channel: entry for entry in plan}).applied
    count = input_samples(frames, p)
    x_re, x_im = load_stimulus(plan, count, p, np.random.default_rng(29))
    return Test("admission_dense", frames, 50, [Phase(plan, x_re, x_im, records=True)],
                symbols_per_channel=int(round(frames * FRAME_TIME * 25000.0)))


def raster_test(p):
    """The contiguous 12.5 kHz raster, 16 channels in each of 128 sub-bands at 12.5 kbaud."""
    frames = 4
    plan = plans.raster_plan(12.5e3, p)
    assert admission.Admission(p).commit({entry.channel: entry for entry in plan}).applied
    count = input_samples(frames, p)
    x_re, x_im = load_stimulus(plan, count, p, np.random.default_rng(37))
    return Test("raster", frames, 50, [Phase(plan, x_re, x_im, records=True)],
                symbols_per_channel=int(round(frames * FRAME_TIME * 12500.0)))


def reject_running_test(p):
    frames = 3
    plan, change = plans.rejected_change(p)
    model = admission.Admission(p)
    assert model.commit({entry.channel: entry for entry in plan}).applied
    shadow = {entry.channel: entry for entry in plan}
    shadow.update({entry.channel: entry for entry in change})
    outcome = model.commit(shadow)
    assert not outcome.applied, "the change must be rejected"
    count = input_samples(frames, p)
    x_re, x_im = load_stimulus(plan, count, p, np.random.default_rng(19))
    at = p.PFB_DECIMATION * (front.first_frame(p) + p.FRAME_PFB_FRAMES * 3 // 2)
    commit = {"at": at, "entries": change, "applied": 0, "reason": outcome.reason,
              "index": outcome.channel}
    return Test("reject_running", frames, 50,
                [Phase(plan, x_re, x_im, records=True, commit=commit)],
                symbols_per_channel=int(round(frames * FRAME_TIME * 25000.0)))


def switch_test(name, seed, first, second, change, p):
    """Run first, commit change in frame 1 under traffic, and expect second from frame 2."""
    frames = 4
    model = admission.Admission(p)
    assert model.commit({entry.channel: entry for entry in first}).applied
    shadow = {entry.channel: entry for entry in first}
    shadow.update({entry.channel: entry for entry in change})
    assert model.commit(shadow, run=True).applied
    activation = 2
    count = input_samples(frames, p)
    x_re, x_im = load_stimulus(first + second, count, p, np.random.default_rng(seed))
    at = p.PFB_DECIMATION * (front.first_frame(p) + p.FRAME_PFB_FRAMES * 3 // 2)
    commit = {"at": at, "entries": change, "applied": 1, "reason": 0, "index": 0,
              "frame": frame_number(activation, p)}
    epochs = [Epoch(0, {e.channel: e for e in first}),
              Epoch(activation, {e.channel: e for e in second})]
    return Test(name, frames, 50, [Phase(first, x_re, x_im, records=True, commit=commit,
                                         epochs=epochs)])


def switch_limit_test(p):
    """Plan A of the switch pair, then a plan at the limit from its backlog."""
    return switch_test("switch_limit", 23, *plans.switch_limit(p), p)


def switch_tight_test(p):
    """Channels whose walk ends just before the boundary move to the front of slot 0."""
    return switch_test("switch_tight", 31, *plans.switch_tight(p), p)


def tests(p):
    return {"throughput": throughput_test, "selectivity": selectivity_test,
            "accuracy": accuracy_test, "admission_limit": admission_limit_test,
            "admission_dense": admission_dense_test, "raster": raster_test,
            "reject_running": reject_running_test, "switch_limit": switch_limit_test,
            "switch_tight": switch_tight_test}


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def loop_registers(cfg):
    return {"agc_config": cfg.agc_reference | cfg.agc_shift << 16,
            "timing_gain": cfg.timing_kp_shift | cfg.timing_ki_shift << 8,
            "carrier_gain": cfg.pll_kp_shift | cfg.pll_ki_shift << 8 | cfg.fll_shift << 16,
            "lock_threshold": cfg.timing_lock_threshold | cfg.carrier_lock_threshold << 16}


def write_jobs(path, jobs, attribute):
    with open(path, "w") as handle:
        for job in jobs:
            re_part, im_part = getattr(job, attribute + "_re"), getattr(job, attribute + "_im")
            handle.write(f"job {job.channel} {job.frame % 256} {len(re_part)}\n")
            if attribute == "y":
                handle.write("".join(f"{int(a)} {int(b)}\n" for a, b in zip(re_part, im_part)))
            else:
                handle.write("".join(f"{a:.9e} {b:.9e}\n" for a, b in zip(re_part, im_part)))


def entry_line(e):
    return (f"{e.channel} {int(e.enable)} {e.mod} {e.subband} {e.bin_offset} {e.fine_freq} "
            f"{e.profile} {e.halfbands} {e.rate_step}\n")


def write_phase(directory, index, phase, test, p, coef, profiles):
    started = time.time()
    plan = {entry.channel: entry for entry in phase.entries}
    summary = {}
    if phase.records:
        epochs = phase.epochs or [Epoch(0, plan)]
        result = records(phase.x_re, phase.x_im, epochs, test.frames, coef, profiles, p=p)
        jobs = result.jobs
        with open(directory / f"records_{index}.txt", "w") as handle:
            for ch in sorted(result.records):
                for record in result.records[ch]:
                    handle.write(f"{ch} {record.sequence} {record.word():016x}\n")
        summary["records"] = sum(len(r) for r in result.records.values())
    else:
        channels = [front.Channel(e.channel, e.subband, e.bin_offset, e.profile) for e in phase.entries]
        jobs = front.matched_filter_jobs(phase.x_re, phase.x_im, channels, range(test.frames),
                                         coef, profiles, front.Chain(p))
        summary["records"] = -1
    write_jobs(directory / f"mf_{index}.txt", jobs, "y")
    summary["jobs"] = len(jobs)

    if phase.twin:
        channels = [front.Channel(e.channel, e.subband, e.bin_offset, e.profile) for e in phase.entries
                    if e.channel in phase.measure]
        reference = twin.matched_filter_jobs(phase.x_re, phase.x_im, channels, range(test.frames),
                                             coef, profiles, p=p)
        write_jobs(directory / f"twin_{index}.txt", reference, "mf")
        ours = [job for job in front.matched_filter_jobs(phase.x_re, phase.x_im, channels,
                                                         range(test.frames), coef, profiles,
                                                         front.Chain(p))]
        for ch in phase.measure:
            summary[f"model error ch {ch}"] = f"{metrics.error_db(ours, reference, ch):.2f} dB"

    if phase.measure and not phase.twin:
        powers = {ch: metrics.power(jobs, ch) for ch in phase.measure}
        summary["model power"] = {ch: float(v) for ch, v in powers.items()}

    with open(directory / f"measure_{index}.txt", "w") as handle:
        for ch, (kind, scale, label) in phase.measure.items():
            handle.write(f"{ch} {kind} {scale:.9e} {label}\n")
    with open(directory / f"samples_{index}.txt", "w") as handle:
        words = ((phase.x_im & 0xFFFF) << 16) | (phase.x_re & 0xFFFF)
        handle.write("".join(f"{int(w):08x}\n" for w in words))
    with open(directory / f"channels_{index}.txt", "w") as handle:
        handle.write("".join(entry_line(e) for e in phase.entries))
    if phase.commit is not None:
        commit = phase.commit
        with open(directory / f"commit_{index}.txt", "w") as handle:
            handle.write(f"{commit['at']} {commit['applied']} {commit['reason']} {commit['index']} "
                         f"{commit.get('frame', 0)} {len(commit['entries'])}\n")
            handle.write("".join(entry_line(e) for e in commit["entries"]))
        summary["commit"] = {key: commit[key] for key in ("at", "applied", "reason", "index")}
    summary["seconds"] = round(time.time() - started, 1)
    return len(phase.x_re), summary


def write_test(test, out, p):
    directory = out / test.name
    directory.mkdir(parents=True, exist_ok=True)
    coef = filters.load_prototype(p)
    profiles = filters.load_profiles(p)
    config = {"subbands": p.SUBBANDS, "frames": test.frames, "ready_percent": test.ready_percent,
              "phases": len(test.phases), "symbols_per_channel": test.symbols_per_channel}
    config.update(loop_registers(LoopConfig()))
    summaries = []
    for index, phase in enumerate(test.phases):
        samples, summary = write_phase(directory, index, phase, test, p, coef, profiles)
        config[f"samples_{index}"] = samples
        config[f"jobs_{index}"] = summary["jobs"]
        config[f"records_{index}"] = summary["records"]
        if phase.commit is not None:
            config[f"commit_{index}"] = 1
        summaries.append(summary)
    (directory / "coef.txt").write_text("\n".join(str(int(v)) for v in coef) + "\n")
    (directory / "profiles.txt").write_text(
        "\n".join(str(int(v)) for v in np.asarray(profiles).reshape(-1)) + "\n")
    (directory / "config.txt").write_text("".join(f"{k} {v}\n" for k, v in config.items()))
    return summaries


def build_of_testbench():
    text = (ROOT / "dv" / "top_load" / "tb.f").read_text()
    return "reduced" if "+define+GDC_REDUCED" in text or "gdc_reduced.f" in text else "full"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--test", action="append")
    parser.add_argument("--build", choices=("full", "reduced"), default=None)
    args = parser.parse_args()

    p = params.build(args.build or build_of_testbench())
    table = tests(p)
    for name in args.test or sorted(table):
        if name not in table:
            parser.error(f"unknown test {name}")
        started = time.time()
        summaries = write_test(table[name](p), args.out, p)
        print(f"{name}: {time.time() - started:.1f} s")
        for index, summary in enumerate(summaries):
            print(f"  phase {index}: {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
