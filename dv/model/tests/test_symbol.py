# =============================================================================
# test_symbol.py : detectors, lock flags and loops of the symbol model
# =============================================================================

import dataclasses
import re
import sys
from pathlib import Path

import numpy as np

import loops
from gdc_model import symbol

ROOT = Path(__file__).resolve().parents[3]
DOC = ROOT / "doc" / "symbol_engine.rst"


# -----------------------------------------------------------------------------
# Settings and state
# -----------------------------------------------------------------------------

def test_config_defaults_are_reset_values():
    table = re.findall(r"^``(\w+)``\s+(0x[0-9A-Fa-f]+|\d+)\s", DOC.read_text(), re.M)
    resets = {name: int(value, 0) for name, value in table}
    cfg = symbol.LoopConfig()
    for name in cfg.__dataclass_fields__:
        assert getattr(cfg, name) == resets[name], name


def test_restart_values_and_status_bits():
    state = symbol.SymbolState()
    assert (state.psiprev, state.lmetric, state.dwell, state.tdwell) == (0, 0, 0, 0)
    assert state.zprev == (0, 0)
    state.timing_lock, state.carrier_lock = 1, 1
    state.gain, state.freq, state.dropped = -0x1234, 0x12345, 7
    word0, word1 = state.status_words()
    assert word0 & 3 == 3 and word0 >> 16 == (-0x1234 >> 8) & 0xFFFF
    assert word1 == 0x0123 | 7 << 16


# -----------------------------------------------------------------------------
# Angle, folding and loop terms
# -----------------------------------------------------------------------------

def test_cordic_table_matches_formula_and_document():
    formula = tuple(round(65536 * np.arctan(2.0 ** -i) / (2 * np.pi)) for i in range(12))
    assert symbol.CORDIC_ANGLES == formula
    row = re.search(r"^``T\[i\]``\s+([\d ]+)$", DOC.read_text(), re.M).group(1)
    assert tuple(int(v) for v in row.split()) == formula


def test_cordic_angle_within_a_few_units():
    for degrees in np.arange(-180.0, 180.0, 7.3):
        for radius, bound in ((300, 128), (8000, 8), (131071, 8)):
            z = (int(round(radius * np.cos(np.radians(degrees)))),
                 int(round(radius * np.sin(np.radians(degrees)))))
            exact = np.angle(z[0] + 1j * z[1]) / (2 * np.pi) * 65536
            assert abs(symbol.wrap(symbol.cordic_angle(z) - int(round(exact)))) <= bound


def test_cordic_half_turn_start_and_zero():
    assert abs(symbol.wrap(symbol.cordic_angle((-1000, 0)) - 32768)) <= 8

    # With y never negative every step adds its angle
    assert symbol.cordic_angle((0, 0)) == sum(symbol.CORDIC_ANGLES)


def test_folding_puts_every_point_at_zero():
    for mod, degrees in ((symbol.MOD_BPSK, (0, 180)), (symbol.MOD_QPSK, (45, 135, 225, 315)),
                         (symbol.MOD_8PSK, range(0, 360, 45)),
                         (symbol.MOD_DQPSK, (45, 135, 225, 315))):
        exponent, offset, _, _ = symbol.modulation(mod)
        for angle in degrees:
            z = (int(round(8000 * np.cos(np.radians(angle)))),
                 int(round(8000 * np.sin(np.radians(angle)))))
            psi = symbol.wrap((symbol.cordic_angle(z) - offset) << exponent)
            assert abs(psi) <= 8 << exponent


def test_unknown_codes_run_as_qpsk():
    for code in (5, 6, 7):
        assert symbol.modulation(code) == symbol.modulation(symbol.MOD_QPSK)


def test_pi4qpsk_offset_alternates_with_sequence():
    assert symbol.angle_offset(symbol.MOD_PI4QPSK, 0) == 8192
    assert symbol.angle_offset(symbol.MOD_PI4QPSK, 4095) == 0
    assert symbol.angle_offset(symbol.MOD_QPSK, 1) == 8192
    assert symbol.modulation(symbol.MOD_PI4QPSK)[0] == 2

    # Successive pi/4-QPSK points fold to the same angle
    for sequence, degrees in enumerate((45, 90, 225, 0, 315, 180)):
        z = (int(round(8000 * np.cos(np.radians(degrees)))),
             int(round(8000 * np.sin(np.radians(degrees)))))
        offset = symbol.angle_offset(symbol.MOD_PI4QPSK, sequence)
        assert abs(symbol.wrap((symbol.cordic_angle(z) - offset) << 2)) <= 32


def test_frequency_wraps_at_half_the_point_spacing():
    limit = 1 << 21
    assert symbol.wrap_frequency(limit - 1, limit) == limit - 1
    assert symbol.wrap_frequency(limit, limit) == -limit
    assert symbol.wrap_frequency(-limit - 5, limit) == limit - 5


def test_triangle_and_loop_terms():
    assert symbol.triangle(16384) == 16384 and symbol.triangle(16385) == 16383
    assert symbol.triangle(-16385) == -16383 and symbol.triangle(-32768) == 0
    assert symbol.loop_term(100, 24) == 0 and symbol.loop_term(100, 257) == 0
    assert symbol.loop_term(-3, 1) == -384 and symbol.loop_term(5, 0) == 1280
    assert symbol.wrap(65535) == -1 and symbol.wrap(32768) == -32768


def test_dqpsk_steps_read_as_documented():
    z = (8192, 0)
    steps = {0: (1, 1), 90: (-1, 1), 180: (-1, -1), 270: (1, -1)}
    for degrees, signs in steps.items():
        angle = -np.radians(degrees)
        zprev = (int(8192 * np.cos(angle)), int(8192 * np.sin(angle)))
        _, r = symbol.differential(z, zprev)
        assert (np.sign(r[0]), np.sign(r[1])) == signs


def test_first_differential_record_is_zero():
    samples = [(3000, 2000), (-2500, 1800)] * 32
    for mod in (symbol.MOD_PI4QPSK, symbol.MOD_DQPSK):
        records = symbol.symbol_job(symbol.SymbolState(), samples, 1, 1 << 19, False, True,
                                    mod=mod)
        assert (records[0].soft_i, records[0].soft_q) == (0, 0)


# -----------------------------------------------------------------------------
# Lock flags and loops
# -----------------------------------------------------------------------------

def test_timing_lock_sets_at_once_and_clears_after_dwell():
    assert symbol.timing_lock_update(0, 0, 767, 768) == (0, 0)
    assert symbol.timing_lock_update(0, 0, 768, 768) == (1, 0)

    # Clear below three quarters of the set level, after LOCK_DWELL records
    flag, dwell = 1, 0
    for count in range(symbol.LOCK_DWELL - 1):
        flag, dwell = symbol.timing_lock_update(flag, dwell, 575, 768)
        assert (flag, dwell) == (1, count + 1)
    assert symbol.timing_lock_update(flag, dwell, 575, 768) == (0, 0)

    # A record at the clear level starts the count again
    assert symbol.timing_lock_update(1, 40, 576, 768) == (1, 0)
    assert symbol.timing_lock_update(1, 40, 5000, 0) == (0, 0)


def test_carrier_lock_dwell():
    flag, dwell = 0, 0
    for count in range(symbol.LOCK_DWELL):
        assert flag == 0
        flag, dwell = symbol.carrier_lock_update(flag, dwell, 4096, 4096, 2)
    assert (flag, dwell) == (1, 0)

    # A record short of the set level starts the count again
    flag, dwell = symbol.carrier_lock_update(0, 40, 4095, 4096, 2)
    assert (flag, dwell) == (0, 0)

    # Clear below three quarters of the set level, for m of 3 half set and clear levels
    assert symbol.carrier_lock_update(1, 63, 3072, 4096, 2) == (1, 0)
    assert symbol.carrier_lock_update(1, 63, 3071, 4096, 2) == (0, 0)
    assert symbol.carrier_lock_update(0, 63, 2048, 4096, 3) == (1, 0)
    assert symbol.carrier_lock_update(1, 10, 1023, 4096, 3) == (1, 11)
    assert symbol.carrier_lock_update(1, 10, 1024, 4096, 3) == (1, 0)
    assert symbol.carrier_lock_update(1, 10, 5000, 0, 2) == (0, 0)


def run(case, cfg=symbol.LoopConfig()):
    samples, rate_step, per_job, _ = loops.stimulus(case)
    state = symbol.SymbolState()
    records = []
    for start in range(0, len(samples), per_job):
        records += symbol.symbol_job(state, samples[start:start + per_job], 0, rate_step,
                                     False, start == 0, cfg, mod=case.mod)
    return state, records


def test_qpsk_locks_and_tracks_carrier():
    case = loops.Case("clean", symbol.MOD_QPSK, 25000.0, 0, 40.0, 200, 300, 400, 11)
    state, records = run(case)
    both = [r.timing_lock and r.carrier_lock for r in records]
    assert both.index(True) < loops.LOCK_TARGET
    assert all(r.carrier_lock for r in records[loops.LOCK_TARGET:])
    assert abs(state.freq / 2 ** 24 - 300 / 25000) < 0.001
    assert not records[0].timing_lock and not records[0].carrier_lock


def test_zero_thresholds_hold_flags_low():
    case = loops.Case("clean", symbol.MOD_8PSK, 12500.0, 1, 40.0, -200, -300, 300, 12)
    cfg = symbol.LoopConfig(timing_lock_threshold=0, carrier_lock_threshold=0)
    state, records = run(case, cfg)
    assert not any(r.timing_lock or r.carrier_lock for r in records)
    assert state.lmetric > 8000 and state.dwell == 0


def test_nudges_keep_their_first_direction_and_stop():
    state = symbol.SymbolState()
    cfg = symbol.LoopConfig()
    state.integ = -5
    values = []
    for record in range(symbol.TIMING_NUDGES + 2):
        state.tmetric = symbol.TIMING_NUDGE_LEVEL - 1
        symbol._on_time(state, (0, 0), 0, False, cfg, symbol.FULL, symbol.MOD_QPSK)
        values.append(state.v - state.integ)
        state.integ = 100
    assert values == [-symbol.TIMING_NUDGE] * symbol.TIMING_NUDGES + [0, 0]

    state = symbol.SymbolState()
    state.timing_lock, state.tmetric, state.tdwell = 1, symbol.TIMING_NUDGE_LEVEL - 1, 0
    symbol._on_time(state, (0, 0), 0, False, cfg, symbol.FULL, symbol.MOD_QPSK)
    assert state.v == 0 and state.nudges == symbol.TIMING_NUDGES


# -----------------------------------------------------------------------------
# Acquisition schedule and cross-product detector
# -----------------------------------------------------------------------------

def test_gear_table_matches_document():
    names = {"Folded": symbol.FLL_FOLDED, "Cross product": symbol.FLL_CROSS,
             "none": symbol.FLL_OFF}
    rows = re.findall(r"^(1, 2|3)\s+(\d)\s+(\d+)\s+(-?\d+)\s+(-?\d+|none)\s+"
                      r"(Folded|Cross product|none)\s+(-?\d+)\s+(-?\d+|none)\s+(-?\d+|none)"
                      r"\s+(\d+)\s+(\d+)\s*$", DOC.read_text(), re.M)

    def number(text):
        return None if text == "none" else int(text)

    table = {1: [], 2: [], 3: []}
    for order, _, first, kp, ki, fll, df, sp, si, tp, ti in rows:
        row = (int(first), int(kp), number(ki), names[fll], int(df), number(sp), number(si),
               int(tp), int(ti))
        for m in ((1, 2) if order == "1, 2" else (3,)):
            table[m].append(row)
    assert {m: tuple(rows) for m, rows in table.items()} == symbol.CARRIER_GEARS


def test_gear_rows_by_count_and_flag():
    cfg = symbol.LoopConfig()
    gear = symbol.carrier_gear
    assert gear(3, 0, 0, cfg) == (2, 4, symbol.FLL_FOLDED, 2)
    assert gear(3, 159, 0, cfg) == (2, 4, symbol.FLL_FOLDED, 2)
    assert gear(3, 160, 0, cfg) == (2, 4, symbol.FLL_FOLDED, 3)
    assert gear(3, 192, 0, cfg) == (2, 4, symbol.FLL_FOLDED, 4)
    assert gear(3, 319, 0, cfg) == (2, 4, symbol.FLL_FOLDED, 4)
    assert gear(3, 0, 0, cfg, True) == (3, 7, symbol.FLL_OFF, 0)
    assert gear(3, 192, 0, cfg, True) == (3, 7, symbol.FLL_OFF, 0)
    assert gear(3, 0, 1, cfg, True) == (3, 7, symbol.FLL_OFF, 0)
    assert gear(3, 319, 1, cfg) == (3, 7, symbol.FLL_OFF, 0)
    assert gear(3, 320, 1, cfg) == (3, 8, symbol.FLL_OFF, 0)
    assert gear(3, 320, 0, cfg, True) == (3, None, symbol.FLL_CROSS, 7)
    assert gear(3, 1792, 0, cfg, True) == (2, 7, symbol.FLL_OFF, 4)
    assert gear(2, 0, 0, cfg, True) == (3, 8, symbol.FLL_OFF, 0)
    assert gear(3, 0, 0, symbol.LoopConfig(pll_ki_shift=0, fll_shift=1)) == \
        (2, 0, symbol.FLL_FOLDED, 0)
    assert gear(3, 320, 0, cfg) == (3, None, symbol.FLL_CROSS, 7)
    assert gear(3, 704, 0, cfg) == (3, None, symbol.FLL_CROSS, 10)
    assert gear(3, 1791, 1, cfg) == (3, 8, symbol.FLL_OFF, 0)
    assert gear(3, 1792, 0, cfg) == (2, 7, symbol.FLL_OFF, 4)
    assert gear(3, 1792, 1, cfg) == (5, 11, symbol.FLL_OFF, 0)
    assert gear(3, 4095, 0, cfg) == (5, 11, symbol.FLL_OFF, 4)
    assert gear(2, 4095, 0, cfg) == (2, 6, symbol.FLL_FOLDED, 4)
    assert gear(1, 4095, 1, cfg) == (3, 8, symbol.FLL_OFF, 0)
    assert gear(3, 500, 0, symbol.LoopConfig(fll_shift=0))[2] == symbol.FLL_OFF


def test_four_point_gear_tracks_in_the_set_dwell_and_slows_its_fll_near_lock():
    cfg = symbol.LoopConfig()
    gear = symbol.carrier_gear
    assert gear(2, 0, 0, cfg) == (2, 6, symbol.FLL_FOLDED, 4)
    assert gear(2, 0, 0, cfg, False, True) == (2, 6, symbol.FLL_FOLDED, 7)
    assert gear(1, 0, 0, cfg, False, True, False) == (2, 6, symbol.FLL_FOLDED, 7)
    assert gear(1, 0, 0, cfg, True, True) == (3, 8, symbol.FLL_OFF, 0)
    assert gear(2, 0, 1, cfg, False, True) == (3, 8, symbol.FLL_OFF, 0)
    assert gear(2, 0, 0, symbol.LoopConfig(fll_shift=0), False, True)[2] == symbol.FLL_OFF
    assert gear(3, 0, 0, cfg, False, True) == (2, 4, symbol.FLL_FOLDED, 4)
    assert gear(3, 0, 0, cfg, False, True, False) == (2, 4, symbol.FLL_FOLDED, 2)
    assert gear(3, 192, 0, cfg, False, True, True) == (2, 4, symbol.FLL_FOLDED, 6)
    assert gear(3, 320, 0, cfg, False, True, True) == (3, None, symbol.FLL_CROSS, 7)


def test_cross_detector_follows_the_turn_less_half_the_loop_frequency():
    radius = 6000
    for degrees in (-60.0, -10.0, -1.0, 1.0, 10.0, 60.0):
        turn = np.radians(degrees)
        q = (int(round(radius * np.cos(turn))), int(round(radius * np.sin(turn))))
        ymid = (radius, 0)
        observed = symbol.cross_detector(q, ymid, 0)
        expected = radius * radius / 2 ** 13 * np.sin(turn) * 4
        assert abs(observed - expected) <= 2 + 0.01 * abs(expected)

        # A loop turning twice as far per symbol leaves nothing
        freq = int(round(2 * degrees / 360.0 * 2 ** 24))
        assert abs(symbol.cross_detector(q, ymid, freq)) <= 4


def test_count_holds_locked_and_wraps_unlocked_and_first_order_gears_hold_the_flag():
    case = loops.Case("clean", symbol.MOD_8PSK, 25000.0, 0, 40.0, 0, 0, 2000, 14)
    samples, rate_step, per_job, _ = loops.stimulus(case)
    state = symbol.SymbolState()
    records = symbol.symbol_job(state, samples[:per_job], 0, rate_step, False, True,
                                mod=case.mod)
    start = state.acquire
    state.acquire = 320
    for begin in range(per_job, len(samples), per_job):
        records += symbol.symbol_job(state, samples[begin:begin + per_job], 0, rate_step,
                                     False, False, mod=case.mod)
    flags = [r.carrier_lock for r in records]
    assert not any(flags[:start + 1792 - 320 + symbol.LOCK_DWELL])
    assert any(flags)

    assert state.carrier_lock
    state.acquire = symbol.ACQUIRE_HELD - 3
    symbol.symbol_job(state, samples[:per_job], 0, rate_step, False, False, mod=case.mod)
    assert state.acquire == symbol.ACQUIRE_HELD
    assert symbol.next_acquire(symbol.ACQUIRE_HELD + 7, True, True, 3) == symbol.ACQUIRE_HELD
    assert symbol.next_acquire(symbol.ACQUIRE_MAX, False, True, 3) == 0
    assert symbol.next_acquire(symbol.ACQUIRE_HELD, False, True, 3) == symbol.ACQUIRE_HELD + 1


def test_count_waits_for_timing_lock_in_row_0():
    wait = symbol.ACQUIRE_WAIT
    assert symbol.next_acquire(wait, False, False, 3) == wait
    assert symbol.next_acquire(wait, False, True, 3) == wait + 1
    assert symbol.next_acquire(wait, True, False, 3) == wait + 1
    assert symbol.next_acquire(wait, False, False, 2) == wait + 1
    assert symbol.next_acquire(wait - 1, False, False, 3) == wait
    assert symbol.next_acquire(wait + 1, False, False, 3) == wait + 2
    assert wait < symbol.CARRIER_GEARS[3][1][0]


# -----------------------------------------------------------------------------
# Reference curves and stimulus
# -----------------------------------------------------------------------------

def test_closed_form_curves():
    assert abs(loops.qpsk_ebn0_at(1e-3) - 6.79) < 0.01
    assert abs(float(loops.qpsk_ber(6.79)) - 1e-3) < 2e-5
    assert 0.08 < float(loops.psk8_ser(10.0)) < 0.095


def test_stimulus_meets_es_n0_at_ideal_instants():
    # Every second sample sits on a symbol, so ideal decisions give the curve
    case = loops.Case("ideal", symbol.MOD_QPSK, 25000.0, 0, 7.0, 0, 0, 40000, 13,
                      level=2.0 ** 20)
    samples, _, _, index = loops.stimulus(case, start=0.0)
    x = np.array(samples[::2], dtype=float) @ np.array([1, 1j])
    sent = loops.points(case.mod)[index[loops.SPAN:loops.SPAN + len(x)]]
    x *= np.exp(-1j * np.angle(np.sum(x * np.conj(sent))))
    decided = loops.decisions(case.mod, x.real, x.imag)
    wrong = loops.QPSK_BITS[decided] ^ loops.QPSK_BITS[index[loops.SPAN:loops.SPAN + len(x)]]
    ber = sum(bin(int(v)).count("1") for v in wrong) / (2 * len(x))
    theory = float(loops.qpsk_ber(7.0 - 10 * np.log10(2)))
    assert abs(ber / theory - 1) < 0.1


# -----------------------------------------------------------------------------
# Lock harness
# -----------------------------------------------------------------------------

def test_differential_stimulus_decodes_to_its_steps():
    for mod in loops.DIFFERENTIAL:
        index = np.array([0, 1, 2, 3, 3, 0, 2, 1, 1])
        data = loops.transmit(mod, index) * np.exp(0.3j)
        product = data[1:] * np.conj(data[:-1])
        if mod == symbol.MOD_DQPSK:
            product *= np.exp(1j * np.pi / 4)
        decided = loops.decisions(mod, product.real, product.imag)
        assert list(decided) == list(index[1:])


def test_bpsk_decisions_and_labels():
    assert list(loops.decisions(symbol.MOD_BPSK, [5, -5, 0], [9, 9, -9])) == [0, 1, 0]
    assert list(loops.labels(symbol.MOD_BPSK, np.array([0, 1]))) == [0, 1]
    assert loops.order(symbol.MOD_BPSK) == 2 and loops.rotations(symbol.MOD_DQPSK) == 1


def test_phase_cases_set_the_first_sample():
    cases = loops.phase_cases(symbol.MOD_QPSK, 10.0, 5400, 1200)
    assert len(cases) == loops.PHASES * loops.PHASE_SEEDS * len(loops.OFFSETS)
    assert len({case.seed for case in cases}) == len(cases)
    assert sorted({case.start for case in cases}) == [k / loops.PHASES for k in range(loops.PHASES)]
    case = dataclasses.replace(cases[-1], symbols=64)
    assert loops.stimulus(case)[0] == loops.stimulus(case, start=case.start)[0]
    assert loops.stimulus(case)[0] != loops.stimulus(dataclasses.replace(case, start=-1.0))[0]
    slow = loops.phase_cases(symbol.MOD_8PSK, 16.0, 6400, 1728, seeds=2, setting=loops.SETTINGS[2])
    assert len(slow) == loops.PHASES * 2 * len(loops.OFFSETS)
    assert all(case.baud == 6250.0 and case.halfbands == 2 for case in slow)
    assert slow[0].name == "8PSK_6k25_hb2_16dB_+200ppm_+300Hz_t00_0"


def test_sweep_channels_are_their_own():
    sys.path.insert(0, str(ROOT / "dv" / "loops"))
    import vectors
    channels = {name: {case.channel for case in build()} for name, build in vectors.TESTS.items()}
    for name in ("sweep_8psk_16", "sweep_qpsk_10", "sweep_qpsk_16"):
        assert len(channels[name]) == loops.PHASES * loops.PHASE_SEEDS * len(loops.OFFSETS)
    sweeps = [name for name in vectors.TESTS if name.startswith("sweep_")]
    assert len(sweeps) == 9
    for name in sweeps:
        assert len(channels[name]) == len(vectors.TESTS[name]())
        assert max(channels[name]) < 2048
        for other, used in channels.items():
            assert other == name or not channels[name] & used


def test_theory_ser_at_10_db():
    assert abs(float(loops.theory_ser(symbol.MOD_QPSK, 10.0)) - 1.565e-3) < 1e-5
    assert float(loops.theory_ser(symbol.MOD_BPSK, 10.0)) < 1e-5
    assert 0.01 < float(loops.theory_ser(symbol.MOD_DQPSK, 10.0)) < 0.03


def test_random_decisions_count_as_false_lock():
    case = loops.Case("random", symbol.MOD_QPSK, 25000.0, 0, 16.0, 0, 0, 800, 14)
    rng = np.random.default_rng(3)
    index = rng.integers(0, 4, 900)
    soft = loops.points(symbol.MOD_QPSK)[rng.integers(0, 4, 800)] * 1000
    flags = [True] * 800
    result = loops.analyse(case, index, soft.real, soft.imag, flags, flags)
    assert result.false_blocks == 6 and result.missed


def test_clean_decisions_pass_and_negative_case_counts_carrier_lock():
    case = loops.Case("clean", symbol.MOD_8PSK, 25000.0, 0, 16.0, 0, 0, 800, 15)
    rng = np.random.default_rng(4)
    index = rng.integers(0, 8, 900)
    soft = loops.points(symbol.MOD_8PSK)[(index[9:809] + 3) % 8] * 1000
    flags = [False] * 20 + [True] * 780
    result = loops.analyse(case, index, soft.real, soft.imag, flags, flags)
    assert result.first_lock == 20 and result.slips == 0 and result.symbol_errors == 0
    assert not result.missed

    quiet = loops.Case("noise", symbol.MOD_QPSK, 25000.0, 0, 0.0, 0, 0, 800, 16,
                       noise_only=True)
    assert loops.analyse(quiet, index, soft.real, soft.imag, flags, flags).missed
    assert not loops.analyse(quiet, index, soft.real, soft.imag, flags, [False] * 800).missed



def test_eight_point_dwell_waits_for_timing_lock():
    # A timing threshold no metric reaches keeps timing lock clear throughout
    cfg = symbol.LoopConfig(timing_lock_threshold=0x7FFF)
    for mod, locks in ((symbol.MOD_8PSK, False), (symbol.MOD_QPSK, True)):
        case = loops.Case("clean", mod, 25000.0, 0, 40.0, 0, 0, 600, 15)
        samples, rate_step, per_job, _ = loops.stimulus(case)
        state = symbol.SymbolState()
        dwells = []
        for begin in range(0, len(samples), per_job):
            symbol.symbol_job(state, samples[begin:begin + per_job], 0, rate_step, False,
                              begin == 0, cfg, mod=mod)
            dwells.append(state.dwell)
        assert not state.timing_lock
        assert state.lmetric >= cfg.carrier_lock_threshold
        assert bool(state.carrier_lock) == locks
        if not locks:
            assert not any(dwells)
