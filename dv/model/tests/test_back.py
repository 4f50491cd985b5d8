# =============================================================================
# test_back.py : unit tests of the back-half model
# =============================================================================

import numpy as np

from gdc_model import condition, params, schedule, symbol
from gdc_model.params import FULL

RNG_SEED = 31


# -----------------------------------------------------------------------------
# Conditioning
# -----------------------------------------------------------------------------

def test_sine_table_and_error():
    table = condition.sine_table()
    assert table[0] == 201 and table[511] == 131071
    phase = np.arange(0, 1 << 24, 251)
    sin, cos = condition.sincos(phase)
    angle = 2 * np.pi * phase / 2 ** 24
    assert np.max(np.abs(sin - 131071 * np.sin(angle))) < 1.15
    assert np.max(np.abs(cos - 131071 * np.cos(angle))) < 1.15
    assert np.all(np.abs(sin) <= 131071) and np.all(np.abs(cos) <= 131071)


def test_scalar_sincos_matches_table():
    rng = np.random.default_rng(RNG_SEED)
    phase = np.concatenate([rng.integers(0, 1 << 24, 20000),
                            np.arange(0, 1 << 24, 1 << 13), np.arange(0, 1 << 24, 1 << 13) - 1])
    phase &= 0xFFFFFF
    sin, cos = condition.sincos(phase)
    scalar = np.array([condition.sincos_int(int(value)) for value in phase])
    assert np.array_equal(scalar[:, 0], sin) and np.array_equal(scalar[:, 1], cos)


def test_halfband_dc_gain():
    assert condition.HALFBAND_TAPS.sum() == 1 << 17
    state = condition.ConditionState()
    ones = np.full(64, 1000, dtype=np.int64)
    for _ in range(2):
        re, im = condition.condition_job(state, ones, ones * 0, 0, 2, False)
    assert np.all(re == 1000) and np.all(im == 0)


def test_mix_moves_tone_to_dc():
    fine = 0x0123
    increment = fine << FULL.FINE_FREQ_SHIFT
    n = np.arange(64)
    tone = 100000 * np.exp(2j * np.pi * increment * n / 2 ** 24)
    state = condition.ConditionState()
    re, im = condition.condition_job(state, np.round(tone.real), np.round(tone.imag), fine, 0,
                                     True)
    assert np.max(np.abs(re - 100000)) < 4 and np.max(np.abs(im)) < 4
    assert state.phase == (64 * increment) % (1 << 24)


def test_condition_jobs_continue():
    rng = np.random.default_rng(RNG_SEED)
    x = rng.integers(-2 ** 20, 2 ** 20, size=(2, 256))
    parts = condition.ConditionState()
    joined_re, joined_im = [], []
    for job in range(4):
        re, im = condition.condition_job(parts, x[0, 64 * job:64 * job + 64],
                                         x[1, 64 * job:64 * job + 64], -0x0400, 1, job == 0)
        joined_re.append(re)
        joined_im.append(im)

    # One long job gives the same samples as four jobs in a row
    mixed_re, mixed_im, _ = condition.mix(x[0], x[1], 0, -0x0400)
    long_re, long_im, _, _ = condition.halfband(mixed_re, mixed_im, np.zeros(22, np.int64),
                                                np.zeros(22, np.int64))
    assert np.array_equal(np.concatenate(joined_re), long_re)
    assert np.array_equal(np.concatenate(joined_im), long_im)


# -----------------------------------------------------------------------------
# Symbol engine
# -----------------------------------------------------------------------------

def test_mitchell_log():
    assert symbol.mitchell_log(0, 0) == 0
    assert symbol.mitchell_log(1, 0) == 0
    assert symbol.mitchell_log(0, 2) == 2048
    assert symbol.mitchell_log(3, 0) == 3 * 1024 + 128


def test_agc_settles_to_reference():
    cfg = symbol.LoopConfig()
    state = symbol.SymbolState()
    rng = np.random.default_rng(RNG_SEED)
    phase = rng.uniform(0, 2 * np.pi, 4000)
    samples = [(int(300 * np.cos(a)), int(300 * np.sin(a))) for a in phase]
    for start in range(0, len(samples), 64):
        symbol.symbol_job(state, samples[start:start + 64], 1, 1 << 19, False, start == 0, cfg)
    scaled = symbol.agc_scale(samples[-1], state.gain)
    power = scaled[0] ** 2 + scaled[1] ** 2
    assert abs(np.log2(power) - cfg.agc_reference / 1024) < 0.3


def test_records_per_rate():
    # Two interpolants per symbol, so rate step 1.0 gives one record per two samples
    for step, expected in ((1 << 19, 32), (1 << 18, 16)):
        state = symbol.SymbolState()
        samples = [(1000, -1000)] * 64
        records = symbol.symbol_job(state, samples, 5, step, False, True)
        assert len(records) == expected
        assert records[0].restart and not any(r.restart for r in records[1:])
        assert [r.sequence for r in records] == list(range(expected))


def test_jobs_continue_across_boundaries():
    rng = np.random.default_rng(RNG_SEED)
    samples = [tuple(int(v) for v in pair) for pair in rng.integers(-3000, 3000, size=(256, 2))]
    state = symbol.SymbolState()
    split = []
    for start in range(0, 256, 64):
        split += symbol.symbol_job(state, samples[start:start + 64], 9, 540000, True, start == 0)
    assert [r.sequence for r in split] == list(range(len(split)))
    assert all(r.overload for r in split)
    assert any(r.stuff for r in split)


def test_record_word_layout():
    record = symbol.Record(channel=117, sequence=0xABC, soft_i=-2, soft_q=3, restart=True,
                           skip=False, stuff=True, overload=False)
    word = record.word()
    assert word >> 52 == 117
    assert (word >> 40) & 0xFFF == 0xABC
    assert (word >> 37) & 1 == 1 and (word >> 35) & 1 == 1 and (word >> 36) & 1 == 0
    assert word & 0xFFFF == 0xFFFE and (word >> 16) & 0xFFFF == 3


# -----------------------------------------------------------------------------
# Schedule
# -----------------------------------------------------------------------------

def test_entry_words():
    entry = schedule.Entry(channel=117, subband=42, bin_offset=-37, fine_freq=0x01A2, profile=3,
                           halfbands=1, rate_step=schedule.rate_step(12500, 1))
    data0, data1, data2 = entry.words()
    assert data0 == 1 | 1 << 4 | 42 << 8 | (0x3FF - 36) << 16
    assert data1 == 0x01A2 | 3 << 16 | 1 << 20
    assert data2 == 1 << 19


def test_job_order_and_restart():
    p = params.build("reduced")
    plan = {ch: schedule.Entry(channel=ch, subband=sub)
            for ch, sub in ((4, 1), (2, 16), (7, 16), (3, 0))}
    jobs = schedule.schedule([schedule.Epoch(0, plan)], 2, p)
    # Slot order is bit-reversed sub-band order: 0, 16, 8, 24, 4, ... then 1
    assert [(job.frame, job.channel) for job in jobs[:4]] == [(0, 3), (0, 2), (0, 7), (0, 4)]
    assert all(job.restart for job in jobs[:4]) and not any(job.restart for job in jobs[4:])

    changed = dict(plan)
    changed[7] = schedule.Entry(channel=7, subband=16, fine_freq=5)
    jobs = schedule.schedule([schedule.Epoch(0, plan), schedule.Epoch(1, changed)], 3, p)
    restarts = [(job.frame, job.channel) for job in jobs if job.restart]
    assert restarts == [(0, 3), (0, 2), (0, 7), (0, 4), (1, 7)]


def test_input_stops_before_next_frame():
    for name in ("full", "reduced"):
        p = params.build(name)
        end = schedule.input_samples(2, p) // p.PFB_DECIMATION
        last_slot = 1048 + 2 * 512 - p.SLOT_PFB_FRAMES
        assert last_slot < end < 1048 + 2 * 512
