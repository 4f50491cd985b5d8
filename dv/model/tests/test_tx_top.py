# =============================================================================
# test_tx_top.py : whole-transmitter model and its double-precision twin
# =============================================================================

from dataclasses import replace

import numpy as np
import pytest

from gdc_model import tx_filters, tx_twin
from gdc_model.tx_modulator import EVENT_BURST_END, EVENT_BURST_START, EVENT_UNDERRUN, Block
from gdc_model.tx_params import MOD_BPSK, MOD_DQPSK, TX, UNITY_SCALE, TxEntry, make, rate_step
from gdc_model.tx_spectrum import subband_slot
from gdc_model.tx_top import first_read, issue_pfb_frame, simulate

PULSE = tx_filters.pulse()
PROFILES = tx_filters.profiles()
PROTOTYPE = tx_filters.prototype()
FRAME = TX.TX_FRAME_PFB_FRAMES


def random_blocks(channel, count=64, seed=0, values=4, last=None):
    rng = np.random.default_rng(seed + channel)
    return {q: Block(tuple(int(v) for v in rng.integers(0, values, 16)), q == last)
            for q in range(count)}


def run(entries, pfb_frames, blocks=None, **options):
    blocks = blocks or {e.channel: random_blocks(e.channel) for e in entries}
    return simulate(entries, PROFILES, PULSE, PROTOTYPE, blocks, pfb_frames, **options)


def jobs_of(result, channel):
    return [job for job in result.jobs if job.channel == channel]


# -----------------------------------------------------------------------------
# Time base and job flow
# -----------------------------------------------------------------------------

def test_issue_timeline_runs_lead_slots_ahead():
    assert issue_pfb_frame(0, TX.TX_LEAD) == 0
    assert issue_pfb_frame(1, 0) == FRAME - 2 * TX.TX_LEAD
    assert first_read(3, 1) - issue_pfb_frame(1, subband_slot(3)) == 2 * TX.TX_LEAD


def test_reduced_build_has_longer_slots():
    reduced = make(SUBBANDS=32)
    assert reduced.TX_SLOT_PFB_FRAMES == 16
    assert issue_pfb_frame(0, reduced.TX_LEAD, reduced) == 0
    assert first_read(1, 2, reduced) == 2 * FRAME + 16 * 16
    entry = TxEntry(channel=3, subband=1, rate_step=rate_step(25000))
    result = simulate([entry], PROFILES, PULSE, PROTOTYPE, {3: random_blocks(3)}, 3 * FRAME,
                      p=reduced)
    assert [job.frame for job in jobs_of(result, 3)] == [0, 1, 2]
    start = first_read(1, 1, reduced) * 128
    assert not np.any(result.re[:start]) and np.any(result.re[start:])


def test_restart_job_requests_the_window_and_the_next_job_starts():
    entry = TxEntry(channel=7, subband=3, rate_step=rate_step(25000))
    result = run([entry], 4 * FRAME)
    jobs = jobs_of(result, 7)
    assert [job.frame for job in jobs] == [0, 1, 2, 3]
    assert jobs[0].restart and not any(job.restart for job in jobs[1:])
    assert jobs[0].present == (False,) * 4 and jobs[0].events == []
    assert jobs[1].events == [EVENT_BURST_START]
    first = [(r.channel, r.generation, r.sequence) for r in result.requests if r.frame == 0]
    assert first == [(7, 1, q) for q in range(8)]
    sequences = [r.sequence for r in result.requests]
    assert sequences == list(range(len(sequences)))
    assert len(sequences) == 8 + sum(job.advance for job in jobs)


def test_subbands_of_the_first_slots_start_one_frame_late():
    entries = [TxEntry(channel=1, subband=0), TxEntry(channel=2, subband=int(np.argmax(
        [subband_slot(s) == TX.TX_LEAD for s in range(256)])))]
    result = run(entries, 2 * FRAME)
    assert [job.frame for job in jobs_of(result, 1)] == [1]
    assert [job.frame for job in jobs_of(result, 2)] == [0, 1]
    assert (0, 0) not in result.blocks and (0, 1) in result.blocks


def test_output_is_silent_until_the_first_burst_reaches_the_bank():
    entry = TxEntry(channel=4, subband=9, rate_step=rate_step(25000))
    result = run([entry], 3 * FRAME)
    start = first_read(9, 1) * 128
    assert not np.any(result.re[:start]) and not np.any(result.im[:start])
    assert np.any(result.re[start:])


def test_burst_end_then_next_burst():
    # At 25 kbaud a job sends two blocks, so block 5 ends the burst in the job of frame 4
    entry = TxEntry(channel=3, subband=5, rate_step=rate_step(25000))
    blocks = {3: random_blocks(3, last=5)}
    result = run([entry], 6 * FRAME, blocks)
    jobs = jobs_of(result, 3)
    assert [job.events for job in jobs] == [[], [EVENT_BURST_START], [], [], [EVENT_BURST_END],
                                            [EVENT_BURST_START]]
    assert jobs[4].base == 5 and jobs[4].advance == 1 and jobs[5].base == 6


def test_withheld_block_is_an_underrun():
    entry = TxEntry(channel=6, subband=12, rate_step=rate_step(25000))
    result = run([entry], 5 * FRAME, late={(6, 5): None})
    underruns = sum(job.underruns for job in jobs_of(result, 6))
    assert underruns == 16
    assert any(EVENT_UNDERRUN in job.events for job in jobs_of(result, 6))


def test_disabling_the_last_channel_flushes_the_tail():
    entry = TxEntry(channel=2, subband=20, rate_step=rate_step(25000))
    result = run([entry], 4 * FRAME, changes=[(2, [])])
    assert (20, 2) in result.blocks and (20, 3) not in result.blocks
    reference = run([entry], 4 * FRAME)
    flush = result.blocks[(20, 2)]
    assert np.any(flush[0])
    assert not np.array_equal(flush[0], reference.blocks[(20, 2)][0])


def test_dropped_block_reads_zero_and_invalidates_the_tail():
    entry = TxEntry(channel=2, subband=20, rate_step=rate_step(25000))
    normal = run([entry], 4 * FRAME)
    dropped = run([entry], 4 * FRAME, dropped={(20, 1)})
    assert (20, 1) not in dropped.blocks
    assert any(event[1] == "subband_overrun" for event in dropped.events)
    tail = normal.blocks[(20, 2)][0] - dropped.blocks[(20, 2)][0]
    assert np.any(tail)
    assert np.array_equal(normal.blocks[(20, 3)][0], dropped.blocks[(20, 3)][0])


def test_moved_channel_gets_one_job_per_frame_and_keeps_its_queue():
    entry = TxEntry(channel=9, subband=1, rate_step=rate_step(12500))
    moved = TxEntry(channel=9, subband=2, rate_step=rate_step(12500))
    result = run([entry], 4 * FRAME, changes=[(2, [moved])])
    jobs = jobs_of(result, 9)
    assert [job.frame for job in jobs] == [0, 1, 2, 3]
    assert [job.subband for job in jobs] == [1, 1, 2, 2]
    assert [job.restart for job in jobs] == [True, False, False, False]
    assert jobs[2].base == jobs[1].base + jobs[1].advance
    assert (1, 2) in result.blocks


def test_only_enable_modulation_and_rate_step_restart():
    entry = TxEntry(channel=4, subband=9, rate_step=rate_step(25000))
    changes = [(2, [replace(entry, gain=0x2000, fine_freq=0x100, bin_offset=40, profile=3)]),
               (3, [replace(entry, mod=MOD_BPSK)]), (4, [replace(entry, mod=MOD_BPSK,
                                                                 rate_step=rate_step(12500))])]
    result = run([entry], 6 * FRAME, changes=changes)
    jobs = jobs_of(result, 4)
    assert [job.restart for job in jobs] == [True, False, False, True, True, False]
    assert [job.generation for job in jobs] == [1, 1, 1, 2, 3, 3]
    assert jobs[2].events == [] and jobs[2].underruns == 0


def test_unchanged_channel_runs_on_through_a_commit():
    a = TxEntry(channel=1, subband=1, rate_step=rate_step(25000))
    b = TxEntry(channel=2, subband=1, bin_offset=100, rate_step=rate_step(25000))
    c = TxEntry(channel=3, subband=7, rate_step=rate_step(25000))
    result = run([a, b], 4 * FRAME, changes=[(2, [a, c])])
    assert [job.restart for job in jobs_of(result, 1)] == [True, False, False, False]
    assert [job.frame for job in jobs_of(result, 2)] == [0, 1]
    assert jobs_of(result, 3)[0].restart and jobs_of(result, 3)[0].frame == 2


def test_requests_come_in_issue_order():
    entries = [TxEntry(channel=c, subband=s, bin_offset=64 * k - 128, rate_step=rate_step(25000))
               for k, (c, s) in enumerate([(10, 3), (4, 3), (7, 64), (1, 2)])]
    result = run(entries, 2 * FRAME)
    order = [job.channel for job in result.jobs if job.frame == 1]
    assert order == [7, 1, 4, 10]
    # Sub-band 64 sits in slot 2, before the issue timeline starts
    channels = [r.channel for r in result.requests if r.frame == 0]
    assert channels == [c for c in (1, 4, 10) for _ in range(8)]


# -----------------------------------------------------------------------------
# Tones and accuracy
# -----------------------------------------------------------------------------

def tone_case(entry, pfb_frames=3 * FRAME):
    blocks = {entry.channel: {q: Block((0,) * 16) for q in range(64)}}
    fixed = run([entry], pfb_frames, blocks)
    twin = tx_twin.simulate_twin([entry], PROFILES, tx_filters.pulse_ideal(),
                                 tx_filters.prototype_ideal(), blocks, pfb_frames)
    return fixed, twin


@pytest.mark.parametrize("subband, offset, fine", [(3, 41, 300), (130, -255, -500), (77, 256, 0)])
def test_tone_comes_out_at_the_channel_frequency(subband, offset, fine):
    entry = TxEntry(channel=1, mod=MOD_BPSK, subband=subband, bin_offset=offset,
                    fine_freq=fine & 0xFFFF, rate_step=rate_step(25000))
    fixed, twin = tone_case(entry)
    steady = slice(2 * FRAME * 128, 3 * FRAME * 128)
    x = (fixed.re + 1j * fixed.im)[steady]
    spectrum = np.abs(np.fft.fft(x)) ** 2
    freq = np.fft.fftfreq(len(x), 1 / tx_twin.OUTPUT_RATE)
    want = tx_twin.channel_frequency(entry)
    assert abs(freq[np.argmax(spectrum)] - want) <= 2 * 51.2e6 / len(x)
    y = (twin.re + 1j * twin.im)[steady]
    assert tx_twin.band_error_db(x, y, want, 1e3) >= 55


def test_fixed_point_matches_the_twin_in_band():
    entry = TxEntry(channel=5, subband=3, bin_offset=41, fine_freq=300, rate_step=rate_step(25000))
    blocks = {5: random_blocks(5, count=64)}
    fixed = run([entry], 3 * FRAME, blocks)
    twin = tx_twin.simulate_twin([entry], PROFILES, tx_filters.pulse_ideal(),
                                 tx_filters.prototype_ideal(), blocks, 3 * FRAME)
    steady = slice(FRAME * 128, 3 * FRAME * 128)
    x = (fixed.re + 1j * fixed.im)[steady]
    y = (twin.re + 1j * twin.im)[steady]
    edge = tx_twin.pulse_edge(entry.rate_step)
    assert tx_twin.band_error_db(x, y, tx_twin.channel_frequency(entry), edge) >= 55
    assert not np.any(fixed.clip)


ACCURACY_CHANNELS = [
    TxEntry(channel=5, subband=3, bin_offset=41, fine_freq=300, profile=0,
            rate_step=rate_step(25000)),
    TxEntry(channel=6, subband=77, bin_offset=-255, fine_freq=0xFF00, profile=1,
            rate_step=rate_step(12500)),
    TxEntry(channel=7, subband=130, bin_offset=255, fine_freq=0xFE00, mod=MOD_DQPSK, profile=2,
            rate_step=rate_step(6250)),
]
RATE_PROFILES = tx_filters.quantize(tx_filters.rate_profiles(), TX.TX_PROFILE_COEF_W)


@pytest.mark.parametrize("level", [-50, -30, -6])
@pytest.mark.parametrize("index", range(len(ACCURACY_CHANNELS)))
def test_accuracy_target_over_channel_levels(index, level):
    """Error at least 55 dB below the signal in the channel's band against the twin."""
    entry = ACCURACY_CHANNELS[index]
    blocks = {entry.channel: random_blocks(entry.channel, count=64)}
    steady = slice(2 * FRAME * 128, 3 * FRAME * 128)
    probe = tx_twin.simulate_twin([entry], RATE_PROFILES, tx_filters.pulse_ideal(),
                                  tx_filters.prototype_ideal(), blocks, 3 * FRAME)
    unity_db = 10 * np.log10(np.mean(np.abs((probe.re + 1j * probe.im)[steady]) ** 2)
                             / 32767.0 ** 2)
    gain = (1 << 14) * 10 ** ((level - unity_db) / 20)
    scale = UNITY_SCALE
    while gain >= (1 << 16) - 1:
        gain /= 2
        scale *= 2
    assert scale < 1 << 16
    entry = TxEntry(**{**entry.__dict__, "gain": int(round(gain))})
    fixed = simulate([entry], RATE_PROFILES, PULSE, PROTOTYPE, blocks, 3 * FRAME, scale=scale)
    twin = tx_twin.simulate_twin([entry], RATE_PROFILES, tx_filters.pulse_ideal(),
                                 tx_filters.prototype_ideal(), blocks, 3 * FRAME, scale=scale)
    x = (fixed.re + 1j * fixed.im)[steady]
    y = (twin.re + 1j * twin.im)[steady]
    measured = 10 * np.log10(np.mean(np.abs(y) ** 2) / 32767.0 ** 2)
    assert abs(measured - level) < 0.5 and not np.any(fixed.clip)
    edge = tx_twin.pulse_edge(entry.rate_step)
    assert tx_twin.band_error_db(x, y, tx_twin.channel_frequency(entry), edge) >= 55


def test_purity_measure_sees_an_interferer():
    rate = tx_twin.OUTPUT_RATE
    n = np.arange(1 << 17)
    wanted = np.exp(2j * np.pi * 1e6 * n / rate)
    spur = 10 ** (-60 / 20) * np.exp(2j * np.pi * 1.2e6 * n / rate)
    margin, where = tx_twin.purity_db(wanted + spur, 1e6, 10e3, 20e3)
    assert 55 < margin < 65 and abs(where - 0.2e6) <= 20e3
    margin, _ = tx_twin.purity_db(wanted, 1e6, 10e3, 20e3)
    assert margin > 100


# -----------------------------------------------------------------------------
# Spectral purity
# -----------------------------------------------------------------------------

LOWPASS = tx_filters.lowpass_profiles()
UNITY_LEVEL_DBFS = -25.0


def gain_and_scale(level):
    """Gain and OUT_SCALE for a 25 kbaud channel level, from its level at unity."""
    gain = int(round((1 << 14) * 10 ** ((level - UNITY_LEVEL_DBFS) / 20)))
    scale = UNITY_SCALE
    while gain >= 1 << 16:
        gain //= 2
        scale *= 2
    return gain, scale


@pytest.mark.parametrize("subband, offset", [(0, 256), (1, -255), (128, 41), (127, 0)])
def test_twin_meets_purity_at_edge_positions(subband, offset):
    entry = TxEntry(channel=3, subband=subband, bin_offset=offset, rate_step=rate_step(25000))
    margin, _, _, _ = tx_twin.purity_case(entry, LOWPASS, tx_filters.pulse_ideal(),
                                          tx_filters.prototype_ideal(), twin=True)
    assert margin >= 75


@pytest.mark.parametrize("level", [-6.0, UNITY_LEVEL_DBFS])
@pytest.mark.parametrize("subband, offset", [(1, -255), (200, 41), (2, -256)])
def test_purity_target(level, subband, offset):
    """Output in any channel-wide window 12.5 kHz beyond the band edge at least 75 dB down."""
    gain, scale = gain_and_scale(level)
    entry = TxEntry(channel=3, subband=subband, bin_offset=offset, rate_step=rate_step(25000),
                    gain=gain)
    margin, where, measured, clipped = tx_twin.purity_case(entry, LOWPASS, PULSE, PROTOTYPE,
                                                           scale=scale)
    assert abs(measured - level) < 1.0 and clipped == 0
    assert margin >= 75, f"{margin:.1f} dB at {where / 1e3:.1f} kHz from the channel"


def test_full_subband_matches_the_twin_per_channel():
    entries = [TxEntry(channel=k, subband=5, bin_offset=-224 + 64 * k + (k % 2),
                       fine_freq=(97 * k) & 0xFFFF, profile=k % 8, rate_step=rate_step(25000),
                       gain=1 << 12) for k in range(8)]
    entries.append(TxEntry(channel=8, subband=6, bin_offset=-255, rate_step=rate_step(12500)))
    blocks = {e.channel: random_blocks(e.channel) for e in entries}
    fixed = simulate(entries, LOWPASS, PULSE, PROTOTYPE, blocks, 3 * FRAME)
    twin = tx_twin.simulate_twin(entries, LOWPASS, PULSE, PROTOTYPE, blocks, 3 * FRAME)
    steady = slice(2 * FRAME * 128, 3 * FRAME * 128)
    x = (fixed.re + 1j * fixed.im)[steady]
    y = (twin.re + 1j * twin.im)[steady]
    assert fixed.saturations == 0 and not np.any(fixed.clip)
    for entry in entries:
        edge = tx_twin.pulse_edge(entry.rate_step)
        assert tx_twin.band_error_db(x, y, tx_twin.channel_frequency(entry), edge) >= 55, entry


# -----------------------------------------------------------------------------
# Host scripts
# -----------------------------------------------------------------------------

def test_held_block_is_seen_from_its_release_frame():
    entry = TxEntry(channel=6, subband=12, rate_step=rate_step(25000))
    free = run([entry], 4 * FRAME)
    release = issue_pfb_frame(2, subband_slot(12)) - 4
    held = run([entry], 4 * FRAME, release={(6, 0): release})
    jobs = jobs_of(held, 6)
    assert jobs[1].present[0] is False and jobs_of(free, 6)[1].present[0] is True
    assert jobs[1].events == [] and jobs[2].events == [EVENT_BURST_START]


def test_record_in_flight_that_the_job_passes_is_dropped_for_the_window():
    # The job of frame 3 has base 3 and advance 2. Block 4 arrives in its
    # flight, so the job sends silence for it and its end drops it.
    entry = TxEntry(channel=6, subband=12, rate_step=rate_step(25000))
    result = run([entry], 6 * FRAME, during={(6, 4): 3})
    jobs = jobs_of(result, 6)
    assert jobs[3].base == 3 and jobs[3].advance == 2
    assert jobs[3].present == (True, False, True, True)
    assert jobs[3].underruns == 16 and jobs[3].late_drops == 1
    assert sum(job.late_drops for job in jobs) == 1
    drops = [e for e in result.events if e[1] == "record_drop"]
    assert drops == [(jobs[3].pfb_frame, "record_drop", 6 | 2 << 12, 3)]


def test_record_in_flight_ahead_of_the_advance_is_kept_for_the_next_job():
    entry = TxEntry(channel=6, subband=12, rate_step=rate_step(25000))
    free = run([entry], 6 * FRAME)
    result = run([entry], 6 * FRAME, during={(6, 6): 3})
    jobs = jobs_of(result, 6)
    assert jobs[3].base == 3 and jobs[3].present[3] is False
    assert jobs[4].base == 5 and jobs[4].present[1] is True
    assert jobs[3].level == 6 and jobs[3].underruns == 0
    assert all(job.late_drops == 0 for job in jobs)
    assert not any(e[1] == "record_drop" for e in result.events)
    assert [job.advance for job in jobs] == [job.advance for job in jobs_of(free, 6)]


def test_level_counts_the_blocks_present_after_the_job():
    entry = TxEntry(channel=6, subband=12, rate_step=rate_step(25000))
    result = run([entry], 4 * FRAME, late={(6, 9): None})
    jobs = jobs_of(result, 6)
    assert [job.generation for job in jobs] == [1, 1, 1, 1]
    assert [job.level for job in jobs] == [0, 7, 6, 5]


def test_stalled_host_fills_the_request_fifo_and_the_rest_wait():
    entries = [TxEntry(channel=c, subband=s, bin_offset=64 * k - 256, rate_step=rate_step(6250))
               for s in (8, 136, 72, 200, 40, 168, 104, 232, 24)
               for k, c in enumerate(range(8 * s, 8 * s + 8))]
    stall = (120, 180)
    result = run(entries, 3 * FRAME, stall=stall)
    first = [r for r in result.requests if r.frame == 0]
    assert len(first) == TX.TX_REQUEST_FIFO
    late = {r.channel for r in result.requests if r.frame == 1 and r.sequence < 8}
    assert len(late) == 1 + (len(entries) * 8 - TX.TX_REQUEST_FIFO - 1) // 8
    starts = {job.channel: job.frame for job in result.jobs if EVENT_BURST_START in job.events}
    assert all(starts[c] == 2 for c in late)
    assert all(starts[e.channel] == 1 for e in entries if e.channel not in late)
