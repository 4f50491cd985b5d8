# =============================================================================
# test_tx_stages.py : per-stage checks of the transmitter model
# =============================================================================

import numpy as np
import pytest

from gdc_model import fixed
from gdc_model.fft import bit_reverse
from gdc_model.tx_bank import Bank, synthesize
from gdc_model.tx_modulator import (GRAY8_OCTANT, Block, ChannelState, Descriptor,
                                    EVENT_BURST_END, EVENT_BURST_START, EVENT_UNDERRUN,
                                    modulator_job, point, pulse_terms)
from gdc_model.tx_params import (MOD_BPSK, MOD_DQPSK, MOD_PI4QPSK, MOD_QPSK, TX,
                                 TxEntry, UNITY_GAIN, UNITY_SCALE)
from gdc_model.tx_spectrum import (Spectrum, Tail, block_position, channel_spectrum,
                                   inverse_job, overlap_add, place, subband_samples)

ONE = 1 << TX.TX_TIMING_FRAC_W
HALF_RATE = ONE // 2
AMPLITUDE = (1 << (TX.TX_POINT_W - 1)) - 1
DIAGONAL = int(np.floor(AMPLITUDE * np.sqrt(0.5) + 0.5))


def impulse_pulse(value=1 << TX.TX_SHAPE_SHIFT):
    """A pulse that is nonzero only at offset 0, so sample m at integer time K is a[K]."""
    pulse = np.zeros(512, dtype=np.int64)
    pulse[256] = value
    return pulse


def constant_blocks(value, count=4, last=None):
    return [Block((value,) * 16, last == index) for index in range(count)]


def descriptor(mod=MOD_BPSK, rate=HALF_RATE, gain=UNITY_GAIN, fine=0, restart=True, frame=0):
    return Descriptor(mod, rate, gain, fine, restart, frame)


def relative_error(ours, want):
    return np.sqrt(np.mean(np.abs(ours - want) ** 2) / np.mean(np.abs(want) ** 2))


def samples(result):
    first = TX.TX_JOB_FIRST
    return (result.re[first:first + 64], result.im[first:first + 64])


# -----------------------------------------------------------------------------
# Mapping
# -----------------------------------------------------------------------------

def test_points_take_five_values():
    re, im = point(np.arange(8))
    a, d = AMPLITUDE, DIAGONAL
    assert list(re) == [a, d, 0, -d, -a, -d, 0, d]
    assert list(im) == [0, d, a, d, 0, -d, -a, -d]


def test_8psk_gray_neighbours_differ_in_one_bit():
    code = {int(octant): value for value, octant in enumerate(GRAY8_OCTANT)}
    for octant in range(8):
        assert bin(code[octant] ^ code[(octant + 1) % 8]).count("1") == 1


def test_pulse_terms_interpolate_between_phases():
    pulse = np.arange(512, dtype=np.int64) * 100
    fraction = np.array([0, 1 << 13, (1 << 13) + (1 << 12) * 2, ONE - 2])
    terms = pulse_terms(pulse, fraction)
    assert list(terms[0]) == [100 * 64 * j for j in range(8)]
    assert list(terms[1]) == [100 * (64 * j + 1) for j in range(8)]
    # Half way between phases 1 and 2, f = 2^11 after the shift of F by one
    assert terms[2][0] == 100 + ((100 * 4096 + 2048) >> 12)
    # Last phase of the last symbol interpolates towards PULSE[512] = 0
    assert terms[3][7] == 51100 + ((-51100 * 4095 + 2048) >> 12)


# -----------------------------------------------------------------------------
# Modulator
# -----------------------------------------------------------------------------

def test_burst_start_places_each_symbol_at_its_time():
    blocks = [Block(tuple((i + j) % 2 for i in range(16))) for j in range(4)]
    job = modulator_job(ChannelState(), descriptor(), 0, blocks, impulse_pulse())
    re, im = samples(job)
    assert job.events == [EVENT_BURST_START]
    assert job.advance == 1
    assert job.state.running and job.state.timing == 28 * ONE
    assert not np.any(im)
    for m in range(64):
        k = -4 + m // 2
        if m % 2 == 1 or k < 0:
            assert re[m] == 0
        else:
            bit = (k % 16 + k // 16) % 2
            assert re[m] == (-AMPLITUDE if bit else AMPLITUDE)
    assert not np.any(job.re[:32]) and not np.any(job.re[96:])


def test_idle_job_sends_zeros_and_turns_the_carrier():
    state = ChannelState(theta=5)
    job = modulator_job(state, descriptor(fine=3, restart=False), 7, [None] * 4, impulse_pulse())
    assert not np.any(job.re) and not np.any(job.im)
    assert job.advance == 0 and job.events == []
    assert job.state.theta == (5 + 64 * (3 << TX.FINE_FREQ_SHIFT)) % (1 << 24)
    assert not job.state.running


def test_missing_block_is_an_underrun_with_one_event():
    blocks = [Block((0,) * 16), None, None, None]
    job = modulator_job(ChannelState(), descriptor(), 0, blocks, impulse_pulse())
    re, _ = samples(job)
    assert job.underruns == 12
    assert job.events == [EVENT_BURST_START, EVENT_UNDERRUN]
    assert job.state.underruns == 12
    assert not np.any(re[40:])
    assert job.state.running and job.advance == 1


def test_underrun_count_saturates():
    state = ChannelState(running=True, timing=12 * ONE, underruns=(1 << 16) - 3)
    job = modulator_job(state, descriptor(restart=False), 0, [None] * 4, impulse_pulse())
    assert job.underruns == 32
    assert job.state.underruns == (1 << 16) - 1


def test_end_of_burst_stops_and_frees_the_block():
    blocks = constant_blocks(0, last=0)
    job = modulator_job(ChannelState(), descriptor(), 0, blocks, impulse_pulse())
    re, _ = samples(job)
    assert job.events == [EVENT_BURST_START, EVENT_BURST_END]
    assert job.advance == 1 and not job.state.running
    assert re[38] == AMPLITUDE and re[40] == 0
    assert job.underruns == 0


def test_end_of_burst_later_in_the_window_waits_for_its_tail():
    blocks = constant_blocks(0, last=1)
    state = ChannelState(running=True, timing=12 * ONE)
    job = modulator_job(state, descriptor(restart=False), 0, blocks, impulse_pulse())
    # tE = 44 >= ke + 4 = 35, so the burst ends here and frees blocks 0 and 1
    assert job.events == [EVENT_BURST_END] and job.advance == 2
    re, _ = samples(job)
    assert re[2 * (31 - 12)] == AMPLITUDE and re[2 * (32 - 12)] == 0


@pytest.mark.parametrize("mod, value, start, step", [
    (MOD_DQPSK, 1, 1, 2), (MOD_PI4QPSK, 1, 0, 3), (MOD_PI4QPSK, 2, 0, 7)])
def test_differential_chain_runs_across_jobs(mod, value, start, step):
    pulse = impulse_pulse()
    state, base = ChannelState(), 0
    seen = {}
    for number in range(4):
        blocks = constant_blocks(value, count=4)
        job = modulator_job(state, descriptor(mod=mod, restart=number == 0), base, blocks, pulse)
        re, im = samples(job)
        time = state.timing - 16 * base * ONE if number else -4 * ONE
        for m in range(0, 64, 2):
            k = 16 * base + (time + m * HALF_RATE) // ONE
            if k >= 0:
                seen.setdefault(k, (int(re[m]), int(im[m])))
        state, base = job.state, base + job.advance
    for k, value_seen in seen.items():
        octant = (start + step * (k + 1)) % 8
        want = point(octant)
        assert value_seen == (int(want[0]), int(want[1])), k
    last_due = int(np.ceil(state.timing / ONE)) - 1
    assert state.octant == (start + step * (last_due + 1)) % 8


@pytest.mark.parametrize("rate", [ONE // 8, ONE // 4, 3 * ONE // 10, ONE // 2])
def test_timing_advances_by_rate_and_window_follows(rate):
    state, base = ChannelState(), 0
    pulse = impulse_pulse()
    for number in range(20):
        blocks = [Block((0,) * 16) for _ in range(4)]
        job = modulator_job(state, descriptor(mod=MOD_QPSK, rate=rate, restart=number == 0),
                            base, blocks, pulse)
        assert job.underruns == 0
        state, base = job.state, base + job.advance
        reach = state.timing // ONE - 3
        assert 16 * base <= reach < 16 * base + 16
    assert state.timing == -4 * ONE + 20 * 64 * rate


def test_gain_scales_the_samples():
    blocks = constant_blocks(1, count=4)
    full = modulator_job(ChannelState(), descriptor(mod=MOD_QPSK), 0, blocks, impulse_pulse(1 << (TX.TX_SHAPE_SHIFT - 1)))
    half = modulator_job(ChannelState(), descriptor(mod=MOD_QPSK, gain=UNITY_GAIN // 2), 0,
                         blocks, impulse_pulse(1 << (TX.TX_SHAPE_SHIFT - 1)))
    assert np.max(np.abs(full.re - 2 * half.re)) <= 2
    assert np.max(np.abs(full.im - 2 * half.im)) <= 2


def test_carrier_rotates_by_the_fine_frequency():
    blocks = constant_blocks(0, count=4)
    fine = 1 << 12
    job = modulator_job(ChannelState(), descriptor(fine=fine), 0, blocks, impulse_pulse())
    re, im = samples(job)
    increment = fine << TX.FINE_FREQ_SHIFT
    for m in range(8, 64, 2):
        angle = 2 * np.pi * m * increment / 2 ** 24
        assert abs(re[m] - AMPLITUDE * np.cos(angle)) <= 2
        assert abs(im[m] - AMPLITUDE * np.sin(angle)) <= 2


# -----------------------------------------------------------------------------
# Channel spectrum
# -----------------------------------------------------------------------------

def test_channel_spectrum_matches_a_float_transform():
    rng = np.random.default_rng(11)
    u_re = np.zeros(128, dtype=np.int64)
    u_im = np.zeros(128, dtype=np.int64)
    u_re[32:96] = rng.integers(-1 << 16, 1 << 16, 64)
    u_im[32:96] = rng.integers(-1 << 16, 1 << 16, 64)
    x_re, x_im = channel_spectrum(u_re, u_im)
    want = np.fft.fft(u_re + 1j * u_im)
    assert relative_error(x_re + 1j * x_im, want) < 1e-3


def test_channel_spectrum_is_linear():
    rng = np.random.default_rng(12)
    a = rng.integers(-1 << 15, 1 << 15, (2, 128))
    b = rng.integers(-1 << 15, 1 << 15, (2, 128))
    xa, xb, xs = channel_spectrum(*a), channel_spectrum(*b), channel_spectrum(*(a + b))
    assert np.max(np.abs(xa[0] + xb[0] - xs[0])) <= 16
    assert np.max(np.abs(xa[1] + xb[1] - xs[1])) <= 16


def test_channel_spectrum_of_a_constant_is_one_bin():
    u_re = np.zeros(128, dtype=np.int64)
    u_re[32:96] = 1000
    x_re, x_im = channel_spectrum(u_re, np.zeros(128, dtype=np.int64))
    assert abs(x_re[0] - 64000) <= 8
    assert np.max(np.abs(x_re[1::2])) > 0
    assert np.max(np.abs(x_re[2::2])) <= 8 and np.max(np.abs(x_im[2::2])) <= 8


# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------

def flat(value=1 << TX.TX_PLACE_SHIFT):
    return np.full(128, value, dtype=np.int64)


def test_placement_at_offset_with_wrap_past_bin_zero():
    spectrum = Spectrum.empty()
    x_re = np.arange(128, dtype=np.int64)
    place(spectrum, x_re, -x_re, -60, flat(), 0)
    re, im = spectrum.bins()
    for r in range(128):
        d = r if r < 64 else r - 128
        assert re[(-60 + d) % 1024] == r and im[(-60 + d) % 1024] == -r
    assert np.count_nonzero(spectrum.touched) == 128
    assert not np.any(re[4:900])


def test_profile_product_rounds_half_up():
    spectrum = Spectrum.empty()
    profile = flat(1 << (TX.TX_PLACE_SHIFT - 1))
    place(spectrum, np.full(128, 3, dtype=np.int64), np.full(128, -3, dtype=np.int64), 0, profile, 0)
    re, im = spectrum.bins()
    assert re[0] == 2 and im[0] == -1


@pytest.mark.parametrize("offset, frame, sign", [(5, 1, -1), (5, 2, 1), (4, 1, 1)])
def test_odd_offset_in_odd_frame_is_negated(offset, frame, sign):
    spectrum = Spectrum.empty()
    place(spectrum, np.full(128, 7, dtype=np.int64), np.zeros(128, dtype=np.int64), offset, flat(),
          frame)
    assert spectrum.bins()[0][offset] == 7 * sign


def test_jobs_accumulate_and_saturate():
    spectrum = Spectrum.empty()
    top = (1 << (TX.TX_POOL_W - 1)) - 1
    x = np.full(128, top, dtype=np.int64)
    place(spectrum, x, -x, 0, flat(), 0)
    saturated = place(spectrum, x, -x, 64, flat(), 0)
    re, im = spectrum.bins()
    assert re[0] == top and im[0] == -top - 1
    assert re[63] == top and re[64] == top and re[127] == top
    assert saturated == 128


def test_negation_of_the_most_negative_bin_saturates():
    spectrum = Spectrum.empty()
    low = -(1 << (TX.TX_POOL_W - 1))
    place(spectrum, np.full(128, low, dtype=np.int64), np.zeros(128, dtype=np.int64), 1, flat(), 1)
    assert spectrum.bins()[0][1] == (1 << (TX.TX_POOL_W - 1)) - 1


# -----------------------------------------------------------------------------
# Inverse jobs and overlap-add
# -----------------------------------------------------------------------------

def test_inverse_of_one_bin_is_a_constant_block():
    spectrum = Spectrum.empty()
    x = np.zeros(128, dtype=np.int64)
    x[0] = (128 * 1000) << TX.TX_SUB_SHIFT
    place(spectrum, x, np.zeros(128, dtype=np.int64), 0, flat(), 0)
    z_re, z_im, tail = inverse_job(spectrum, Tail.invalid())
    assert np.max(np.abs(z_re - 1000)) <= 1 and np.max(np.abs(z_im)) <= 1
    assert tail.valid and np.max(np.abs(tail.re - 1000)) <= 1


def test_overlap_add_tail_rules():
    y = np.arange(1024, dtype=np.int64)
    tail = Tail.invalid()
    z_re, _, tail = overlap_add(y, -y, tail, empty=False)
    assert list(z_re) == list(range(512)) and tail.valid
    z_re, z_im, tail = overlap_add(y, -y, tail, empty=False)
    assert list(z_re) == [j + 512 + j for j in range(512)]
    assert list(z_im) == [-(j + 512 + j) for j in range(512)]
    z_re, _, tail = inverse_job(None, tail)
    assert list(z_re) == list(range(512, 1024)) and not tail.valid
    z_re, _, tail = overlap_add(y, y, tail, empty=False)
    assert list(z_re) == list(range(512))


def test_overlap_add_saturates():
    top = (1 << (TX.TX_SUB_W - 1)) - 1
    y = np.full(1024, top, dtype=np.int64)
    _, _, tail = overlap_add(y, -y - 1, Tail.invalid(), empty=False)
    z_re, z_im, _ = overlap_add(y, -y - 1, tail, empty=False)
    assert np.all(z_re == top) and np.all(z_im == -top - 1)


def test_inverse_transform_orders_bins_like_numpy():
    rng = np.random.default_rng(13)
    spectrum = Spectrum.empty()
    x = rng.integers(-1 << 20, 1 << 20, (2, 128))
    place(spectrum, x[0], x[1], 300, flat(), 0)
    y_re, y_im, _ = inverse_job(spectrum, Tail.invalid())
    bins = spectrum.bins()
    want = np.fft.ifft(bins[0] + 1j * bins[1]) * 1024 / 128 / (1 << TX.TX_SUB_SHIFT)
    assert relative_error(y_re + 1j * y_im, want[:512]) < 1e-3


# -----------------------------------------------------------------------------
# Sub-band samples
# -----------------------------------------------------------------------------

def test_subband_read_position_and_rotation():
    z = (np.arange(512, dtype=np.int64) + 1, -np.arange(512, dtype=np.int64) - 1)
    ready = {(1, 0): z, (0, 1): z}
    slot = int(bit_reverse(1, 8))
    assert block_position(1, 2 * slot + 5) == (0, 5)
    re, im = subband_samples(2 * slot + 5, ready)
    assert re[1] == -6 and im[1] == 6
    re, _ = subband_samples(2 * slot + 6, ready)
    assert re[1] == 7
    re, _ = subband_samples(512 + 3, ready)
    assert re[0] == 4
    re, _ = subband_samples(2 * slot - 1, ready)
    assert re[1] == 0


# -----------------------------------------------------------------------------
# Bank
# -----------------------------------------------------------------------------

def test_bank_impulse_traces_the_prototype():
    rng = np.random.default_rng(14)
    prototype = rng.integers(-1 << (TX.TX_PFB_COEF_W - 1), 1 << (TX.TX_PFB_COEF_W - 1), 3072)
    bank = Bank(prototype)
    halvings = bin(TX.TX_FFT256_SHIFTS).count("1") + TX.TX_HIST_SHIFT
    value = (1 << halvings) * 1000
    outputs = []
    for frame in range(26):
        sub = np.zeros(256, dtype=np.int64)
        if frame == 0:
            sub[0] = value
        outputs.append(bank.frame(sub, np.zeros(256, dtype=np.int64)))
    re = np.concatenate([out.re for out in outputs])
    want = fixed.rq(fixed.rq(prototype * 1000, TX.TX_BANK_SHIFT, TX.TX_BANK_W) * UNITY_SCALE,
                    TX.TX_SCALE_SHIFT, TX.TX_OUT_W)
    assert np.max(np.abs(re[:3072] - want)) <= 1
    assert not np.any(re[3072:])


def test_bank_history_matches_the_batch_form():
    rng = np.random.default_rng(15)
    prototype = rng.integers(-1 << 17, 1 << 17, 3072)
    sub_re = rng.integers(-1 << 19, 1 << 19, (30, 256))
    sub_im = rng.integers(-1 << 19, 1 << 19, (30, 256))
    bank = Bank(prototype, scale=3000)
    frames = [bank.frame(sub_re[k], sub_im[k]) for k in range(30)]
    batch = synthesize(sub_re, sub_im, prototype, 3000)
    assert np.array_equal(np.concatenate([f.re for f in frames]), batch.re)
    assert np.array_equal(np.concatenate([f.im for f in frames]), batch.im)
    assert np.array_equal(np.concatenate([f.clip for f in frames]), batch.clip)


def test_bank_clip_flags_follow_saturation():
    prototype = np.zeros(3072, dtype=np.int64)
    prototype[0] = (1 << (TX.TX_PFB_COEF_W - 1)) - 1
    bank = Bank(prototype, scale=1 << 15)
    sub = np.zeros(256, dtype=np.int64)
    sub[0] = 16 * 40000
    out = bank.frame(sub, np.zeros(256, dtype=np.int64))
    assert out.clip[0] and out.re[0] == (1 << 15) - 1
    assert not np.any(out.clip[1:])


def test_channel_entry_words_follow_the_register_fields():
    entry = TxEntry(channel=5, mod=MOD_DQPSK, subband=0xA5, bin_offset=-3, fine_freq=0x1234,
                    profile=6, gain=0x8001, rate_step=0x4_0000)
    data0, data1, data2 = entry.words()
    assert data0 == 1 | 4 << 4 | 0xA5 << 8 | 0x3FD << 16 | 6 << 28
    assert data1 == 0x1234 | 0x8001 << 16
    assert data2 == 0x4_0000
