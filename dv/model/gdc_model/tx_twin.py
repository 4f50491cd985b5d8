# =============================================================================
# tx_twin.py : double-precision twin of the transmitter and its figures
# =============================================================================

from dataclasses import dataclass

import numpy as np
import scipy.signal as signal

from . import tx_filters
from .tx_modulator import Block, ModulatorResult, plan_job
from .tx_params import TX, UNITY_SCALE
from .tx_spectrum import relative_offsets, subband_slot
from .tx_top import Epoch, Host, Transmitter, simulate

OUTPUT_RATE = 51.2e6
CHANNEL_RATE = 50e3
SUBBAND_SPACING = 200e3
BIN_SPACING = 390.625


def _gain(mask, shift):
    return 2.0 ** -(bin(int(mask)).count("1") + shift)


# -----------------------------------------------------------------------------
# Float stages
# -----------------------------------------------------------------------------

def twin_modulator_job(state, desc, base, blocks, pulse, p=TX):
    """Modulator job with the same symbol decisions and exact arithmetic.

    pulse holds the 512 table values in float, interpolated with the whole
    timing fraction.
    """
    plan = plan_job(state, desc, base, blocks, p)
    u = np.zeros(p.TX_PROFILE_BINS, dtype=complex)
    if not plan.running:
        return ModulatorResult(u.real.copy(), u.imag.copy(), plan.state, 0, plan.events, 0)

    amplitude = (1 << (p.TX_POINT_W - 1)) - 1
    points = amplitude * np.exp(1j * np.pi / 4 * plan.octants) * plan.live
    table = np.concatenate([np.asarray(pulse, dtype=float), [0.0]])
    position = plan.fraction / 2.0 ** (p.TX_TIMING_FRAC_W - 6)
    phase = np.floor(position).astype(np.int64)
    weight = position - phase
    index = 64 * np.arange(8)[None, :] + phase[:, None]
    terms = table[index] + (table[index + 1] - table[index]) * weight[:, None]

    s = np.sum(points[plan.symbol_index()] * terms, axis=1) * 2.0 ** -p.TX_SHAPE_SHIFT
    g = s * float(desc.gain) * 2.0 ** -p.TX_GAIN_SHIFT
    x = g * np.exp(2j * np.pi * plan.phases / 2.0 ** p.NCO_PHASE_W)
    first = p.TX_JOB_FIRST
    u[first:first + p.TX_JOB_SAMPLES] = x
    return ModulatorResult(u.real.copy(), u.imag.copy(), plan.state, plan.advance, plan.events,
                           plan.underruns)


@dataclass
class TwinSpectrum:
    bins: np.ndarray
    saturations: int = 0


@dataclass
class TwinTail:
    samples: np.ndarray
    valid: bool = False


class TwinTransmitter(Transmitter):
    """The transmitter's structure in double precision, with no requantization."""

    def new_tail(self):
        return TwinTail(np.zeros(self.p.TX_SUB_HALF, dtype=complex))

    def new_spectrum(self):
        return TwinSpectrum(np.zeros(self.p.TX_SPEC_BINS, dtype=complex))

    def modulate(self, state, desc, base, blocks):
        return twin_modulator_job(state, desc, base, blocks, self.pulse, self.p)

    def accumulate_block(self, spectrum, work, frame):
        for entry, job in work:
            self.accumulate(spectrum, job, entry, frame)

    def accumulate(self, spectrum, job, entry, frame):
        p = self.p
        u = job.re + 1j * job.im
        x = np.fft.fft(u) * _gain(p.TX_FFT128_SHIFTS, p.TX_CHAN_BIN_SHIFT)
        d = relative_offsets(p)
        c = x * np.asarray(self.profiles[entry.profile], dtype=float)[d + p.TX_PROFILE_BINS // 2]
        c *= 2.0 ** -p.TX_PLACE_SHIFT
        if entry.bin_offset % 2 == 1 and frame % 2 == 1:
            c = -c
        spectrum.bins[(entry.bin_offset + d) % p.TX_SPEC_BINS] += c

    def inverse(self, spectrum, tail):
        p = self.p
        if spectrum is None:
            y = np.zeros(p.TX_SPEC_BINS, dtype=complex)
        else:
            y = np.fft.ifft(spectrum.bins) * p.TX_SPEC_BINS * _gain(p.TX_FFT1024_SHIFTS,
                                                                   p.TX_SUB_SHIFT)
        half = p.TX_SUB_HALF
        z = y[:half] + tail.samples if tail.valid else y[:half].copy()
        return z.real, z.imag, TwinTail(y[half:].copy(), spectrum is not None)

    def output(self, blocks, pfb_frames):
        """Bank as one interpolator per sub-band, without the polyphase structure."""
        p = self.p
        length = pfb_frames * p.TX_PFB_FRAME
        streams = {}
        for (subband, frame), (z_re, z_im) in blocks.items():
            first = p.TX_FRAME_PFB_FRAMES * frame + p.TX_SLOT_PFB_FRAMES * subband_slot(subband, p)
            stream = streams.setdefault(subband, np.zeros(pfb_frames, dtype=complex))
            rows = first + np.arange(p.TX_SUB_HALF)
            keep = (rows >= 0) & (rows < pfb_frames)
            stream[rows[keep]] = (z_re + 1j * z_im)[keep]
        n = np.arange(length)
        out = np.zeros(length, dtype=complex)
        gain = (_gain(p.TX_FFT256_SHIFTS, p.TX_HIST_SHIFT) * 2.0 ** -p.TX_BANK_SHIFT
                * self.scale * 2.0 ** -p.TX_SCALE_SHIFT)
        taps = np.asarray(self.prototype, dtype=float)
        for subband, stream in streams.items():
            up = signal.upfirdn(taps, stream, up=p.TX_PFB_FRAME)[:length]
            out += up * np.exp(2j * np.pi * subband * n / p.TX_BRANCHES)
        out *= gain
        return out.real, out.imag, np.zeros(length, dtype=bool)


def simulate_twin(plan, profiles, pulse, prototype, blocks, pfb_frames, scale=UNITY_SCALE,
                  delay=1, late=None, changes=(), dropped=(), p=TX):
    """Float output of the same case as tx_top.simulate."""
    epochs = [Epoch(0, list(plan))] + [Epoch(frame, list(entries)) for frame, entries in changes]
    model = TwinTransmitter(epochs, profiles, pulse, prototype, Host(blocks, delay, late),
                            scale, dropped, p)
    return model.run(pfb_frames)


# -----------------------------------------------------------------------------
# Figures of merit
# -----------------------------------------------------------------------------

def channel_frequency(entry):
    centre = entry.subband if entry.subband < 128 else entry.subband - 256
    fine = entry.fine_freq - (1 << 16) * (entry.fine_freq >= 1 << 15)
    return (centre * SUBBAND_SPACING + entry.bin_offset * BIN_SPACING
            + fine * 4 / 2.0 ** 24 * CHANNEL_RATE)


def _spectrum(x, window):
    return np.abs(np.fft.fft(x * window)) ** 2


def band_error_db(ours, reference, centre, edge, rate=OUTPUT_RATE):
    """Power of ours - reference in |f - centre| <= edge, in dB below the reference there."""
    ours, reference = np.asarray(ours), np.asarray(reference)
    window = signal.windows.blackmanharris(len(reference))
    freq = np.fft.fftfreq(len(reference), 1.0 / rate)
    offset = (freq - centre + rate / 2) % rate - rate / 2
    band = np.abs(offset) <= edge
    signal_power = np.sum(_spectrum(reference, window)[band])
    error_power = np.sum(_spectrum(ours - reference, window)[band])
    return 10 * np.log10(signal_power / error_power)


def purity_db(x, centre, edge, width, guard=12.5e3, rate=OUTPUT_RATE, segment=1 << 15):
    """Channel power over the most powerful window of the given width beyond the guard.

    Windows start guard beyond the band edge on either side and step by half
    a width around the whole output band. Returns the margin in dB and the
    offset of the worst window's centre from the channel centre.
    """
    freq, psd = signal.welch(np.asarray(x), fs=rate, window="blackmanharris",
                             nperseg=min(segment, len(x)), return_onesided=False,
                             scaling="spectrum", detrend=False)
    offset = (freq - centre + rate / 2) % rate - rate / 2
    inside = np.sum(psd[np.abs(offset) <= edge])
    worst, where = -np.inf, 0.0
    start = edge + guard + width / 2
    positions = np.arange(start, rate / 2 - width / 2, width / 2)
    for position in np.concatenate([positions, -positions]):
        power = np.sum(psd[np.abs(offset - position) <= width / 2])
        if power > worst:
            worst, where = power, position
    return 10 * np.log10(inside / max(worst, 1e-300)), where


def pulse_edge(rate_step, rolloff=tx_filters.PULSE_ROLLOFF, p=TX):
    """Occupied band edge of a channel in Hz."""
    symbol_rate = rate_step / 2.0 ** p.TX_TIMING_FRAC_W * CHANNEL_RATE
    return (1.0 + rolloff) * symbol_rate / 2.0


def purity_positions():
    """64 (sub-band, bin offset) positions with sub-band edges, band edges and alias points."""
    positions = []
    for subband in (0, 1, 2, 3, 126, 127, 128, 129):
        for offset in (-256, -255, -128, -37, 0, 41, 255, 256):
            positions.append((subband, offset))
    return positions


def purity_case(entry, profiles, pulse, prototype, scale=UNITY_SCALE, frames=5, seed=0,
                twin=False, p=TX):
    """Purity margin, level and clip count of one channel alone, over its last two frames.

    The symbols are random QPSK. Three frames of fill cover a sub-band whose
    first block is never made.
    """
    rng = np.random.default_rng(seed)
    blocks = {entry.channel: {q: Block(tuple(int(v) for v in rng.integers(0, 4, 16)))
                              for q in range(32 * frames)}}
    run = simulate_twin if twin else simulate
    out = run([entry], profiles, pulse, prototype, blocks, frames * p.TX_FRAME_PFB_FRAMES,
              scale=scale, p=p)
    start = (frames - 2) * p.TX_FRAME_PFB_FRAMES * p.TX_PFB_FRAME
    x = (out.re + 1j * out.im)[start:]
    edge = pulse_edge(entry.rate_step)
    margin, where = purity_db(x, channel_frequency(entry), edge, 2 * edge)
    level = 10 * np.log10(np.mean(np.abs(x) ** 2) / float((1 << (p.TX_OUT_W - 1)) - 1) ** 2)
    return margin, where, level, int(np.count_nonzero(out.clip))
