#!/usr/bin/env python3
# =============================================================================
# vectors.py : plans, symbol seeds and expected output of the transmitter tests
# =============================================================================

import argparse
import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from gdc_model import tx_admission, tx_filters, tx_params, tx_spectrum, tx_top  # noqa: E402
from gdc_model.tx_modulator import Block  # noqa: E402
from gdc_model.tx_params import (MOD_8PSK, MOD_BPSK, MOD_DQPSK, MOD_PI4QPSK,  # noqa: E402
                                 MOD_QPSK, UNITY_GAIN, UNITY_SCALE, TxEntry, rate_step)

MASK32 = 0xFFFF_FFFF

PFB_FRAME_CLOCKS = 960
FRAME_CLOCKS     = 512 * PFB_FRAME_CLOCKS
HOST_DELAY       = FRAME_CLOCKS // 10

# Extra PFB frames written after the checked ones, for the bank's run-ahead.
# The model runs the issue lead further, so that it holds the requests of
# every job that issues before the end.
RUN_AHEAD = 5

# No job may issue in this many PFB frames either side of the end of a phase
QUIET_BEFORE = 2
QUIET_AFTER  = 8

# A STATUS and event read in mid-run sees no job within this many PFB frames,
# which covers the bank's run-ahead and a job's latency
PROBE_GUARD = 10

# The bank runs 3 to 5 PFB frames ahead of the consumer once its FIFO has
# filled. Host actions are placed by consumer PFB frame and take effect for
# the model from a bank PFB frame with no job of the channel near either.
BANK_AHEAD    = 4
RELEASE_AFTER = 8
RELEASE_GUARD = (-2, 10)

# A commit's build, which holds the load check, at most 8,512 clocks
COMMIT_PFB_FRAMES = 8.9
COMMIT_MARGIN     = 2

# The host answers requests within 52 PFB frames, and a stalled host takes
# its waiting requests within one PFB frame of ready rising
STALL_ANSWER = 62

# Bank pace in clocks per PFB frame with the nominal consumer and with the
# fast one, which pulls every 6 and 7 clocks in turn
NOMINAL_PACE = 960
FAST_PACE    = 832

# Time from an issue slot's tick to a block's last completed sample. The
# load check's constants bound it from above, and the latencies of the unit
# chapters (18 clocks to the first job, the issue pacing of 128 clocks, 522
# clocks to the complete spectrum and 1,055 from the last inverse input) from
# below. A predicted drop must clear its deadline by the margin either way.
SLOW_WORK   = dict(TR=32, TJ=130, TP=576, TI=1024, TO=1088)
QUICK_WORK  = dict(TR=18, TJ=128, TP=522, TI=1024, TO=1055)
READ_RESERVE = 32
LATE_MARGIN  = 400

# A commit that a reset cancels is written this many PFB frames before it,
# well inside the shortest build of 8,448 clocks
CANCEL_PFB_FRAMES = 1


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

def build_params(name=None):
    """Transmitter constants of the build that tb.f compiles."""
    if name is None:
        text = (ROOT / "dv" / "tx_top" / "tb.f").read_text()
        name = "reduced" if "GDC_REDUCED" in text or "gdc_tx_reduced.f" in text else "full"
    if name == "reduced":
        return tx_params.make(SUBBANDS=32, CHANNELS=256)
    return tx_params.TX


def rev(subband, p):
    return tx_spectrum.subband_slot(subband, p)


def subband_of_slot(slot, p):
    return next(s for s in range(p.SUBBANDS) if rev(s, p) == slot)


def test_profiles(p):
    """Eight different profiles, so that a channel that reads the wrong one
    shows. Profile 0 is flat at unity, 1 to 6 taper towards the band edges
    over different widths, and 7 is flat with every fourth bin negated."""
    unity = 1 << p.TX_PLACE_SHIFT
    offset = np.arange(p.TX_PROFILE_BINS) - p.TX_PROFILE_BINS // 2
    shapes = [np.ones(p.TX_PROFILE_BINS)]
    for width in (60, 52, 44, 36, 28, 20):
        edge = np.clip((np.abs(offset) - width) / (64 - width), 0.0, 1.0)
        shapes.append(np.cos(0.5 * np.pi * edge) ** 2)
    shapes.append(np.where(offset % 4 == 0, -1.0, 1.0))
    return np.array([np.floor(unity * shape + 0.5) for shape in shapes], dtype=np.int64)


# -----------------------------------------------------------------------------
# Test definitions
# -----------------------------------------------------------------------------

@dataclass
class Commit:
    pfb: int                  # consumer PFB frame of the COMMIT write
    writes: list              # channel entries written before it


@dataclass
class Phase:
    entries: list
    seed: int
    blocks_after_start: int = 2
    reset_sample: int = -1
    commits: list = field(default_factory=list)
    hold: dict = field(default_factory=dict)       # (channel, sequence): release PFB frame or None
    hold_jobs: list = field(default_factory=list)  # (channel, frame, release PFB frame)
    eob: set = field(default_factory=set)
    stall: int = -1                                # m_req_tready low until this PFB frame
    end: int = -1                                  # last checked PFB frame, at the least
    clip: bool = False
    underflow: bool = False
    probe: bool = True
    fast: tuple = ()                               # consumer PFB frames of the fast pace
    duplicates: dict = field(default_factory=dict) # (channel, sequence): PFB frame of a second copy
    late: list = field(default_factory=list)       # (channel, issue frame, offset from its base)
    stale: list = field(default_factory=list)      # (channel, restart frame, offset, PFB frame)
    hold_window: list = field(default_factory=list)  # (channel, restart frame, offset, release)


@dataclass
class Test:
    name: str
    phases: list = field(default_factory=list)
    consumer: int = 0
    request_ready: int = 100
    record_gap: int = 25
    host_delay: int = HOST_DELAY
    out_scale: int = UNITY_SCALE


def entry(p, channel, subband, bin_offset, baud, mod, fine_freq=0, profile=0, gain=UNITY_GAIN):
    return TxEntry(channel=channel % p.CHANNELS, mod=mod, subband=subband % p.SUBBANDS,
                   bin_offset=bin_offset, fine_freq=fine_freq & 0xFFFF, profile=profile, gain=gain,
                   rate_step=rate_step(baud, p))


def basic_plan(p):
    return [
        entry(p, 5, 32, 0, 25000, MOD_QPSK),
        entry(p, 6, 32, 100, 25000, MOD_QPSK, fine_freq=0x0040),
        entry(p, 40, 16, -200, 25000, MOD_QPSK, fine_freq=-0x0100),
        entry(p, 201, 160, 36, 25000, MOD_QPSK, gain=0x3000),
    ]


# Every modulation, 6.25 to 25 kbaud, odd sub-bands and bin offsets, and
# windows that wrap past bin 0
def mixed_plan(p):
    return [
        entry(p, 3, 32, 3, 6250, MOD_BPSK, fine_freq=0x0123, profile=4),
        entry(p, 17, 129, -37, 25000, MOD_QPSK, profile=0, gain=0x3000),
        entry(p, 129, 129, 45, 12500, MOD_8PSK, profile=2, fine_freq=0x0200),
        entry(p, 130, 65, -5, 18750, MOD_PI4QPSK, fine_freq=-0x0200, profile=1),
        entry(p, 211, 16, 511, 25000, MOD_DQPSK, profile=7),
        entry(p, 1022, 16, -301, 9600, MOD_QPSK, profile=6, gain=0x5000),
        entry(p, 1500, 1, 0, 25000, MOD_BPSK, profile=1),
        entry(p, 2047, 65, 64, 6250, MOD_8PSK, profile=5, fine_freq=0x07FF),
        entry(p, 700, 1, -512, 12500, MOD_DQPSK, profile=3),
    ]


def tests(p):
    basic = basic_plan(p)
    mixed = mixed_plan(p)
    # The reset lands just after the jobs of frame 2 issue, while their records
    # are on the way
    reset_sample = 128 * (1024 + 20)
    return [
        Test("basic", [Phase(basic, seed=0x1001)]),
        Test("mixed", [Phase(mixed, seed=0x2002, blocks_after_start=3)], out_scale=0x1600),
        Test("jitter", [Phase(mixed, seed=0x3003, blocks_after_start=3)], consumer=1,
             request_ready=60, record_gap=50, out_scale=0x0C00),
        Test("reset_mid", [Phase(basic, seed=0x4004, reset_sample=reset_sample),
                           Phase(basic, seed=0x4005, blocks_after_start=2)]),
        Test("registers", []),
        Test("bursts", [bursts_phase(p)], host_delay=HOST_DELAY),
        Test("commits", [commits_phase(p)]),
        Test("clip", [Phase(clip_plan(p), seed=0x6006, clip=True, underflow=True, probe=False)],
             out_scale=0xC000),
        Test("pool_wait", [Phase(pool_wait_plan(p), seed=0x6116, blocks_after_start=1)]),
        Test("overrun", [overrun_phase(p)]),
        Test("reset_commit", [reset_commit_phase(p),
                              Phase(late_slot_plan(p, 20), seed=0x8009, blocks_after_start=1)]),
        Test("reset_full", [reset_full_phase(p),
                            Phase(late_slot_plan(p, 30), seed=0x800B, blocks_after_start=1)]),
        # The same resets with one clock of rst_n low, which the testbench takes
        # from its tests list
        Test("reset_mid_one", [Phase(basic, seed=0x4004, reset_sample=reset_sample),
                               Phase(basic, seed=0x4005, blocks_after_start=2)]),
        Test("reset_commit_one", [reset_commit_phase(p),
                                  Phase(late_slot_plan(p, 20), seed=0x8009, blocks_after_start=1)]),
        Test("reset_full_one", [reset_full_phase(p),
                                Phase(late_slot_plan(p, 30), seed=0x800B, blocks_after_start=1)]),
        Test("late_record", [late_record_phase(p)]),
        Test("late_restart", [late_restart_phase(p)]),
        Test("backlog", [backlog_phase(p)], host_delay=HOST_DELAY // 4),
        Test("burst_end", [burst_end_phase(p)], host_delay=HOST_DELAY // 4),
        random_test(p, "random", 0xA11CE),
    ]


# -----------------------------------------------------------------------------
# Scenario phases
# -----------------------------------------------------------------------------

# Burst end with silence and a new burst, a withheld block, a host that
# stalls on one channel for two frames, and a request FIFO that fills while
# m_req_tready is low from RUN
def bursts_phase(p):
    items = [
        entry(p, 5, 40, 0, 25000, MOD_QPSK),
        entry(p, 40, 104, -200, 25000, MOD_QPSK, fine_freq=-0x0100),
        entry(p, 201, 24, 36, 25000, MOD_8PSK, gain=0x3000),
    ]
    filler = sorted((s for s in range(p.SUBBANDS) if 26 <= rev(s, p) <= 34), key=lambda s: rev(s, p))
    for number, subband in enumerate(filler):
        for k in range(8):
            items.append(entry(p, 1200 + 8 * number + k, subband, 112 * k - 392, 6250, MOD_BPSK,
                               profile=k % 8, gain=0x1800))
    return Phase(items, seed=0x5005, eob={(5, 1)}, hold={(5, 2): 1800, (201, 4): 2000,
                                                         (201, 5): 2000, (40, 4): None},
                 stall=110, end=4 * 512 + 250)


def commits_phase(p):
    moved_late = entry(p, 300, 95, 40, 25000, MOD_QPSK)
    moved_early = entry(p, 301, 128, -60, 25000, MOD_PI4QPSK, fine_freq=0x0080)
    alone = entry(p, 201, 96, 36, 25000, MOD_QPSK, gain=0x3000)
    busy = [entry(p, 1000 + k, 255, 60 * k - 330, 12500, MOD_QPSK, gain=0x1800) for k in range(12)]
    items = [
        entry(p, 5, 32, 0, 25000, MOD_QPSK),
        entry(p, 6, 32, 100, 25000, MOD_QPSK, fine_freq=0x0040),
        entry(p, 40, 16, -200, 25000, MOD_QPSK, fine_freq=-0x0100),
        moved_late, moved_early, alone,
    ] + busy

    # Moves both ways across the frame boundary, completing in the last slots
    first = [replace(moved_late, subband=128), replace(moved_early, subband=95)]

    # Overload: 36 channels in each of slots 0 to 8
    overload = [entry(p, 1500 + 36 * u + k, subband_of_slot(u, p), 14 * k - 250, 6250, MOD_BPSK)
                for u in range(9) for k in range(36)]

    # Disable a sub-band's only channel, change a gain, retune a bin offset
    # and fine frequency, change a modulation with records on the way, and
    # move a channel of slot 255 while its job is in flight
    second = [replace(alone, enable=False), replace(items[0], gain=0x2400),
              replace(items[1], fine_freq=0x0200, bin_offset=130), replace(items[2], mod=MOD_DQPSK),
              replace(busy[-1], subband=0, bin_offset=-20)]
    second += [replace(item, enable=False) for item in overload]

    # Re-enable the sub-band's channel
    third = [alone]
    return Phase(items, seed=0x5115, commits=[Commit(483, first), Commit(1040, overload),
                                              Commit(1100, second), Commit(1560, third)],
                 hold_jobs=[(40, 2, 1580)], end=4 * 512 + 20, probe=False)


# 51 channels in slot 0 and one in each of slots 1 to 4, whose walks wait for
# a spectrum while slot 0's block holds one
def pool_wait_plan(p):
    items = [entry(p, 100 + k, subband_of_slot(0, p), 20 * k - 500, 6250, MOD_BPSK, profile=k % 8,
                   gain=0x0C00) for k in range(51)]
    items += [entry(p, 10 + u, subband_of_slot(u, p), 16 * u, 25000, MOD_QPSK) for u in range(1, 5)]
    return items


def clip_plan(p):
    return [replace(item, gain=0xFFFF) for item in basic_plan(p)]


# 36 channels in each of slots 0 to 7, the densest run that the load check
# admits. The consumer pulls at 6.5 clocks per sample around the jobs of
# frame 3, so the bank runs at 832 clocks per PFB frame and slot 7's block
# completes after its first read. Channel 337 gets a second copy of block 3
# in frame 2, while the first one is still queued.
def overrun_phase(p):
    items = [entry(p, 300 + 36 * u + k, subband_of_slot(u, p), 28 * k - 490, 6250, MOD_BPSK,
                   profile=k % 8, gain=0x0C00) for u in range(8) for k in range(36)]
    last = subband_of_slot(7, p)
    return Phase(items, seed=0x7007, blocks_after_start=1, fast=(1490, 1560),
                 duplicates={(337, 3): 1300}, end=tx_top.first_read(last, 4, p) + 40)


# Four channels whose slots are at or after the lead, so that their bursts
# start in frame 1
def late_slot_plan(p, first_channel):
    slots = (20, 22, 24, 27)
    mods = (MOD_QPSK, MOD_8PSK, MOD_PI4QPSK, MOD_DQPSK)
    return [entry(p, first_channel + k, subband_of_slot(slot, p), 90 * k - 150, 25000, mod,
                  fine_freq=0x0040 * k, profile=k) for k, (slot, mod) in enumerate(zip(slots, mods))]


# Records held until the fetch of a job that reads their block, so that they
# arrive in the job's flight. The slots lie at or after the lead, so the
# bursts start in frame 1 with a move of the base by 1 at 25 kbaud, and later
# jobs move it by 2. The blocks that the job's end passes are dropped and
# counted, and the others are sent by the next job. The 6.25 kbaud channel
# moves by 0 in frame 1 and keeps its block.
def late_record_phase(p):
    items = late_slot_plan(p, 20) + [entry(p, 90, subband_of_slot(30, p), 60, 6250, MOD_8PSK,
                                           profile=2)]
    late = [(20, 1, 2), (20, 2, 0), (21, 1, 3), (21, 2, 1), (22, 2, 0), (22, 2, 3),
            (23, 2, 1), (90, 1, 1)]
    return Phase(items, seed=0x9009, blocks_after_start=1, late=late)


# Channel 20 changes its modulation and channel 22 its rate step in a commit
# that applies from frame 3, while the records answering their jobs of
# frames 1 and 2 are held until after the restart jobs. Four records of
# channel 20's old generation whose sequence numbers lie in the new window
# come before the new generation's first block. Channel 21's host answers
# blocks 0 to 3 and then nothing until after its job of frame 5, so its
# burst runs dry, and then sends what it owes in the order asked, the oldest
# blocks behind the window.
def late_restart_phase(p):
    items = late_slot_plan(p, 20)
    change = [replace(items[0], mod=MOD_8PSK), replace(items[2], rate_step=rate_step(18750, p))]
    hold_jobs = [(20, 1, 1570), (20, 2, 1570), (22, 1, 1575), (22, 2, 1575)]
    hold_jobs += [(21, frame, 2760) for frame in range(1, 6)]
    stalled = {(21, sequence): 2760 for sequence in range(4, 8)}
    stale = [(20, 3, offset, 1560) for offset in range(4)]
    return Phase(items, seed=0x900E, commits=[Commit(1100, change)], hold=stalled,
                 hold_jobs=hold_jobs, stale=stale, hold_window=[(20, 3, 0, 1620)],
                 end=6 * p.TX_FRAME_PFB_FRAMES + 140)


# A commit under traffic that a reset cancels while it builds
def reset_commit_phase(p):
    items = late_slot_plan(p, 20)
    change = [replace(items[0], enable=False), replace(items[1], gain=0x2000),
              entry(p, 90, subband_of_slot(40, p), 0, 25000, MOD_QPSK)]
    pfb = 600
    return Phase(items, seed=0x8008, commits=[Commit(pfb, change)],
                 reset_sample=(pfb + CANCEL_PFB_FRAMES) * p.TX_PFB_FRAME)


# The 75 channels of bursts with m_req_tready low from RUN, reset once the
# request FIFO holds 512 requests and 88 more wait for their channels' jobs
def reset_full_phase(p):
    items = bursts_phase(p).entries
    return Phase(items, seed=0x800A, stall=1 << 20, reset_sample=80 * p.TX_PFB_FRAME)


# 72 channels in slots 16 to 24, whose restart jobs in frame 0 post 576
# requests while m_req_tready is low. The FIFO takes 512 of them, and the last
# 8 channels post theirs at their jobs of frame 1.
def backlog_phase(p):
    items = [entry(p, 600 + 8 * number + k, subband_of_slot(p.TX_LEAD + number, p), 120 * k - 420,
                   25000, (MOD_QPSK, MOD_BPSK, MOD_8PSK)[k % 3], profile=k, gain=0x1400)
             for number in range(9) for k in range(8)]
    return Phase(items, seed=0x900C, blocks_after_start=0, stall=30)


# Channel 5 sends one block, so its burst starts and ends in its job of
# frame 1, while the bursts of channels 6 and 40 run on. The run ends before
# channel 5's next burst starts, and the events fit the queue.
def burst_end_phase(p):
    items = [
        entry(p, 5, subband_of_slot(p.TX_LEAD, p), 20, 25000, MOD_QPSK),
        entry(p, 6, subband_of_slot(p.TX_LEAD + 1, p), -90, 25000, MOD_DQPSK, fine_freq=0x0040),
        entry(p, 40, subband_of_slot(p.TX_LEAD + 2, p), 150, 12500, MOD_8PSK, profile=2),
    ]
    return Phase(items, seed=0x900D, blocks_after_start=0, eob={(5, 0)})


# -----------------------------------------------------------------------------
# Random test
# -----------------------------------------------------------------------------

# Records in flight when a change applies must reach the symbol input before
# the channel's next job. The host's answer, the bank's lead and the release
# delay of the model take this many PFB frames beyond the host delay.
RANDOM_GUARD = 24

# Longest host delay in PFB frames. The testbench waits 60,000 clocks after
# the last sample for the records of the last jobs.
RANDOM_HOST_FRAMES = 56

# Activation frames and changes of the random commits. Each also enables a
# new channel.
RANDOM_COMMIT_FRAMES = (1, 2, 3)
RANDOM_COMMIT_KINDS  = (("move", "mod", "gain"), ("disable", "tune", "profile"),
                        ("enable", "rate", "move"))


def random_test(p, name, seed):
    """A plan, three commits, burst ends, held, withheld and repeated records,
    a host delay and a jittered consumer, all drawn from one seed."""
    rng = np.random.default_rng(seed)
    host_frames = int(rng.integers(HOST_DELAY // PFB_FRAME_CLOCKS // 4, RANDOM_HOST_FRAMES + 1))
    reach = (p.TX_FRAME_PFB_FRAMES - host_frames - RANDOM_GUARD) // p.TX_SLOT_PFB_FRAMES

    def draw_entry(channel, subband=None, slowest=6250):
        subband = int(rng.integers(p.SUBBANDS)) if subband is None else subband
        return entry(p, channel, subband, int(rng.integers(-512, 512)), int(rng.integers(slowest, 25001)),
                     int(rng.integers(5)), fine_freq=int(rng.integers(-0x0800, 0x0800)),
                     profile=int(rng.integers(8)), gain=int(rng.integers(0x0800, 0x3000)))

    # Plan, with one sub-band shared by two channels
    numbers = [int(n) for n in rng.choice(p.CHANNELS, size=12, replace=False)]
    plan = {n: draw_entry(n, slowest=18750 if n in numbers[1:4] else 6250) for n in numbers[:7]}
    plan[numbers[7]] = draw_entry(numbers[7], plan[numbers[0]].subband)
    spare = numbers[8:]
    initial = list(plan.values())

    # A held, a withheld and a repeated record, on channels of 18.75 kbaud or
    # more that no commit touches. They are among the blocks that the restart
    # job requests and are read within the run.
    quiet = numbers[1:4]
    hold, duplicates, eob = {}, {}, set()
    slot = rev(plan[quiet[0]].subband, p)
    frame = first_frame(plan[quiet[0]].subband, p) + int(rng.integers(1, 3))
    hold[(quiet[0], int(rng.integers(1, 4)))] = \
        tx_top.issue_pfb_frame(frame, slot, p) + int(rng.integers(20, 480))
    hold[(quiet[1], int(rng.integers(1, 4)))] = None
    slot = rev(plan[quiet[2]].subband, p)
    duplicates[(quiet[2], int(rng.integers(2, 8)))] = \
        tx_top.issue_pfb_frame(2, slot, p) + int(rng.integers(80, 480))
    for channel in (numbers[4], numbers[7]):
        eob.add((channel, int(rng.integers(2, 7))))

    # Commits of every kind of change, each to a channel drawn from those it
    # suits. A restart or disable is drawn only for a channel whose slot lets
    # its records arrive before the boundary, and a move only by as many slots
    # earlier as the host delay allows.
    movable = [numbers[0], numbers[4], numbers[5], numbers[6], numbers[7]]
    commits = []
    for frame, kinds in zip(RANDOM_COMMIT_FRAMES, RANDOM_COMMIT_KINDS):
        boundary = tx_top.issue_pfb_frame(frame, 0, p)
        earlier = tx_top.issue_pfb_frame(frame - 1, 0, p)
        pfb = int(rng.integers(max(earlier + 20, 60), boundary - 24))
        writes = []
        for kind in kinds:
            def suits(item):
                if item.channel in (w.channel for w in writes):
                    return False
                if kind == "enable":
                    return not item.enable
                if kind in ("mod", "rate", "disable"):
                    return item.enable and rev(item.subband, p) <= reach
                return item.enable
            choices = [plan[n] for n in movable if suits(plan[n])]
            if not choices:
                continue
            item = choices[int(rng.integers(len(choices)))]
            slot = rev(item.subband, p)
            if kind == "gain":
                item = replace(item, gain=int(rng.integers(0x0800, 0x3000)))
            elif kind == "tune":
                item = replace(item, bin_offset=int(rng.integers(-512, 512)),
                               fine_freq=int(rng.integers(0, 0x10000)))
            elif kind == "profile":
                item = replace(item, profile=(item.profile + 1 + int(rng.integers(7))) % 8)
            elif kind == "mod":
                item = replace(item, mod=(item.mod + 1 + int(rng.integers(4))) % 5)
            elif kind == "rate":
                item = replace(item, rate_step=rate_step(int(rng.integers(6250, 25001)), p))
            elif kind == "disable":
                item = replace(item, enable=False)
            elif kind == "enable":
                item = replace(item, enable=True)
            else:
                targets = [s for s in range(p.SUBBANDS) if slot - rev(s, p) <= reach and s != item.subband]
                item = replace(item, subband=int(targets[int(rng.integers(len(targets)))]))
            plan[item.channel] = item
            writes.append(item)
        added = draw_entry(spare.pop())
        plan[added.channel] = added
        writes.append(added)
        commits.append(Commit(pfb, writes))

    phase = Phase(initial, seed=seed & 0xFFFF, commits=commits, hold=hold, eob=eob,
                  duplicates=duplicates, probe=False, end=4 * p.TX_FRAME_PFB_FRAMES - 64)
    return Test(name, [phase], consumer=1, request_ready=int(rng.integers(40, 101)),
                record_gap=int(rng.integers(10, 60)), host_delay=host_frames * PFB_FRAME_CLOCKS,
                out_scale=int(rng.integers(0x0C00, 0x1400)))


# -----------------------------------------------------------------------------
# Transmitter run against the model
# -----------------------------------------------------------------------------

# Blocks that the host holds for each channel, far more than a run requests
HOST_BLOCKS = 64

EVENT_CODES = {"burst_start": 1, "commit_applied": 2, "commit_rejected": 3, "underrun": 4,
               "burst_end": 5, "record_drop": 6, "subband_overrun": 7, "clip": 8}


@dataclass
class Run:
    samples: np.ndarray
    clips: np.ndarray
    requests: list
    events: list
    jobs: list
    underruns: int
    drops: list
    commits: list
    holds: list
    changes: list
    final_plan: dict
    overruns: int = 0
    duplicates: list = field(default_factory=list)
    lates: list = field(default_factory=list)
    late_drops: int = 0
    stale: list = field(default_factory=list)


def first_frame(subband, p):
    """Frame of a sub-band's first block after RUN, whose job restarts its channels."""
    return 0 if rev(subband, p) >= p.TX_LEAD else 1


def issue_frame(subband, n, p):
    return tx_top.issue_pfb_frame(n, rev(subband, p), p)


def checked_frames(phase, issues, p):
    """PFB frames that cover the wanted blocks after every burst start, and end
    where no job issues."""
    last = phase.end
    for item in phase.entries:
        start = first_frame(item.subband, p) + 1
        end = start + phase.blocks_after_start
        last = max(last, tx_top.first_read(item.subband, end, p))
    frames = last
    while any(frames - QUIET_BEFORE <= issue <= frames + QUIET_AFTER for issue in issues):
        frames += 1
    return frames


def probe_frame(busy, frames, p):
    """A PFB frame in frame 2 at which no job or host action is near, or -1."""
    for frame in range(2 * p.TX_FRAME_PFB_FRAMES + 64, frames - 4 * PROBE_GUARD):
        if not any(frame - PROBE_GUARD <= issue <= frame + PROBE_GUARD for issue in busy):
            return frame
    return -1


def event_word(kind, number, frame):
    code = EVENT_CODES[kind]
    if kind in ("underrun", "record_drop", "commit_rejected", "clip"):
        return code << 28 | number
    if kind == "commit_applied":
        return code << 28 | (frame & 0xFF)
    if kind == "subband_overrun":
        return code << 28 | (frame & 0xFF) << 8 | number
    return code << 28 | (frame & 0xFF) << 16 | number


def status_words(jobs, drops, p, before, enabled):
    """STATUS of each channel after its last job that issues before a PFB frame.

    Channels not enabled in the plan of that time read 0. The level is the
    model's count of blocks present after the job, and the drop count holds
    the drops between the channel's last restart and the job, because the
    status is stored when a job ends.
    """
    status = {}
    state = {}
    for job in sorted(jobs, key=lambda job: job.pfb_frame):
        if job.pfb_frame >= before:
            continue
        ch = state.setdefault(job.channel, dict(running=False, start=0, underruns=0, restart=0,
                                                late=0))
        if job.restart:
            ch.update(running=False, start=0, underruns=0, restart=job.pfb_frame, late=0)
        ch["late"] += job.late_drops
        for kind in job.events:
            if kind == "burst_start":
                ch.update(running=True, start=job.frame & 0xFF)
            elif kind == "burst_end":
                ch["running"] = False
        ch["underruns"] = min(ch["underruns"] + job.underruns, 0xFFFF)
        dropped = ch["late"] + sum(1 for pfb, channel, _ in drops
                                   if channel == job.channel and ch["restart"] < pfb < job.pfb_frame)
        word0 = int(ch["running"]) | job.level << 8 | ch["underruns"] << 16
        word1 = min(dropped, 0xFFFF) | ch["start"] << 16 | job.generation << 24
        status[job.channel] = (word0, word1)
    return {channel: words if channel in enabled else (0, 0) for channel, words in status.items()}


def plan_commits(phase, p):
    """Outcome, event and issue frame of each commit, from the model's load check."""
    shadow = {item.channel: item for item in phase.entries}
    active = list(shadow.values())
    _, carried = tx_admission.check(active)
    commits, changes, events = [], [], []
    for commit in phase.commits:
        for item in commit.writes:
            shadow[item.channel] = item
        plan = list(shadow.values())
        outcome, state = tx_admission.check(plan, active, carried, running=True)
        done = commit.pfb + BANK_AHEAD + COMMIT_PFB_FRAMES
        if outcome.applied:
            frame = 1
            while tx_top.issue_pfb_frame(frame, 0, p) < done:
                frame += 1
            boundary = tx_top.issue_pfb_frame(frame - 1, 0, p)
            assert done - boundary >= COMMIT_MARGIN and \
                tx_top.issue_pfb_frame(frame, 0, p) - done >= COMMIT_MARGIN, \
                f"commit at PFB frame {commit.pfb} ends too near an issue slot 0"
            changes.append((frame, [item for item in plan if item.enable]))
            active, carried = plan, state
            word = event_word("commit_applied", 0, frame)
            events.append((tx_top.issue_pfb_frame(frame, 0, p), word))
            result, status = 2, 0
        else:
            word = event_word("commit_rejected", outcome.reason | outcome.channel << 4, 0)
            events.append((int(done), word))
            result, status = 4, outcome.reason | outcome.channel << 16
        commits.append((commit.pfb, result, status, word, commit.writes))
    return commits, changes, events, {item.channel: item for item in active if item.enable}


def held_records(phase, result, p):
    """(channel, generation, sequence, release PFB frame) of every held record."""
    holds = dict(phase.hold)
    for channel, frame, release in phase.hold_jobs:
        for request in result.requests:
            if request.channel == channel and request.frame == frame:
                holds[(channel, request.sequence)] = release
    for channel, frame, offset, release in phase.hold_window:
        job = restart_job(result.jobs, channel, frame)
        holds[(channel, (job.base + offset) % (1 << p.TX_SEQUENCE_W))] = release
    generation = {(r.channel, r.sequence): r.generation for r in result.requests}
    return [(channel, generation.get((channel, sequence), -1), sequence, release)
            for (channel, sequence), release in sorted(holds.items())]


def restart_job(jobs, channel, frame):
    job = next(j for j in jobs if j.channel == channel and j.frame == frame)
    assert job.restart, f"the job of channel {channel} in frame {frame} does not restart"
    return job


def stale_records(phase, jobs, p):
    """(channel, generation, sequence, PFB frame) of every record of the
    generation before a restart with a sequence number in the new window."""
    records = []
    for channel, frame, offset, pfb in phase.stale:
        job = restart_job(jobs, channel, frame)
        generation = (job.generation - 1) % (1 << p.TX_GENERATION_W)
        records.append((channel, generation, (job.base + offset) % (1 << p.TX_SEQUENCE_W), pfb))
    return records


def late_records(phase, result, p):
    """(channel, sequence, issue frame) of every record sent in a job's flight."""
    lates = []
    for channel, frame, offset in phase.late:
        jobs = [j for j in result.jobs if j.channel == channel and j.frame == frame]
        if jobs:
            lates.append((channel, (jobs[0].base + offset) % (1 << p.TX_SEQUENCE_W), frame))
    return lates


def drop_reason(channel, generation, sequence, pfb, jobs, p):
    """Reason a record taken at a bank PFB frame is dropped, or -1 when it is written."""
    before = [job for job in jobs if job.channel == channel and job.pfb_frame < pfb]
    if not before:
        return 0
    last = before[-1]
    base = (last.base + last.advance) % (1 << p.TX_SEQUENCE_W)
    if generation != last.generation:
        return 1
    if (sequence - base) % (1 << p.TX_SEQUENCE_W) >= p.TX_WINDOW_BLOCKS:
        return 2
    return -1


def completion_times(counts, work, pace, p):
    """Clocks from each slot's tick to its block's last completed sample, for
    the slots of one issue frame from an idle engine, with the walk waiting
    for a spectrum as the load check has it."""
    engine = inverse = 0
    releases = [0] * tx_admission.LOAD.P
    done = {}
    for slot in sorted(counts):
        t = slot * p.TX_SLOT_PFB_FRAMES * pace
        walk = max(t + work["TR"], engine, releases[0])
        engine = walk + counts[slot] * work["TJ"]
        inverse = max(engine + work["TP"], inverse) + work["TI"]
        releases = releases[1:] + [inverse]
        done[slot] = inverse + work["TO"] - t
    return done


def late_blocks(phase, frames, p):
    """(sub-band, frame) of every block that the bank's pace makes late.

    Only plans whose slots all lie below the lead are predicted, so that each
    issue frame's jobs run in the last bank slots of the frame before, from
    an engine left idle by the frame before that.
    """
    counts = {}
    for item in phase.entries:
        counts[rev(item.subband, p)] = counts.get(rev(item.subband, p), 0) + 1
    if not phase.fast:
        return set()
    assert not phase.commits and max(counts) < p.TX_LEAD, "no prediction for this plan"
    first, last = phase.fast
    deadline = p.TX_LEAD * p.TX_SLOT_PFB_FRAMES
    dropped = set()
    for frame in range(1, frames // p.TX_FRAME_PFB_FRAMES + 2):
        start = tx_top.issue_pfb_frame(frame, 0, p) - BANK_AHEAD
        end = tx_top.issue_pfb_frame(frame, max(counts), p) + deadline - BANK_AHEAD
        if first + RELEASE_AFTER <= start and last >= end + RELEASE_AFTER:
            pace = FAST_PACE
        elif last + RELEASE_AFTER < start or first > end + RELEASE_AFTER:
            pace = NOMINAL_PACE
        else:
            raise SystemExit(f"fast consumer from {first} to {last} covers part of frame {frame}")
        slow = completion_times(counts, SLOW_WORK, pace, p)
        quick = completion_times(counts, QUICK_WORK, pace, p)
        for slot in counts:
            limit = deadline * pace
            if quick[slot] >= limit + LATE_MARGIN:
                dropped.add((subband_of_slot(slot, p), frame))
            elif slow[slot] > limit - READ_RESERVE - LATE_MARGIN:
                raise SystemExit(f"slot {slot} of frame {frame} completes {quick[slot]} to "
                                 f"{slow[slot]} clocks after its tick, too near {limit}")
    return dropped


class JobsOnly(tx_top.Transmitter):
    """The model without the bank, whose output reads as silence. The passes
    that need only the jobs and requests run it, because the bank takes most
    of a run's time."""

    def output(self, blocks, pfb_frames):
        length = pfb_frames * self.p.TX_PFB_FRAME
        return (np.zeros(length, dtype=np.int64), np.zeros(length, dtype=np.int64),
                np.zeros(length, dtype=bool))


def transmit(phase, pulse, profiles, prototype, scale, frames, p, bank=True):
    """Output samples, requests, events and jobs of a run from CTRL.RUN.

    The host answers every request before the channel's next job, which a
    delay of a tenth of a frame always meets, except for the records that the
    phase holds and a host that stalls. Without the bank the samples are zero.
    """
    blocks = {}
    channels = {item.channel for item in phase.entries}
    for commit in phase.commits:
        channels |= {item.channel for item in commit.writes}
    for channel in channels:
        blocks[channel] = {q: Block.from_word(block_symbols(phase.seed, channel, q),
                                              (channel, q) in phase.eob) for q in range(HOST_BLOCKS)}
    if phase.reset_sample >= 0:
        # The reset cancels every commit of the phase before it applies
        reset_pfb = phase.reset_sample // p.TX_PFB_FRAME
        assert all(reset_pfb - CANCEL_PFB_FRAMES <= c.pfb < reset_pfb for c in phase.commits)
        commits = [(c.pfb, 1, 0, 0, c.writes) for c in phase.commits]
        changes, commit_events = [], []
        final_plan = {item.channel: item for item in phase.entries if item.enable}
    else:
        commits, changes, commit_events, final_plan = plan_commits(phase, p)
    dropped = late_blocks(phase, frames, p)
    stall = None
    if phase.stall >= 0:
        stall = (phase.stall + BANK_AHEAD, phase.stall + STALL_ANSWER)

    def run(release, late, model, during=None):
        epochs = [tx_top.Epoch(0, list(phase.entries))]
        epochs += [tx_top.Epoch(frame, list(entries)) for frame, entries in changes]
        host = tx_top.Host(blocks, 1, late, release, stall, during)
        return model(epochs, profiles, pulse, prototype, host, scale, dropped, p).run(
            frames + RUN_AHEAD + 2 * p.TX_LEAD)

    # Held records are seen from a bank PFB frame with no job of the channel
    # near, and late ones from the job after the one in whose flight they come
    result = run({}, {}, JobsOnly)
    holds = held_records(phase, result, p)
    release = {(c, q): r + RELEASE_AFTER for c, _, q, r in holds if r is not None}
    late = {(c, q): None for c, _, q, r in holds if r is None}
    lates = late_records(phase, result, p)
    result = run(release, late, tx_top.Transmitter if bank else JobsOnly,
                 {(c, q): frame for c, q, frame in lates})
    for channel, sequence, frame in lates:
        job = next(j for j in result.jobs if j.channel == channel and j.frame == frame)
        offset = (sequence - job.base) % (1 << p.TX_SEQUENCE_W)
        assert offset < p.TX_FETCH_BLOCKS and not job.present[offset] and not job.restart, \
            f"late block {sequence} of channel {channel} moved out of the job of frame {frame}"
        assert any(r.channel == channel and r.sequence == sequence and r.frame < frame
                   for r in result.requests), f"late block {sequence} of channel {channel} not requested"
    late_drops = sum(job.late_drops for job in result.jobs if job.pfb_frame < frames)
    for channel, _, _, pfb in holds:
        if pfb is not None:
            near = [job.pfb_frame for job in result.jobs if job.channel == channel and
                    pfb + RELEASE_GUARD[0] <= job.pfb_frame <= pfb + RELEASE_GUARD[1]]
            assert not near, f"a job of channel {channel} issues near the release at {pfb}"
    if stall is not None:
        near = [job.pfb_frame for job in result.jobs
                if phase.stall - 2 <= job.pfb_frame <= stall[1] + 4]
        assert not near, f"jobs issue while the stalled requests are answered: {near[:4]}"

    samples = (result.im & 0xFFFF) << 16 | (result.re & 0xFFFF)
    requests = [(r.pfb_frame, r.channel, r.generation, r.sequence) for r in result.requests]
    assert all(r.sequence < HOST_BLOCKS for r in result.requests)
    events = [(pfb, event_word(kind, number, frame)) for pfb, kind, number, frame in result.events]
    events += commit_events

    # Drops of held records, from the window state of the last job before them
    drops = []
    for channel, generation, sequence, pfb in holds:
        if pfb is None:
            continue
        reason = drop_reason(channel, generation, sequence, pfb + BANK_AHEAD, result.jobs, p)
        if reason >= 0:
            drops.append((pfb + BANK_AHEAD, channel, reason))
            events.append((pfb + BANK_AHEAD, event_word("record_drop", channel | reason << 12, 0)))

    # Old-generation records in the new window, dropped for the generation
    stale = stale_records(phase, result.jobs, p)
    for channel, generation, sequence, pfb in stale:
        near = [job.pfb_frame for job in result.jobs if job.channel == channel and
                pfb + RELEASE_GUARD[0] <= job.pfb_frame <= pfb + RELEASE_GUARD[1]]
        assert not near, f"a job of channel {channel} issues near the stale record at {pfb}"
        reason = drop_reason(channel, generation, sequence, pfb + BANK_AHEAD, result.jobs, p)
        assert reason == 1, f"stale record {sequence} of channel {channel} dropped with reason {reason}"
        drops.append((pfb + BANK_AHEAD, channel, reason))
        events.append((pfb + BANK_AHEAD, event_word("record_drop", channel | reason << 12, 0)))

    # Second copies of queued blocks, dropped as duplicates
    duplicates = []
    for (channel, sequence), pfb in sorted(phase.duplicates.items()):
        generation = {(r.channel, r.sequence): r.generation for r in result.requests}[(channel, sequence)]
        asked = [r.pfb_frame for r in result.requests if (r.channel, r.sequence) == (channel, sequence)]
        assert asked[0] + STALL_ANSWER < pfb, f"block {sequence} of channel {channel} not yet answered"
        near = [job.pfb_frame for job in result.jobs if job.channel == channel and
                pfb + RELEASE_GUARD[0] <= job.pfb_frame <= pfb + RELEASE_GUARD[1]]
        assert not near, f"a job of channel {channel} issues near the second copy at {pfb}"
        reason = drop_reason(channel, generation, sequence, pfb + BANK_AHEAD, result.jobs, p)
        reason = 3 if reason < 0 else reason
        duplicates.append((channel, sequence, pfb))
        drops.append((pfb + BANK_AHEAD, channel, reason))
        events.append((pfb + BANK_AHEAD, event_word("record_drop", channel | reason << 12, 0)))

    # One clip event, when the flag first rises
    clipped = np.flatnonzero(result.clip[:frames * p.TX_PFB_FRAME])
    if len(clipped):
        events.append((int(clipped[0]) // p.TX_PFB_FRAME, event_word("clip", 0, 0)))

    underruns = sum(job.underruns for job in result.jobs if job.pfb_frame < frames)
    overruns = sum(1 for subband, frame in dropped
                   if tx_top.issue_pfb_frame(frame, rev(subband, p), p) < frames)
    return Run(samples, np.asarray(result.clip, dtype=bool), requests, events, result.jobs,
               underruns, drops, commits, holds, changes, final_plan, overruns, duplicates,
               lates, late_drops, stale)


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def write_list(path, values, form="{}"):
    path.write_text("".join(form.format(int(value)) + "\n" for value in values))


def entry_line(item):
    return (f"{item.channel} {int(item.enable)} {item.mod} {item.subband} {item.bin_offset} "
            f"{signed16(item.fine_freq)} {item.profile} {item.gain} {item.rate_step}\n")


def write_test(test, folder, tables, p):
    pulse, profiles, prototype = tables
    folder.mkdir(parents=True, exist_ok=True)
    config = dict(subbands=p.SUBBANDS, channels=p.CHANNELS, phases=len(test.phases),
                  consumer=test.consumer, request_ready=test.request_ready,
                  record_gap=test.record_gap, host_delay=test.host_delay, out_scale=test.out_scale)
    write_list(folder / "pulse.txt", pulse)
    write_list(folder / "profiles.txt", np.asarray(profiles).reshape(-1))
    write_list(folder / "coef.txt", prototype)

    for number, phase in enumerate(test.phases):
        # A first pass finds the jobs, a second one runs to the quiet end
        draft = transmit(phase, pulse, profiles, prototype, test.out_scale,
                         max(phase.end, 0) + 3 * p.TX_FRAME_PFB_FRAMES, p, bank=False)
        frames = checked_frames(phase, [job.pfb_frame for job in draft.jobs], p)
        run = transmit(phase, pulse, profiles, prototype, test.out_scale, frames, p)
        checked = frames * p.TX_PFB_FRAME
        if phase.reset_sample >= 0:
            checked = min(checked, phase.reset_sample)
        config[f"samples_{number}"] = checked
        config[f"seed_{number}"] = phase.seed
        config[f"reset_sample_{number}"] = phase.reset_sample
        config[f"clips_low_{number}"] = int(np.count_nonzero(run.clips[:frames * p.TX_PFB_FRAME]))
        config[f"clips_high_{number}"] = int(np.count_nonzero(run.clips))
        config[f"stall_{number}"] = phase.stall * p.TX_PFB_FRAME if phase.stall >= 0 else -1
        config[f"drops_{number}"] = len(run.drops) + run.late_drops
        config[f"lates_{number}"] = len(run.lates)
        if len(run.lates) != len(phase.late):
            raise SystemExit(f"{test.name}: phase {number} ends before a job of its late records")
        config[f"commits_{number}"] = len(run.commits)
        config[f"holds_{number}"] = len(run.holds)
        config[f"underflow_{number}"] = int(phase.underflow)
        config[f"overruns_{number}"] = run.overruns
        fast = [pfb * p.TX_PFB_FRAME for pfb in phase.fast] or [-1, -1]
        config[f"fast_first_{number}"], config[f"fast_last_{number}"] = fast
        config[f"requests_waiting_{number}"] = requests_waiting(phase, run, p)
        backlog = stalled_requests(phase, run, p)
        config[f"backlog_{number}"] = len(backlog)

        # The event checks hold no clip event unless the phase clips on purpose
        if np.any(run.clips) and not phase.clip:
            raise SystemExit(f"{test.name}: phase {number} clips, which the event checks do not cover")
        if phase.clip and not np.any(run.clips[:frames * p.TX_PFB_FRAME]):
            raise SystemExit(f"{test.name}: phase {number} does not clip")
        config[f"underruns_{number}"] = run.underruns
        busy = [job.pfb_frame for job in run.jobs]
        busy += [pfb for pfb, _, _, _, _ in run.commits]
        busy += [pfb for _, _, _, pfb in run.holds if pfb is not None]
        busy += [pfb for _, _, pfb in run.duplicates]
        busy += [pfb for _, _, _, pfb in run.stale]
        probe = probe_frame(busy, frames, p) if phase.reset_sample < 0 and phase.probe else -1
        config[f"probe_{number}"] = probe

        with open(folder / f"channels_{number}.txt", "w") as handle:
            for item in phase.entries:
                handle.write(entry_line(item))
        with open(folder / f"samples_{number}.txt", "w") as handle:
            handle.writelines(f"{word:08x} {clip}\n" for word, clip in
                              zip(run.samples[:checked].tolist(),
                                  run.clips[:checked].astype(np.int64).tolist()))

        # Commits: the PFB frame, COMMIT, COMMIT_STATUS and event, then the writes
        with open(folder / f"commits_{number}.txt", "w") as handle:
            for pfb, result, status, word, writes in run.commits:
                handle.write(f"{pfb * p.TX_PFB_FRAME} {result} {status:08x} {word:08x} {len(writes)}\n")
                for item in writes:
                    handle.write(entry_line(item))

        # Held records: channel, sequence and the sample at which they go, -1 never
        with open(folder / f"holds_{number}.txt", "w") as handle:
            for channel, _, sequence, pfb in run.holds:
                handle.write(f"{channel} {sequence} {-1 if pfb is None else pfb * p.TX_PFB_FRAME}\n")
        config[f"stale_{number}"] = len(run.stale)
        with open(folder / f"stale_{number}.txt", "w") as handle:
            for channel, generation, sequence, pfb in run.stale:
                handle.write(f"{channel} {generation} {sequence} {pfb * p.TX_PFB_FRAME}\n")
        with open(folder / f"duplicates_{number}.txt", "w") as handle:
            for channel, sequence, pfb in run.duplicates:
                handle.write(f"{channel} {sequence} {pfb * p.TX_PFB_FRAME}\n")

        # Late records: channel, sequence and the frame of the job they meet
        with open(folder / f"late_{number}.txt", "w") as handle:
            for channel, sequence, frame in run.lates:
                handle.write(f"{channel} {sequence} {frame % (1 << p.FRAME_NUMBER_W)}\n")
        with open(folder / f"backlog_{number}.txt", "w") as handle:
            for _, channel, generation, sequence in backlog:
                handle.write(f"{channel} {generation} {sequence}\n")
        with open(folder / f"eob_{number}.txt", "w") as handle:
            for channel, sequence in sorted(phase.eob):
                handle.write(f"{channel} {sequence}\n")

        # Requests, events and status of jobs that issue before the end of the phase
        with open(folder / f"requests_{number}.txt", "w") as handle:
            for issue, channel, generation, sequence in run.requests:
                if issue < frames:
                    handle.write(f"{channel} {generation} {sequence} {issue}\n")
        with open(folder / f"events_{number}.txt", "w") as handle:
            for issue, word in sorted(run.events):
                if issue < frames:
                    handle.write(f"{word:08x} {issue}\n")
        everyone = {item.channel for item in phase.entries}
        for commit in phase.commits:
            everyone |= {item.channel for item in commit.writes}
        final = set(run.final_plan)
        with open(folder / f"status_{number}.txt", "w") as handle:
            words = status_words(run.jobs, run.drops, p, frames, final)
            for channel in sorted(everyone):
                word0, word1 = words.get(channel, (0, 0))
                handle.write(f"{channel} {word0:08x} {word1:08x}\n")
        with open(folder / f"probe_status_{number}.txt", "w") as handle:
            if probe >= 0:
                words = status_words(run.jobs, run.drops, p, probe,
                                     {item.channel for item in phase.entries if item.enable})
                for channel, (word0, word1) in sorted(words.items()):
                    handle.write(f"{channel} {word0:08x} {word1:08x}\n")

    with open(folder / "config.txt", "w") as handle:
        for key, value in config.items():
            handle.write(f"{key} {value}\n")


def requests_waiting(phase, run, p):
    """Requests that a stalled host leaves in the FIFO when the phase is reset."""
    if phase.reset_sample < 0 or phase.stall < 0:
        return 0
    reset_pfb = phase.reset_sample // p.TX_PFB_FRAME
    posted = [issue for issue, _, _, _ in run.requests if issue < reset_pfb]
    assert all(issue < reset_pfb - 20 for issue in posted), "a job posts requests near the reset"
    return len(posted)


def stalled_requests(phase, run, p):
    """Requests that wait in the FIFO when a stalled host starts taking them,
    in the order of posting, or none for a phase that is reset first."""
    if phase.stall < 0 or phase.reset_sample >= 0:
        return []
    return [request for request in run.requests if request[0] < phase.stall]


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", nargs="*", default=[])
    parser.add_argument("--build", choices=["full", "reduced"], default=None)
    args = parser.parse_args()

    p = build_params(args.build)
    tables = (tx_filters.pulse(p=p), test_profiles(p), tx_filters.prototype(p))
    out = Path(args.out)
    for test in tests(p):
        if args.test and test.name not in args.test:
            continue
        write_test(test, out / test.name, tables, p)
        print(f"{test.name}: written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
