# =============================================================================
# test_front.py : unit tests of the front-half model
# =============================================================================

import numpy as np
import pytest
import scipy.signal as signal

from gdc_model import filters, fixed, front, metrics, params, twin
from gdc_model.fft import bit_reverse, fft, fft1024, twiddle
from gdc_model.params import FULL

RNG_SEED = 20


# -----------------------------------------------------------------------------
# Package and arithmetic
# -----------------------------------------------------------------------------

def test_params_builds():
    assert FULL.SUBBANDS == 256 and FULL.CHANNELS == 2048
    assert FULL.FFT1024_SHIFTS == 0b11111_00000
    assert FULL.SLOT_PFB_FRAMES == 2 and FULL.PFB_TAPS == 3072
    reduced = params.build("reduced")
    assert reduced.SUBBANDS == 32 and reduced.SLOT_PFB_FRAMES == 16 and reduced.SUBBAND_W == 5
    formal = params.build("formal")
    assert formal.SUBBANDS == 4 and formal.SLOT_CLOCKS == 22 and formal.TIME_SCALED == 1


def test_rq_and_neg():
    assert fixed.rq(3, 1, 8) == 2
    assert fixed.rq(-3, 1, 8) == -1
    assert fixed.rq(-5, 2, 8) == -1
    assert fixed.rq(6, 2, 8) == 2
    assert fixed.rq(1000, 0, 8) == 127 and fixed.rq(-1000, 0, 8) == -128
    assert fixed.neg(-128, 8) == 127 and fixed.neg(127, 8) == -127
    wide = np.array([(1 << 42) + 3, -(1 << 42) - 3], dtype=np.int64)
    assert list(fixed.rq(wide, 2, 48)) == [(1 << 40) + 1, -(1 << 40) - 1]


# -----------------------------------------------------------------------------
# FFT engine
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("points", [4, 8, 128, 256, 1024])
@pytest.mark.parametrize("inverse", [False, True])
def test_fft_matches_numpy(points, inverse):
    rng = np.random.default_rng(RNG_SEED + points)
    re = rng.integers(-(1 << 20), 1 << 20, (3, points))
    im = rng.integers(-(1 << 20), 1 << 20, (3, points))
    result = fft(re, im, points, inverse, 48, 0, 30)
    x = re + 1j * im
    expected = np.fft.ifft(x, axis=-1) * points if inverse else np.fft.fft(x, axis=-1)
    error = np.abs(result.re + 1j * result.im - expected).max()
    assert error < 1e-6 * np.abs(expected).max()


def test_fft_scaled_instance():
    rng = np.random.default_rng(RNG_SEED)
    re = rng.integers(-(1 << 17), 1 << 17, (4, 1024))
    im = rng.integers(-(1 << 17), 1 << 17, (4, 1024))
    result = fft1024(re, im)
    expected = np.fft.fft(re + 1j * im, axis=-1) / 32
    # Twiddle rounding dominates, and it grows as the twiddle width shrinks
    bound = 16 * 2.0 ** (18 - FULL.TWIDDLE_W)
    assert np.abs(result.re + 1j * result.im - expected).max() < bound
    order = bit_reverse(np.arange(1024), 10)
    assert np.array_equal(result.pos_bin, order)
    assert np.array_equal(result.pos_re, result.re[..., order])


def test_twiddle_has_no_tie():
    for points in (128, 256, 1024):
        for inverse in (False, True):
            scale = (1 << (FULL.TWIDDLE_W - 1)) - 1
            angle = 2 * np.pi * np.arange(points) / points
            sign = 1 if inverse else -1
            for exact in (scale * np.cos(angle), scale * sign * np.sin(angle)):
                assert np.abs(np.abs(exact - np.floor(exact)) - 0.5).min() > 1e-6
            re, im = twiddle(points, inverse, FULL.TWIDDLE_W)
            assert re[0] == scale and im[points // 4] == sign * scale


# -----------------------------------------------------------------------------
# Fold and sub-band samples
# -----------------------------------------------------------------------------

@pytest.fixture(scope="module")
def coefficients():
    return filters.load_prototype(), filters.load_profiles()


def test_hex_files_match_design(coefficients):
    coef, table = coefficients
    assert np.array_equal(coef, filters.prototype())
    assert np.array_equal(table, filters.profiles())


def test_fold_against_direct_convolution(coefficients):
    coef, _ = coefficients
    rng = np.random.default_rng(RNG_SEED)
    first, count = front.first_fold(), 6
    length = 128 * (first + count)
    x_re = rng.integers(-32768, 32768, length)
    x_im = rng.integers(-32768, 32768, length)
    acc_re, acc_im = front.fold_acc(x_re, x_im, coef, first, count)

    # Branch sums from the definition
    for row, frame in enumerate(range(first, first + count)):
        for branch in (0, 1, 127, 128, 255):
            taps = np.arange(12)
            index = 128 * frame + 127 - branch - 256 * taps
            assert acc_re[row, branch] == np.sum(coef[branch + 256 * taps] * x_re[index])

    # Transform of the fold equals the modulated prototype convolved with x
    x = x_re + 1j * x_im
    y = np.fft.ifft(acc_re + 1j * acc_im, axis=1) * 256
    for k in (0, 1, 37, 128, 200, 255):
        kernel = coef * np.exp(2j * np.pi * k * np.arange(len(coef)) / 256)
        direct = signal.convolve(x, kernel)[128 * np.arange(first, first + count) + 127]
        assert np.abs(y[:, k] - direct).max() < 1e-6 * np.abs(direct).max()


def test_subband_rotation(coefficients):
    coef, _ = coefficients
    rng = np.random.default_rng(RNG_SEED)
    first, count = front.first_fold(), 4
    length = 128 * (first + count)
    x_re = rng.integers(-4096, 4096, length)
    x_im = rng.integers(-4096, 4096, length)
    sub = front.subband_samples(x_re, x_im, coef, first, count)
    acc_re, acc_im = front.fold_acc(x_re, x_im, coef, first, count)
    u_re = fixed.rq(acc_re, FULL.FOLD_SHIFT, FULL.FOLD_W)
    u_im = fixed.rq(acc_im, FULL.FOLD_SHIFT, FULL.FOLD_W)
    plain = fft(u_re, u_im, 256, True, FULL.FFT256_W, FULL.FFT256_SHIFTS,
                FULL.TWIDDLE_W, FULL.SUB_W, FULL.SUB_SHIFT)
    for row, frame in enumerate(range(first, first + count)):
        for k in (0, 1, 2, 255):
            flip = frame % 2 == 1 and k % 2 == 1
            expected = fixed.neg(plain.re[row, k], FULL.SUB_W) if flip else plain.re[row, k]
            assert sub.re[row, k] == expected


# -----------------------------------------------------------------------------
# Window and chain
# -----------------------------------------------------------------------------

def test_window_wraps_past_bin_zero():
    rng = np.random.default_rng(RNG_SEED)
    spec_re = rng.integers(-1000, 1000, (1, 1024))
    spec_im = rng.integers(-1000, 1000, (1, 1024))
    # A gain of 2^WINDOW_SHIFT passes every bin unchanged
    gain = np.full((1, 128), 1 << FULL.WINDOW_SHIFT)
    x_re, _ = front.window(spec_re, spec_im, [-3], gain, [0])
    assert x_re[0, 0] == spec_re[0, 1021] and x_re[0, 3] == spec_re[0, 0]
    assert x_re[0, 64] == spec_re[0, (-3 - 64) % 1024] and x_re[0, 127] == spec_re[0, 1020]
    x_re, _ = front.window(spec_re, spec_im, [-3], gain, [1])
    assert x_re[0, 0] == fixed.neg(spec_re[0, 1021], FULL.WINDOW_W)
    x_re, _ = front.window(spec_re, spec_im, [-2], gain, [1])
    assert x_re[0, 0] == spec_re[0, 1022]


def test_twin_against_fixed_at_minus_20_dbfs(coefficients):
    coef, table = coefficients
    plan = [front.Channel(7, 3, -37, 3), front.Channel(9, 200, 0, 1)]
    frames = (0, 1)
    length = front.input_length(2)
    freqs = [metrics.channel_frequency(entry) + 1234.5 for entry in plan]
    x_re, x_im = metrics.quantize_input(metrics.tones(length, freqs, [-20.0, -20.0]))
    ours = front.matched_filter_jobs(x_re, x_im, plan, frames, coef, table)
    reference = twin.matched_filter_jobs(x_re, x_im, plan, frames, coef, table)
    assert [(job.channel, job.frame) for job in ours] == [(9, 0), (7, 0), (9, 1), (7, 1)]
    for entry in plan:
        assert metrics.error_db(ours, reference, entry.channel) >= 55.0


def test_stream_is_continuous_across_jobs(coefficients):
    coef, table = coefficients
    entry = front.Channel(5, 77, -37, 1)
    offset = 2345.6
    length = front.input_length(3)
    x_re, x_im = metrics.quantize_input(
        metrics.tones(length, [metrics.channel_frequency(entry) + offset], [-10.0]))
    jobs = front.matched_filter_jobs(x_re, x_im, [entry], range(3), coef, table)
    stream = front.mf_stream(jobs, entry.channel)
    assert len(stream) == 3 * FULL.MF_SAMPLES
    step = stream[1:] * np.conj(stream[:-1])
    expected = np.exp(2j * np.pi * offset / 50e3)
    assert np.abs(step / np.abs(step) - expected).max() < 1e-3
    assert np.std(np.abs(stream)) < 1e-3 * np.mean(np.abs(stream))
