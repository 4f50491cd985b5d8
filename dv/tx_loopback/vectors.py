#!/usr/bin/env python3
# =============================================================================
# vectors.py : plan, tables and expected records of the loopback tests
# =============================================================================

import argparse
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from gdc_model import filters, params, tx_filters, tx_params, tx_top  # noqa: E402
from gdc_model.schedule import Entry, Epoch, input_samples, records  # noqa: E402
from gdc_model.schedule import rate_step as rx_rate_step  # noqa: E402
from gdc_model.tx_bank import bank_sums, scale_outputs  # noqa: E402
from gdc_model.tx_modulator import Block  # noqa: E402
from gdc_model.tx_params import (MOD_8PSK, MOD_BPSK, MOD_DQPSK, MOD_PI4QPSK,  # noqa: E402
                                 MOD_QPSK, UNITY_GAIN, UNITY_SCALE, TxEntry)
from gdc_model.tx_params import rate_step as tx_rate_step  # noqa: E402

MASK32 = 0xFFFF_FFFF

# Receiver profiles whose root-raised-cosine design matches the transmit pulse
MATCHED_PROFILE = {25000: 1, 12500: 3, 6250: 5}

# Transmitter lowpass profiles of tx_filters.rate_profiles, by symbol rate
RATE_PROFILE = {25000: 0, 12500: 1, 6250: 2}

# Receiver frames that the models run beyond the testbench's limit, because
# the receiver's first jobs come about two frames after the start
EXTRA_FRAMES = 2

# OUT_SCALE puts the largest output part of the run here, half of full scale
TARGET_PEAK = 1 << 14
SCALE_MAX   = 0xFFFF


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

def build_name():
    text = (ROOT / "dv" / "tx_loopback" / "tb.f").read_text()
    return "reduced" if "GDC_REDUCED" in text or "_reduced.f" in text else "full"


def build_params(name):
    rx = params.build(name)
    tx = tx_params.make(SUBBANDS=rx.SUBBANDS, CHANNELS=rx.CHANNELS) if name == "reduced" else tx_params.TX
    return rx, tx


# -----------------------------------------------------------------------------
# Channel plan
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class Channel:
    channel:    int
    mod:        int
    subband:    int
    bin_offset: int
    fine_freq:  int
    baud:       int
    halfbands:  int

    @property
    def profile(self):
        return MATCHED_PROFILE[self.baud]


@dataclass
class Test:
    name:        str
    channels:    list
    seed:        int
    min_symbols: int = 256
    max_frames:  int = 30
    host_delay:  int = 512 * 960 // 10


# Every modulation at both rates, odd and even sub-bands and bin offsets, and
# two channels that share sub-band 7
def loopback_plan():
    return [
        Channel(3,   MOD_BPSK,     2,   37,  0x0040, 25000, 0),
        Channel(12,  MOD_BPSK,     5,  -20, -0x0080, 12500, 1),
        Channel(21,  MOD_QPSK,     7,  -64,  0x0000, 25000, 0),
        Channel(22,  MOD_QPSK,     7,  101,  0x0100, 12500, 0),
        Channel(40,  MOD_8PSK,    10,    0,  0x0020, 25000, 0),
        Channel(41,  MOD_8PSK,    13, -151,  0x0000, 12500, 1),
        Channel(77,  MOD_PI4QPSK, 16,  150, -0x0100, 25000, 0),
        Channel(78,  MOD_PI4QPSK, 19,    3,  0x0000, 12500, 0),
        Channel(130, MOD_DQPSK,   24,  -98,  0x0010, 25000, 0),
        Channel(131, MOD_DQPSK,   29,   63, -0x0040, 12500, 1),
    ]


def tests():
    return [Test("loopback_all", loopback_plan(), seed=0x5A17)]


# -----------------------------------------------------------------------------
# Tables
# -----------------------------------------------------------------------------

def tx_profile_table(tx):
    """Transmitter profiles on the receiver's numbering.

    Profile p holds the lowpass of the symbol rate of the receiver's profile
    p, so that one plan names the same profile number in both blocks.
    """
    rate_table = tx_filters.rate_profiles(tx)
    table = np.array(tx_filters.profiles(tx), dtype=float)
    for index, design in enumerate(filters.PROFILE_RRC):
        if design is not None:
            table[index] = rate_table[RATE_PROFILE[int(design[0])]]
    table[6] = tx_filters.lowpass_profile_ideal(filters.PLAIN_LOWPASS_EDGE, p=tx)
    return tx_filters.quantize(table, tx.TX_PROFILE_COEF_W)


def check_profiles():
    for baud, profile in MATCHED_PROFILE.items():
        rate, rolloff = filters.PROFILE_RRC[profile]
        assert rate == baud and rolloff == tx_filters.PULSE_ROLLOFF, (baud, profile)


# -----------------------------------------------------------------------------
# Both models in a chain
# -----------------------------------------------------------------------------

def tx_entries(test, tx):
    return [TxEntry(channel=item.channel, mod=item.mod, subband=item.subband,
                    bin_offset=item.bin_offset, fine_freq=item.fine_freq & 0xFFFF,
                    profile=item.profile, gain=UNITY_GAIN, rate_step=tx_rate_step(item.baud, tx))
            for item in test.channels]


def rx_entries(test, rx):
    return {item.channel: Entry(channel=item.channel, mod=item.mod, subband=item.subband,
                                bin_offset=item.bin_offset, fine_freq=item.fine_freq & 0xFFFF,
                                profile=item.profile, halfbands=item.halfbands,
                                rate_step=rx_rate_step(item.baud, item.halfbands, rx))
            for item in test.channels}


class SummingTransmitter(tx_top.Transmitter):
    """The bit-exact model that keeps the bank sums of its output."""

    def output(self, blocks, pfb_frames):
        sub_re, sub_im = self.subband_stream(blocks, pfb_frames)
        self.sums = bank_sums(sub_re, sub_im, self.prototype, self.p)
        out = scale_outputs(*self.sums, self.scale, self.p)
        return out.re, out.im, out.clip


def loopback(test, tables, rx, tx):
    """Records of the receiver model fed with the transmitter model's output.

    The receiver's sample 0 is the transmitter's sample 0, and the host of
    the testbench answers every request well before the channel's next job,
    which is the model's host delay of one job. OUT_SCALE is set from a run
    at unity, as firmware would set it for the plan.
    """
    pulse, profiles, prototype = tables
    frames = test.max_frames + EXTRA_FRAMES
    count = input_samples(frames, rx)
    pfb_frames = -(-count // tx.TX_PFB_FRAME)

    # Far more blocks than a channel of 25 kbaud requests in the run
    blocks_needed = (pfb_frames // tx.TX_FRAME_PFB_FRAMES + 3) * 64
    blocks = {item.channel: {q: Block.from_word(block_symbols(test.seed, item.channel, q))
                             for q in range(blocks_needed)} for item in test.channels}

    # OUT_SCALE acts after the bank sums, so one run of the model serves every scale
    epochs = [tx_top.Epoch(0, list(tx_entries(test, tx)))]
    model = SummingTransmitter(epochs, profiles, pulse, prototype, tx_top.Host(blocks, 1),
                               UNITY_SCALE, (), tx)
    model.run(pfb_frames)

    def transmit(scale):
        sent = scale_outputs(*model.sums, scale, tx)
        x_re = np.asarray(sent.re[:count], dtype=np.int64)
        x_im = np.asarray(sent.im[:count], dtype=np.int64)
        peak = int(max(np.max(np.abs(x_re)), np.max(np.abs(x_im))))
        return x_re, x_im, peak, int(np.count_nonzero(sent.clip[:count]))

    # A run that clips at unity shows too low a peak, so the scale is halved
    # until the output no longer clips
    _, _, unity_peak, _ = transmit(UNITY_SCALE)
    scale = min(SCALE_MAX, UNITY_SCALE * TARGET_PEAK // max(unity_peak, 1))
    x_re, x_im, peak, clips = transmit(scale)
    while clips and scale > 1:
        scale //= 2
        x_re, x_im, peak, clips = transmit(scale)
    result = records(x_re, x_im, [Epoch(0, rx_entries(test, rx))], frames, filters.load_prototype(rx),
                     filters.load_profiles(rx), p=rx)
    return result.records, scale, peak, clips


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def write_list(path, values):
    path.write_text("".join(f"{int(value)}\n" for value in np.asarray(values).reshape(-1)))


def write_test(test, folder, name, rx, tx):
    folder.mkdir(parents=True, exist_ok=True)
    tables = (tx_filters.pulse(p=tx), tx_profile_table(tx), tx_filters.prototype(tx))
    write_list(folder / "tx_pulse.txt", tables[0])
    write_list(folder / "tx_profiles.txt", tables[1])
    write_list(folder / "tx_coef.txt", tables[2])
    write_list(folder / "rx_coef.txt", filters.load_prototype(rx))
    write_list(folder / "rx_profiles.txt", filters.load_profiles(rx))

    expected, scale, peak, clips = loopback(test, tables, rx, tx)
    assert clips == 0, f"{test.name}: the model clips {clips} samples"
    with open(folder / "records.txt", "w") as handle:
        for channel in sorted(expected):
            for index, record in enumerate(expected[channel]):
                handle.write(f"{channel} {index} {record.word():016x}\n")

    with open(folder / "channels.txt", "w") as handle:
        for item in test.channels:
            assert item.subband < rx.SUBBANDS and item.channel < rx.CHANNELS, item
            handle.write(f"{item.channel} {item.mod} {item.subband} {item.bin_offset} "
                         f"{item.fine_freq} {item.baud} {item.profile} {item.halfbands} "
                         f"{tx_rate_step(item.baud, tx)} {rx_rate_step(item.baud, item.halfbands, rx)} "
                         f"{UNITY_GAIN}\n")

    config = dict(subbands=rx.SUBBANDS, channels=rx.CHANNELS, reduced=int(name == "reduced"),
                  seed=test.seed, min_symbols=test.min_symbols, max_frames=test.max_frames,
                  out_scale=scale, host_delay=test.host_delay, model_peak=peak)
    with open(folder / "config.txt", "w") as handle:
        for key, value in config.items():
            handle.write(f"{key} {value}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", nargs="*", default=[])
    parser.add_argument("--build", choices=["full", "reduced"], default=None)
    args = parser.parse_args()

    check_profiles()
    name = args.build or build_name()
    rx, tx = build_params(name)
    out = Path(args.out)
    for test in tests():
        if args.test and test.name not in args.test:
            continue
        write_test(test, out / test.name, name, rx, tx)
        print(f"{test.name}: written for the {name} build")
    return 0


if __name__ == "__main__":
    sys.exit(main())
