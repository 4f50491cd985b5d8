#!/usr/bin/env python3
# =============================================================================
# vectors.py : jobs and expected records of the symbol engine tests
# =============================================================================

import argparse
import dataclasses
import sys
import zlib
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from gdc_model import symbol  # noqa: E402

RATE_ONE   = 1 << 19
COND_MAX   = (1 << 23) - 1
BURST_GAIN = 128.0

# Loop settings at their register reset values
RESET_CONFIG = symbol.LoopConfig()

# mod_e codes
MODULATIONS = {"bpsk": 0, "qpsk": 1, "8psk": 2, "pi4qpsk": 3, "dqpsk": 4}

# Symbol rate and half-band count of each channel setting, with the
# samples per job and the nominal rate step
SETTINGS = {
    "25k_hb0":   (25000.0, 0),
    "12k5_hb0":  (12500.0, 0),
    "12k5_hb1":  (12500.0, 1),
    "6k25_hb1":  (6250.0, 1),
    "6k25_hb2":  (6250.0, 2),
}


# -----------------------------------------------------------------------------
# Channels and tests
# -----------------------------------------------------------------------------

@dataclass
class Channel:
    number: int
    setting: str
    amplitude: float = 2.0 ** 18
    ppm: float = 0.0
    rate_offset: int = 0
    carrier_hz: float = 0.0
    esn0_db: float = 20.0
    jobs: int = 8
    restart_at: list = field(default_factory=list)
    overload_at: list = field(default_factory=list)
    modulation: str = "qpsk"
    signal_off_at: int = -1
    burst_at: list = field(default_factory=list)


@dataclass
class Test:
    name: str
    channels: list
    load_latency: int = 12
    stall_percent: int = 0
    drop_percent: int = 0
    gap: int = 4
    reset_job: int = -1
    config: symbol.LoopConfig = field(default_factory=lambda: RESET_CONFIG)


def tests():
    rng = np.random.default_rng(7)
    all_settings = list(SETTINGS)
    out = []

    out.append(Test("single_channel", [Channel(5, "25k_hb0", jobs=24)]))

    out.append(Test("mixed_rates", [
        Channel(3, "25k_hb0", amplitude=2.0 ** 16, ppm=200, carrier_hz=300, jobs=12),
        Channel(64, "12k5_hb0", amplitude=2.0 ** 20, ppm=-200, carrier_hz=-300, jobs=12),
        Channel(100, "12k5_hb1", amplitude=2.0 ** 14, ppm=200, carrier_hz=150, jobs=16),
        Channel(700, "6k25_hb1", amplitude=2.0 ** 19, ppm=-200, carrier_hz=-150, jobs=16),
        Channel(2047, "6k25_hb2", amplitude=2.0 ** 17, ppm=100, carrier_hz=300, jobs=24),
        Channel(0, "25k_hb0", amplitude=2.0 ** 21, ppm=-100, jobs=12),
    ]))

    # Mostly full-length jobs, so that the slots fill faster than they drain
    channels = []
    busy_settings = ["25k_hb0", "12k5_hb0", "25k_hb0", "12k5_hb1", "12k5_hb0", "6k25_hb2"]
    for index in range(32):
        setting = busy_settings[index % len(busy_settings)]
        channels.append(Channel(int(rng.integers(0, 2048 // 32)) * 32 + index, setting,
                                amplitude=2.0 ** float(rng.uniform(13, 21)),
                                ppm=float(rng.uniform(-200, 200)),
                                carrier_hz=float(rng.uniform(-300, 300)),
                                esn0_db=10.0, jobs=5))
    out.append(Test("all_slots", channels, load_latency=30, stall_percent=20, gap=0))

    out.append(Test("restarts", [
        Channel(11, "25k_hb0", jobs=14, restart_at=[5, 9]),
        Channel(12, "12k5_hb1", jobs=14, restart_at=[1, 7]),
        Channel(13, "6k25_hb2", jobs=14, restart_at=[13]),
        Channel(14, "12k5_hb0", jobs=14, restart_at=[7], modulation="pi4qpsk", esn0_db=16.0,
                carrier_hz=100),
        Channel(15, "25k_hb0", jobs=14, restart_at=[5, 11], modulation="8psk", esn0_db=16.0,
                carrier_hz=-200),
    ]))

    out.append(Test("skip_stuff", [
        Channel(20, "25k_hb0", ppm=1500, rate_offset=800, jobs=16),
        Channel(21, "6k25_hb2", ppm=1500, rate_offset=800, jobs=24),
        Channel(22, "12k5_hb0", ppm=-1500, rate_offset=-400, jobs=12),
    ]))

    out.append(Test("overload_drop", [
        Channel(30, "25k_hb0", amplitude=2.0 ** 17, jobs=16, overload_at=[4, 5, 6]),
        Channel(31, "12k5_hb1", amplitude=2.0 ** 15, jobs=16, overload_at=[2]),
    ], drop_percent=10, stall_percent=30))

    # The same traffic for a long and a one-clock reset
    for name in ("reset_traffic", "reset_one"):
        out.append(Test(name, [
            Channel(40 + index, all_settings[index % len(all_settings)], jobs=8,
                    amplitude=2.0 ** (14 + index % 6))
            for index in range(18)
        ], gap=0, stall_percent=10, reset_job=60))

    # Every modulation at the offset limits, long enough for the loops to settle
    out.append(Test("modulations", [
        Channel(200 + index, setting, ppm=ppm, carrier_hz=hz, esn0_db=esn0, jobs=jobs,
                modulation=name, amplitude=2.0 ** 17)
        for index, (name, setting, ppm, hz, esn0, jobs) in enumerate([
            ("bpsk",    "25k_hb0",  200,  300,  10.0, 12),
            ("qpsk",    "12k5_hb0", -200, -300, 10.0, 16),
            ("8psk",    "25k_hb0",  200,  -300, 16.0, 12),
            ("pi4qpsk", "12k5_hb1", -200, 300,  16.0, 20),
            ("dqpsk",   "25k_hb0",  200,  300,  16.0, 12),
            ("8psk",    "6k25_hb2", -200, 300,  20.0, 40),
        ])
    ]))

    # Lock flags from a restart, through a second restart, and on noise alone
    flags = [
        Channel(300 + index, setting, ppm=ppm, carrier_hz=hz, esn0_db=esn0, jobs=jobs,
                modulation=name, amplitude=2.0 ** 16, restart_at=[jobs // 2 + 1])
        for index, (name, setting, ppm, hz, esn0, jobs) in enumerate([
            ("qpsk", "25k_hb0",  200,  300,  10.0, 24),
            ("qpsk", "25k_hb0",  -200, -300, 16.0, 24),
            ("8psk", "25k_hb0",  -200, 300,  10.0, 24),
            ("8psk", "25k_hb0",  200,  -300, 16.0, 24),
            ("qpsk", "6k25_hb1", 200,  300,  10.0, 40),
        ])
    ]
    flags.append(Channel(310, "12k5_hb0", esn0_db=-20.0, jobs=16, amplitude=2.0 ** 14))
    out.append(Test("lock_flags", flags))

    # FLL off and other thresholds
    settings = dataclasses.replace(RESET_CONFIG, fll_shift=0, timing_lock_threshold=0x0C00,
                                   carrier_lock_threshold=0x0300)
    out.append(Test("lock_settings", [
        Channel(320, "25k_hb0", ppm=100, carrier_hz=100, esn0_db=13.0, jobs=20),
        Channel(321, "12k5_hb0", ppm=-100, carrier_hz=-50, esn0_db=13.0, jobs=20,
                modulation="8psk"),
    ], config=settings))

    # FLL at its largest gain, with frequency terms beyond half their range
    settings = dataclasses.replace(RESET_CONFIG, fll_shift=1)
    out.append(Test("fll_fast", [
        Channel(330, "25k_hb0", carrier_hz=300, jobs=8),
        Channel(331, "12k5_hb0", carrier_hz=-150, jobs=8, modulation="bpsk"),
    ], config=settings))
    # Zero input, offsets beyond the frequency wrap, and a lock lost
    out.append(Test("carrier_edges", [
        Channel(340, "25k_hb0", amplitude=0.0, jobs=8),
        Channel(346, "12k5_hb0", amplitude=0.0, jobs=16, modulation="8psk"),
        Channel(341, "6k25_hb2", carrier_hz=500, esn0_db=20.0, jobs=24, modulation="8psk"),
        Channel(342, "6k25_hb2", carrier_hz=-1000, esn0_db=20.0, jobs=24),
        Channel(343, "25k_hb0", carrier_hz=7000, esn0_db=20.0, jobs=12, modulation="bpsk"),
        Channel(344, "25k_hb0", ppm=100, carrier_hz=100, esn0_db=16.0, jobs=28,
                signal_off_at=12),
        Channel(345, "12k5_hb0", carrier_hz=-200, esn0_db=16.0, jobs=20, modulation="pi4qpsk"),
    ]))

    # Tracking shifts of 24 and more give zero terms
    settings = dataclasses.replace(RESET_CONFIG, pll_kp_shift=23, pll_ki_shift=22,
                                   fll_shift=24, carrier_lock_threshold=0x0800)
    out.append(Test("gear_limits", [
        Channel(350, "25k_hb0", esn0_db=20.0, jobs=16),
        Channel(351, "12k5_hb0", carrier_hz=20, esn0_db=20.0, jobs=16, modulation="8psk"),
    ], config=settings))

    # Largest shifts, and a threshold whose 8PSK set level is 0
    settings = dataclasses.replace(RESET_CONFIG, pll_kp_shift=255, pll_ki_shift=255,
                                   fll_shift=255, carrier_lock_threshold=1)
    out.append(Test("wide_shifts", [
        Channel(360, "25k_hb0", carrier_hz=50, esn0_db=16.0, jobs=12, modulation="8psk"),
        Channel(361, "25k_hb0", esn0_db=16.0, jobs=12, modulation="bpsk"),
        Channel(362, "12k5_hb1", esn0_db=10.0, jobs=16, modulation="dqpsk"),
        Channel(363, "25k_hb0", esn0_db=20.0, jobs=12, modulation="8psk"),
        Channel(364, "25k_hb0", esn0_db=20.0, jobs=12),
    ], config=settings))
    # Bursts 42 dB above the signal, clipped at the sample width, with overload set
    out.append(Test("overload_recovery", [
        Channel(380, "25k_hb0", amplitude=2.0 ** 16, esn0_db=16.0, jobs=20, burst_at=[8, 9],
                overload_at=[8, 9]),
        Channel(381, "12k5_hb1", amplitude=2.0 ** 15, ppm=100, carrier_hz=150, esn0_db=16.0,
                jobs=24, burst_at=[10], overload_at=[10], modulation="8psk"),
        Channel(382, "6k25_hb2", amplitude=2.0 ** 14, esn0_db=16.0, jobs=30,
                burst_at=[12, 13, 14], overload_at=[12, 13, 14]),
    ]))

    # Every acquisition gear of 8PSK, the count saturated, and a restart after it
    out.append(Test("acquisition_gears", [
        Channel(390, "25k_hb0", ppm=200, carrier_hz=300, esn0_db=10.0, jobs=134,
                modulation="8psk", amplitude=2.0 ** 16, restart_at=[131]),
        Channel(391, "25k_hb0", ppm=-200, carrier_hz=-250, esn0_db=12.0, jobs=110,
                modulation="8psk", amplitude=2.0 ** 16),
        Channel(392, "12k5_hb0", carrier_hz=40, esn0_db=20.0, jobs=24, modulation="8psk"),
        Channel(393, "25k_hb0", esn0_db=-20.0, jobs=132, amplitude=2.0 ** 14),
    ]))

    # Gear offsets on other settings, and the FLL off in every gear
    settings = dataclasses.replace(RESET_CONFIG, pll_kp_shift=3, pll_ki_shift=7, fll_shift=2)
    out.append(Test("acquisition_settings", [
        Channel(395, "25k_hb0", ppm=100, carrier_hz=200, esn0_db=10.0, jobs=110,
                modulation="8psk", amplitude=2.0 ** 16),
    ], config=settings))
    settings = dataclasses.replace(RESET_CONFIG, fll_shift=0)
    out.append(Test("acquisition_no_fll", [
        Channel(396, "25k_hb0", ppm=-100, carrier_hz=30, esn0_db=10.0, jobs=110,
                modulation="8psk", amplitude=2.0 ** 16),
    ], config=settings))

    # Every gain shift at 0, so that the loop sums reach their saturation
    settings = dataclasses.replace(RESET_CONFIG, agc_shift=0, timing_kp_shift=0,
                                   timing_ki_shift=0, pll_kp_shift=0, pll_ki_shift=0,
                                   fll_shift=1)
    out.append(Test("zero_shifts", [
        Channel(370, "25k_hb0", ppm=200, carrier_hz=300, esn0_db=10.0, jobs=8),
        Channel(371, "12k5_hb0", ppm=-200, carrier_hz=-300, esn0_db=16.0, jobs=8,
                modulation="8psk"),
        Channel(372, "6k25_hb2", carrier_hz=150, esn0_db=10.0, jobs=12, modulation="bpsk"),
        Channel(373, "25k_hb0", amplitude=2.0 ** 22, esn0_db=20.0, jobs=8),
        Channel(374, "12k5_hb1", amplitude=2.0 ** 6, esn0_db=20.0, jobs=8,
                modulation="dqpsk"),
    ], config=settings))
    return out


# -----------------------------------------------------------------------------
# Conditioned-domain stimulus
# -----------------------------------------------------------------------------

def raised_cosine(t, beta=0.35):
    t = np.asarray(t, dtype=float)
    value = np.sinc(t) * np.cos(np.pi * beta * t)
    denominator = 1.0 - (2.0 * beta * t) ** 2
    edge = np.abs(denominator) < 1e-9
    value = np.where(edge, np.pi / 4.0 * np.sinc(1.0 / (2.0 * beta)), value / np.where(edge, 1, denominator))
    return value


def constellation(name, count, rng):
    if name == "bpsk":
        return (rng.integers(0, 2, count) * 2 - 1).astype(complex)
    if name == "8psk":
        return np.exp(1j * np.pi / 4 * rng.integers(0, 8, count))
    if name == "pi4qpsk":
        steps = np.pi / 4 * (2 * rng.integers(0, 4, count) + 1)
        return np.exp(1j * np.cumsum(steps))
    if name == "dqpsk":
        steps = np.pi / 2 * rng.integers(0, 4, count)
        return np.exp(1j * (np.pi / 4 + np.cumsum(steps)))
    data = (rng.integers(0, 2, count) * 2 - 1) + 1j * (rng.integers(0, 2, count) * 2 - 1)
    return data / np.sqrt(2.0)


def channel_samples(channel, rng):
    baud, halfbands = SETTINGS[channel.setting]
    sample_rate = 50e3 / (1 << halfbands)
    per_job = 64 >> halfbands
    count = per_job * channel.jobs
    symbols_needed = int(count * baud / sample_rate) + 24
    data = constellation(channel.modulation, symbols_needed, rng)

    # Sample instants in symbols, with the rate offset and a random start
    instants = np.arange(count) * baud * (1 + channel.ppm * 1e-6) / sample_rate + 8.0 + rng.uniform(0, 1)
    signal = np.zeros(count, dtype=complex)
    for offset in range(-8, 9):
        index = np.floor(instants).astype(int) + offset
        signal += data[index] * raised_cosine(instants - index)
    if channel.signal_off_at >= 0:
        signal[channel.signal_off_at * per_job:] = 0.0
    for job in channel.burst_at:
        signal[job * per_job:(job + 1) * per_job] *= BURST_GAIN
    noise_rms = 10 ** (-channel.esn0_db / 20.0)
    signal += noise_rms * (rng.normal(size=count) + 1j * rng.normal(size=count)) / np.sqrt(2.0)
    signal *= np.exp(2j * np.pi * (channel.carrier_hz / sample_rate * np.arange(count) + rng.uniform()))
    signal *= channel.amplitude
    re = np.clip(np.round(signal.real), -COND_MAX - 1, COND_MAX).astype(np.int64)
    im = np.clip(np.round(signal.imag), -COND_MAX - 1, COND_MAX).astype(np.int64)
    rate_step = int(round(RATE_ONE * 2.0 * baud / sample_rate)) + channel.rate_offset
    return [(int(a), int(b)) for a, b in zip(re, im)], rate_step, halfbands, per_job


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def write_test(test, folder):
    rng = np.random.default_rng(zlib.crc32(test.name.encode()))
    folder.mkdir(parents=True, exist_ok=True)
    streams = []
    for channel in test.channels:
        samples, rate_step, halfbands, per_job = channel_samples(channel, rng)
        jobs = []
        for job in range(channel.jobs):
            restart = job == 0 or job in channel.restart_at
            overload = job in channel.overload_at
            jobs.append((channel.number, restart, overload, rate_step, halfbands,
                         samples[job * per_job:(job + 1) * per_job],
                         MODULATIONS[channel.modulation]))
        streams.append(jobs)

    # Jobs interleave round-robin over the channels, as a frame walk would
    order = []
    position = 0
    while any(streams):
        stream = streams[position % len(streams)]
        if stream:
            order.append(stream.pop(0))
        position += 1

    # A reset abandons the jobs before reset_job and that job itself, part way
    # through its samples, and every channel restarts after it
    reset_at = [-1] * len(order)
    checked = range(len(order))
    if test.reset_job >= 0:
        reset_at[test.reset_job] = 20
        checked = range(test.reset_job + 1, len(order))
        seen = set()
        for index in checked:
            channel, restart, overload, rate_step, halfbands, samples, mod = order[index]
            if channel not in seen:
                order[index] = (channel, True, overload, rate_step, halfbands, samples, mod)
                seen.add(channel)

    states = {}
    expected = []
    for index in checked:
        channel, restart, overload, rate_step, halfbands, samples, mod = order[index]
        state = states.setdefault(channel, symbol.SymbolState())
        records = symbol.symbol_job(state, samples, channel, rate_step, overload, restart,
                                    test.config, mod=mod)
        for index, record in enumerate(records):
            expected.append((channel, record.word(), int(index == len(records) - 1)))

    cfg = test.config
    with open(folder / "jobs.txt", "w") as handle:
        handle.write(symbol.config_lines(cfg))
        handle.write(f"opt {test.load_latency} {test.stall_percent} {test.drop_percent} {test.gap}\n")
        handle.write(f"count {len(order)} {len(expected)} {len(states)}\n")
        for index, (channel, restart, overload, rate_step, halfbands, samples, mod) in \
                enumerate(order):
            handle.write(f"job {channel} {int(restart)} {int(overload)} {rate_step} {halfbands} "
                         f"{len(samples)} {reset_at[index]} {mod}\n")
            for re, im in samples:
                handle.write(f"{re} {im}\n")
    with open(folder / "expect.txt", "w") as handle:
        for channel, word, job_end in expected:
            handle.write(f"{channel} {word:016x} {job_end}\n")
        for channel, state in sorted(states.items()):
            word0, word1 = state.status_words()
            handle.write(f"{channel} {(word1 << 32) | word0:016x} 2\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    for test in tests():
        write_test(test, Path(args.out) / test.name)


if __name__ == "__main__":
    main()
