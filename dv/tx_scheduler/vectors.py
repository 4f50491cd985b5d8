#!/usr/bin/env python3
# =============================================================================
# vectors.py : transmit scheduler scripts and expected job sequences
# =============================================================================

import argparse
import random
from dataclasses import dataclass, replace
from pathlib import Path

from gdc_model import admission as receiver
from gdc_model.params import FULL as RECEIVER

# -----------------------------------------------------------------------------
# Full build constants (Transmitter Datapath Arithmetic and Ports and Registers)
# -----------------------------------------------------------------------------

SUBBANDS = 256
CHANNELS = 2048
SLOTS = SUBBANDS
SUBBAND_W = 8
LEAD = 16
FRAME_PFB_FRAMES = 512
SLOT_PFB_FRAMES = FRAME_PFB_FRAMES // SLOTS
FRAME_NUMBER_MASK = 0xFF
POOL = 4

RATE_STEP_MIN = 1 << 16
RATE_STEP_MAX = 1 << 18
MOD_MAX = 4
PROFILES = 8

REJECT_SUBBAND = 1
REJECT_PROFILE = 2
REJECT_MOD = 4
REJECT_LOAD = 5
REJECT_RATE = 6

# Load check constants of the Transmit Scheduler document, section 4.3.3
CONSUMER_PFB_CLOCKS = 958
STEP_CLOCKS = SLOT_PFB_FRAMES * CONSUMER_PFB_CLOCKS
LEAD_FRAMES = LEAD * SLOT_PFB_FRAMES
DEADLINE_CLOCKS = LEAD_FRAMES * CONSUMER_PFB_CLOCKS - 2935 - 32
READY_CLOCKS = 32
JOB_CLOCKS = 130
WALK_CLOCKS = 0
PLACE_CLOCKS = 576
INVERSE_CLOCKS = 1024
OUTPUT_CLOCKS = 1024 + 64
MARGIN_JOBS = 6
LAP_CLOCKS = SLOTS * STEP_CLOCKS

# Build time of the Transmit Scheduler document, section 4.2
BUILD_MIN = 2 * CHANNELS + SUBBANDS + 16 * SLOTS
BUILD_MAX = BUILD_MIN + 64 + BUILD_MIN // 64

# Testbench bank: ticks at least TICK_BASE apart, paced through the FIFO level
# by a consumer whose takes lie within CONSUMER_JITTER clocks of 7.5 each
TICK_BASE = 768
CONSUMER_JITTER = 16

# Slot lengths that bound the build's end in issue slots: the bank is fast for
# about ten slots after RUN rises and follows the consumer after that
SLOT_CLOCKS_FAST = 2 * TICK_BASE
SLOT_CLOCKS_MIN = 1850
SLOT_CLOCKS_MAX = 1970
FAST_SLOTS = LEAD + 24

# Scripts run on until the bank has read every block of the checked frames
END_SLOT = LEAD + 8

# Bound of the receiver's examples and of the random plans
CHANNELS_PER_SUBBAND = 36


def rev(value):
    return int(f"{value:0{SUBBAND_W}b}"[::-1], 2)


# -----------------------------------------------------------------------------
# Channel entries
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class Entry:
    enable: bool = False
    mod: int = 0
    subband: int = 0
    bin_offset: int = 0
    profile: int = 0
    fine_freq: int = 0
    gain: int = 0x4000
    rate_step: int = 1 << 18

    def words(self):
        word0 = (int(self.enable) | (self.mod << 4) | (self.subband << 8)
                 | ((self.bin_offset & 0x3FF) << 16) | (self.profile << 28))
        word1 = (self.fine_freq & 0xFFFF) | (self.gain << 16)
        word2 = self.rate_step
        return word0, word1, word2

    def normal(self):
        return self if self.enable else Entry()


DISABLED = Entry()


def channel_entry(channel, subband, **fields):
    base = dict(enable=True, mod=channel % 5, subband=subband,
                bin_offset=((channel * 37) % 1024) - 512, profile=channel % 8,
                fine_freq=(channel * 97) & 0xFFFF, gain=0x4000 + channel,
                rate_step=RATE_STEP_MIN + (channel * 211) % (RATE_STEP_MAX - RATE_STEP_MIN + 1))
    base.update(fields)
    return Entry(**base)


# -----------------------------------------------------------------------------
# Range and load checks
# -----------------------------------------------------------------------------

def range_check(table):
    for channel in range(CHANNELS):
        entry = table.get(channel, DISABLED)
        if not entry.enable:
            continue
        if entry.subband >= SUBBANDS:
            return REJECT_SUBBAND, channel
        if entry.profile >= PROFILES:
            return REJECT_PROFILE, channel
        if entry.mod > MOD_MAX:
            return REJECT_MOD, channel
        if not RATE_STEP_MIN <= entry.rate_step <= RATE_STEP_MAX:
            return REJECT_RATE, channel
    return None


def restarts(old, new):
    """A commit restarts a channel it enables or whose modulation or rate step it changes."""
    if not new.enable:
        return False
    if not old.enable:
        return True
    return old.mod != new.mod or old.rate_step != new.rate_step


def load_check(counts, start, active_subbands):
    """Queue model of the load check from a carried state, or from idle when start is None.

    Returns the first sub-band that misses its deadline (or None), the state
    carried to the next check and the latest completion after a slot start.
    """
    if start is None:
        release, engine, inverse = [0] * POOL, 0, 0
    else:
        release, engine, inverse = list(start[0]), start[1], start[2]
    lap = None
    latest = 0
    for step in range(2 * SLOTS):
        begin = step * STEP_CLOCKS
        ready = begin + READY_CLOCKS
        subband = rev(step % SLOTS)
        count = counts.get(subband, 0)
        if count:
            walk = max(ready, engine, release[0])
            engine = walk + count * JOB_CLOCKS + WALK_CLOCKS
            inverse = max(engine + PLACE_CLOCKS, inverse) + INVERSE_CLOCKS
            release = release[1:] + [inverse]
            latest = max(latest, inverse + OUTPUT_CLOCKS - begin)
            if inverse + OUTPUT_CLOCKS > begin + DEADLINE_CLOCKS:
                return subband, None, latest
        elif start is not None and step < SLOTS and subband in active_subbands:
            inverse = max(ready, inverse) + INVERSE_CLOCKS
        if step == SLOTS - 1:
            lap = release + [engine, inverse]
    final = release + [engine, inverse]
    carried = [max(0, first - LAP_CLOCKS, second - 2 * LAP_CLOCKS) for first, second in zip(lap, final)]
    return None, (carried[:POOL], carried[POOL], carried[POOL + 1]), latest


class Admission:
    """Load check with the state carried between plans."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.carried = ([0] * POOL, 0, 0)
        self.active_subbands = set()

    def check(self, counts, running, moved):
        start = None
        if running:
            release, engine, inverse = self.carried
            start = (release, engine + (MARGIN_JOBS * JOB_CLOCKS if moved else 0), inverse)
        subband, carried, latest = load_check(counts, start, self.active_subbands if running else set())
        if subband is None:
            self.carried = carried
            self.active_subbands = {b for b, count in counts.items() if count}
        return subband, latest


class ReceiverAdmission:
    """The receiver's load check on the same commits, for the bounded plans."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.carried = (0,) * RECEIVER.SPEC_POOL
        self.valid = True

    def check(self, counts, running, moved):
        if not running:
            start, free = (0,) * RECEIVER.SPEC_POOL, 0
        else:
            margin = moved and self.carried[-1] > 0
            start = self.carried
            free = self.carried[-1] + int(margin) * RECEIVER.RETRY_MARGIN_H * RECEIVER.ADMIT_JOB_CLOCKS
        result = receiver.run_queue(counts, start, free)
        return result.overrun_step < 0, result


def bounded(counts):
    return max(counts.values(), default=0) <= CHANNELS_PER_SUBBAND


def counts_of(table):
    counts = {}
    for entry in table.values():
        if entry.enable:
            counts[entry.subband] = counts.get(entry.subband, 0) + 1
    return counts


# -----------------------------------------------------------------------------
# Script and reference
# -----------------------------------------------------------------------------

class Script:
    def __init__(self, name, seed):
        self.name = name
        self.random = random.Random(seed)
        self.lines = []
        self.expected = []
        self.shadow = {}
        self.active = {}
        self.admission = Admission()
        self.receiver = ReceiverAdmission()
        self.compared = 0
        self.mismatches = []
        self.latest = 0
        self.running = False
        self.epoch = 0
        self.position = None
        self.plans = []
        self.checks = []
        self.config(done_delay=200, done_jitter=100, release_delay=600, stall=0)

    # Settings of the stubs. The fast consumer pulls as fast as the load
    # check's bound allows.
    def config(self, done_delay, done_jitter, release_delay, stall, fast=False):
        self.lines.append(f"config {TICK_BASE} {CONSUMER_JITTER} {int(fast)} {done_delay} {done_jitter} "
                          f"{release_delay} {stall}")

    def write(self, channel, entry):
        if self.shadow.get(channel, DISABLED) != entry:
            words = entry.words()
            self.lines.append(f"chan {channel} {words[0]} {words[1]} {words[2]}")
            self.shadow[channel] = entry

    def load(self, table):
        for channel in sorted(set(self.shadow) | set(table)):
            self.write(channel, table.get(channel, DISABLED))

    def wait_slot(self, frame, slot):
        self.lines.append(f"wait_slot {self.epoch} {frame} {slot}")
        self.position = (frame, slot)

    def wait_clocks(self, clocks):
        self.lines.append(f"wait_clocks {clocks}")

    def compare(self, counts, moved, admitted, latest):
        """Count a bounded plan that the receiver admits and the reference rejects.

        The receiver's carried state follows the plans that this reference
        applies, and a switch is compared only while it stands for the same
        active plan.
        """
        comparable = not self.running or self.receiver.valid
        if not comparable:
            if admitted:
                self.receiver.valid = False
            return
        receiver_admits, result = self.receiver.check(counts, self.running, moved)
        if receiver_admits and bounded(counts):
            self.compared += 1
            self.latest = max(self.latest, latest)
            if not admitted:
                self.mismatches.append(f"commit {len(self.lines)}")
        if admitted:
            self.receiver.valid = receiver_admits
            if receiver_admits:
                self.receiver.carried = receiver.carried(result)

    def commit(self, rise=False):
        """Request a commit and expect the outcome of the reference.

        With rise set, RUN rises while the commit builds, so the plan is built
        again and checked from the carried state.
        """
        self.lines.append("commit")
        if rise:
            self.lines.append("wait_clocks 4000")
            self.run(1)
        table = {channel: entry for channel, entry in self.shadow.items() if entry.enable}
        failed = range_check(table)
        if failed is None:
            counts = counts_of(table)
            moved = any(channel in self.active and self.active[channel].subband != entry.subband
                        for channel, entry in table.items())
            subband, latest = self.admission.check(counts, self.running, moved)
            self.compare(counts, moved, subband is None, latest)
            if subband is not None:
                failed = (REJECT_LOAD, min(c for c, e in table.items() if e.subband == subband))
        if failed is not None:
            self.lines.append(f"expect_rejected {failed[0]} {failed[1]}")
            self.lines.append("wait_commit")
            return
        if not self.running:
            key = (self.epoch + 1, 0)
            self.lines.append("expect_applied 0 1")
        else:
            frame, slot = self.position
            builds = 2 if rise else 1
            fastest = SLOT_CLOCKS_FAST if frame == 0 and slot < FAST_SLOTS else SLOT_CLOCKS_MIN
            earliest = slot + builds * BUILD_MIN / SLOT_CLOCKS_MAX
            latest = slot + builds * BUILD_MAX / fastest + 0.02
            if int(earliest // SLOTS) != int(latest // SLOTS):
                raise ValueError(f"{self.name}: commit at slot {slot} ends near a boundary")
            activation = frame + 1 + int(earliest // SLOTS)
            key = (self.epoch, activation)
            self.lines.append(f"expect_applied {activation & FRAME_NUMBER_MASK} 0")
        self.plans.append((key, dict(table)))
        self.active = dict(table)
        self.lines.append("wait_commit")

    def run(self, value):
        if value and not self.running:
            self.epoch += 1
            self.position = (0, LEAD)
        elif not value and self.running:
            self.finish_epoch()
        self.lines.append(f"run {value}")
        self.running = bool(value)

    def reset(self):
        if self.running:
            self.finish_epoch()
        self.lines.append("reset")
        self.shadow = {}
        self.active = {}
        self.plans = []
        self.admission.reset()
        self.receiver.reset()
        self.running = False

    def check(self, first, last):
        self.checks.append((self.epoch, first, last))
        self.lines.append(f"check {self.epoch} {first} {last}")

    def finish_epoch(self):
        """Expected blocks of the checked frames of this epoch."""
        epoch = self.epoch
        frames = set()
        for check in self.checks:
            if check[0] == epoch:
                frames.update(range(check[1], check[2] + 1))
        if not frames:
            return
        # Plans are applied in list order, so the last one keyed at or before
        # the start of this epoch is active at its first slot
        starting = [plan for plan in self.plans if plan[0] <= (epoch, 0)]
        table = dict(starting[-1][1]) if starting else {}
        later = {plan[0][1]: plan[1] for plan in self.plans
                 if plan[0][0] == epoch and plan[0][1] > 0}
        owed_old = set(table)
        owed_new = set()
        had_jobs = set()
        for frame in range(0, max(frames) + 1):
            if frame in later:
                new = later[frame]
                owed_old |= owed_new
                owed_new = {channel for channel in new
                            if restarts(table.get(channel, DISABLED), new[channel])}
                table = dict(new)
            for slot in range(LEAD if frame == 0 else 0, SLOTS):
                subband = rev(slot)
                channels = sorted(c for c, e in table.items() if e.subband == subband)
                jobs = []
                for channel in channels:
                    restart = channel in owed_old or channel in owed_new
                    owed_old.discard(channel)
                    owed_new.discard(channel)
                    jobs.append(f"{channel}:{int(restart)}")
                empty = not channels and subband in had_jobs
                if channels:
                    had_jobs.add(subband)
                else:
                    had_jobs.discard(subband)
                if frame in frames and (channels or empty):
                    self.expected.append(f"block {epoch} {frame & FRAME_NUMBER_MASK} {subband} "
                                         f"{int(empty)} {len(jobs)} " + " ".join(jobs))

    def text(self):
        if self.running:
            self.finish_epoch()
        summary = [f"receiver {self.compared} {len(self.mismatches)} {self.latest}"]
        return "\n".join(self.lines + summary + ["end"] + self.expected) + "\n"


# -----------------------------------------------------------------------------
# Plans
# -----------------------------------------------------------------------------

def full_load_plan():
    table = {}
    for subband in range(SUBBANDS):
        for index in range(8):
            channel = subband * 8 + index
            table[channel] = channel_entry(channel, subband)
    return table


def raster_plan(first_subband):
    table = {}
    for index in range(128):
        for offset in range(16):
            channel = index * 16 + offset
            table[channel] = channel_entry(channel, first_subband + index,
                                           bin_offset=-448 + 64 * (offset % 16))
    return table


def light_plan(script, count=48):
    """A few channels in a spread of sub-bands, two in the slots used for moves."""
    table = {}
    channel = 0
    for slot in [0, 1, 2, 3, 5, 100, 128, 200, 250, 251, 254, 255]:
        for _ in range(2):
            table[channel] = channel_entry(channel, rev(slot))
            channel += 1
    while len(table) < count:
        table[channel] = channel_entry(channel, script.random.randrange(SUBBANDS))
        channel += 1
    return table


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

def test_full_load(script):
    script.load(full_load_plan())
    script.commit()
    script.run(1)
    script.check(0, 1)
    script.wait_slot(2, END_SLOT)


def test_raster(script):
    script.load(raster_plan(64))
    script.commit()
    script.run(1)
    script.check(0, 1)
    script.wait_slot(2, END_SLOT)


def test_move_t2(script):
    """Moves both ways with commits that end in the last TX_LEAD bank slots."""
    table = light_plan(script)
    script.load(table)
    script.commit()
    script.run(1)
    # Channel 16 sits in slot 250 and channel 2 in slot 1
    script.wait_slot(0, 252)
    moved = dict(table)
    moved[16] = replace(table[16], subband=rev(1))
    moved[2] = replace(table[2], subband=rev(250))
    script.load(moved)
    script.commit()
    # Back again, with the build ending just before issue slot 0
    script.wait_slot(2, 250)
    script.load(table)
    script.commit()
    script.check(0, 4)
    script.wait_slot(5, END_SLOT)


def test_retry_in_flight(script):
    """A channel last in slot 255 moves to first in slot 0 while its job is in flight."""
    script.lines[0:1] = []
    script.config(done_delay=3000, done_jitter=50, release_delay=600, stall=0)
    table = light_plan(script)
    for extra in range(4):
        table[100 + extra] = channel_entry(100 + extra, rev(0))
    script.load(table)
    script.commit()
    script.run(1)
    script.wait_slot(0, 240)
    moved = dict(table)
    moved[23] = replace(table[23], subband=rev(0))
    moved[22] = replace(table[22], subband=rev(0))
    script.load(moved)
    script.commit()
    script.lines.append("expect_retries 1")
    script.check(0, 3)
    script.wait_slot(4, END_SLOT)


def test_disable_enable(script):
    table = light_plan(script)
    script.load(table)
    script.commit()
    script.run(1)
    script.wait_slot(0, 100)
    fewer = dict(table)
    del fewer[8]
    del fewer[9]
    del fewer[10]
    script.load(fewer)
    script.commit()
    script.wait_slot(2, 100)
    script.load(table)
    script.commit()
    script.check(0, 4)
    script.wait_slot(5, END_SLOT)


def test_run_toggle(script):
    table = light_plan(script)
    script.load(table)
    script.commit()
    script.run(1)
    script.check(0, 1)
    script.wait_slot(2, END_SLOT)
    script.run(0)
    script.wait_clocks(20000)
    script.run(1)
    script.check(0, 1)
    script.wait_slot(2, END_SLOT)
    script.run(0)
    script.wait_clocks(20000)
    changed = dict(table)
    changed[5] = replace(table[5], gain=0x1234)
    script.load(changed)
    script.commit()
    script.run(1)
    script.check(0, 1)
    script.wait_slot(2, END_SLOT)


def test_overload_reject(script):
    table = light_plan(script)
    script.load(table)
    script.commit()
    script.run(1)
    script.wait_slot(0, 40)
    heavy = dict(table)
    for slot in range(60, 64):
        for index in range(64):
            channel = 1000 + (slot - 60) * 64 + index
            heavy[channel] = channel_entry(channel, rev(slot))
    script.load(heavy)
    script.commit()
    script.wait_slot(1, 40)
    several = dict(table)
    for slot in range(9):
        for index in range(36):
            channel = 1300 + slot * 36 + index
            several[channel] = channel_entry(channel, rev(slot))
    script.load(several)
    script.commit()
    script.load(table)
    script.check(0, 1)
    script.wait_slot(2, END_SLOT)


def test_range_reject(script):
    table = light_plan(script)
    script.load(table)
    script.commit()
    # The 8-bit sub-band field holds no sub-band past the full build's range
    for field, value in [("mod", 6), ("mod", 7), ("rate_step", RATE_STEP_MIN - 1),
                         ("rate_step", RATE_STEP_MAX + 1)]:
        bad = dict(table)
        bad[700] = replace(channel_entry(700, 3), **{field: value})
        bad[701] = replace(channel_entry(701, 3), mod=5)
        script.load(bad)
        script.commit()
    # A disabled entry with bad fields is ignored
    quiet = dict(table)
    script.load(quiet)
    script.write(702, replace(channel_entry(702, 280), enable=False))
    script.commit()
    script.run(1)
    script.check(0, 1)
    script.wait_slot(2, END_SLOT)


def test_status_snapshot(script):
    script.lines[0:1] = []
    script.config(done_delay=150, done_jitter=40, release_delay=600, stall=0)
    table = light_plan(script)
    script.load(table)
    script.commit()
    script.lines.append("status 0")
    script.run(1)
    script.wait_slot(0, 200)
    for channel in [0, 1, 16, 30, 2000]:
        script.lines.append(f"status {channel}")
    script.lines.append("snapshot 16 3000")
    script.lines.append("snapshot 0 3000")
    changed = dict(table)
    changed[16] = replace(table[16], fine_freq=0x777)
    script.load(changed)
    script.commit()
    script.wait_slot(1, 4)
    script.lines.append("status 16")
    script.lines.append("snapshot 16 3000")
    script.check(0, 2)
    script.wait_slot(3, END_SLOT)
    for channel in [0, 16, 2000]:
        script.lines.append(f"status {channel}")


def test_reset_mid_traffic(script):
    table = light_plan(script)
    script.load(table)
    script.commit()
    script.run(1)
    script.check(0, 1)
    script.wait_slot(2, 60)
    script.reset()
    script.lines.append("status 0")
    script.lines.append("chanread 0 0 0 0")
    script.load(table)
    script.commit()
    script.run(1)
    script.check(0, 1)
    script.wait_slot(2, END_SLOT)


def random_plan(script, active):
    """A plan derived from the active one: moves, changes, removals, additions
    and now and then a dense cluster of slots near the load limit."""
    rng = script.random
    table = dict(active)
    for channel in list(table):
        roll = rng.random()
        if roll < 0.08:
            table[channel] = replace(table[channel], subband=rng.randrange(SUBBANDS))
        elif roll < 0.12:
            table[channel] = replace(table[channel], fine_freq=rng.randrange(1 << 16),
                                     gain=rng.randrange(1 << 16))
        elif roll < 0.16:
            del table[channel]
    free = [channel for channel in range(CHANNELS) if channel not in table]
    for channel in rng.sample(free, rng.randrange(0, 40)):
        table[channel] = channel_entry(channel, rng.randrange(SUBBANDS))
    if rng.random() < 0.4:
        first = rng.randrange(SLOTS)
        for slot in range(first, first + rng.randrange(1, 9)):
            subband = rev(slot % SLOTS)
            present = sum(1 for entry in table.values() if entry.subband == subband)
            free = [channel for channel in range(CHANNELS) if channel not in table]
            for channel in rng.sample(free, max(0, rng.randrange(16, 48) - present)):
                table[channel] = channel_entry(channel, subband)
    if rng.random() < 0.1:
        channel = rng.choice(sorted(table))
        table[channel] = replace(table[channel], mod=rng.choice([5, 6, 7]))
    return table


def test_random(script):
    """Random plans and commits under traffic, with RUN toggles and commits while stopped."""
    rng = script.random
    script.lines[0:1] = []
    # Odd seeds keep the stubs inside the latencies that the load check assumes
    if script.short:
        script.config(done_delay=rng.randrange(50, 180), done_jitter=200, release_delay=rng.randrange(200, 1400),
                      stall=20)
    else:
        script.config(done_delay=rng.randrange(400, 2500), done_jitter=200,
                      release_delay=rng.randrange(200, 1500), stall=20)
    active = {}
    for channel in rng.sample(range(CHANNELS), rng.randrange(30, 300)):
        active[channel] = channel_entry(channel, rng.randrange(SUBBANDS))
    script.load(active)
    script.commit()
    for _ in range(2):
        script.run(1)
        frame, slot = 0, rng.randrange(16, 200)
        for _ in range(rng.randrange(3, 6)):
            script.wait_slot(frame, slot)
            table = random_plan(script, script.active)
            script.load(table)
            before = script.active
            script.commit()
            if script.active is before:
                slot += 8
            else:
                frame = script.plans[-1][0][1]
                slot = 16
            slot += rng.randrange(0, 200)
            if slot >= SLOTS:
                frame += 1
                slot = rng.randrange(16, 254)
        script.check(0, frame - 1)
        script.wait_slot(frame, END_SLOT)
        script.run(0)
        script.wait_clocks(20000)
        script.load(random_plan(script, script.active))
        script.commit()


def counts_plan(counts, first_channel=0):
    """Channels numbered in sub-band order for a {sub-band: count} map."""
    table = {}
    channel = first_channel
    for subband in sorted(counts):
        for index in range(counts[subband]):
            table[channel] = channel_entry(channel, subband,
                                           bin_offset=-448 + (896 * index) // max(1, counts[subband]))
            channel += 1
    return table


def slot_counts(slots):
    return {rev(slot): count for slot, count in slots.items()}


def receiver_examples():
    """The receiver's admission examples that hold at most 36 channels per sub-band."""
    plan_a = slot_counts({252: 32, 253: 32, 254: 32, 255: 32, 4: 1})
    plan_b = slot_counts({0: 32, 1: 32, 2: 32, 3: 32, 4: 1})
    return {
        "full_load": {subband: 8 for subband in range(SUBBANDS)},
        "raster_12k5": {subband: 16 for subband in range(128)},
        "raster_6k25": {subband: 32 for subband in range(64, 128)},
        "raster_6k25_low": {subband: 32 for subband in range(32, 96)},
        "plan_a": plan_a,
        "plan_b": plan_b,
    }


def test_rx_examples(script):
    """Every example admitted from idle, the 6.25 kHz raster under traffic, and B while A runs."""
    examples = receiver_examples()
    for counts in examples.values():
        script.load(counts_plan(counts))
        script.commit()
    script.load(counts_plan(examples["raster_6k25"]))
    script.commit()
    script.run(1)
    script.check(0, 0)
    script.wait_slot(1, END_SLOT)
    script.run(0)
    script.wait_clocks(20000)

    # Plan B keeps plan A's channels in their places where it can
    script.load(counts_plan(examples["plan_a"]))
    script.commit()
    script.run(1)
    script.wait_slot(0, 100)
    script.load(counts_plan(examples["plan_b"]))
    script.commit()
    script.check(0, 1)
    script.wait_slot(2, END_SLOT)


def test_t7_pool_wait(script):
    """A large block, then single channels whose walks wait for a spectrum."""
    script.lines[0:1] = []
    script.config(done_delay=200, done_jitter=100, release_delay=1400, stall=0, fast=True)
    script.load(counts_plan(slot_counts({0: 51, 1: 1, 2: 1, 3: 1, 4: 1})))
    script.commit()
    script.run(1)
    script.lines.append("expect_pool_wait")
    script.check(1, 1)
    script.wait_slot(1, LEAD + 24)


def test_dense_fast(script):
    """The densest run of slots that the check admits, with the consumer at its bound."""
    script.lines[0:1] = []
    script.config(done_delay=200, done_jitter=100, release_delay=1400, stall=0, fast=True)
    script.load(counts_plan(slot_counts({slot: 36 for slot in range(8)})))
    script.commit()
    script.run(1)
    script.check(1, 1)
    script.wait_slot(1, LEAD + 24)


def test_run_during_build(script):
    """A commit made while stopped, with RUN rising during its build.

    After plan A, 36 channels in each of slots 0 to 7 pass from idle but miss a
    deadline from A's carried state, so the check made again must reject them.
    """
    examples = receiver_examples()
    table = counts_plan(examples["plan_a"])
    script.load(table)
    script.commit()
    script.run(1)
    script.check(0, 0)
    script.wait_slot(1, END_SLOT)
    script.run(0)
    script.wait_clocks(20000)
    script.load(counts_plan(slot_counts({slot: 36 for slot in range(8)}), first_channel=200))
    script.commit(rise=True)
    script.check(0, 0)
    script.wait_slot(1, END_SLOT)


def test_run_quick_toggle(script):
    """RUN falls and rises again at once while spectra are held."""
    table = light_plan(script)
    for slot in range(100, 104):
        for index in range(36):
            channel = 1000 + (slot - 100) * 36 + index
            table[channel] = channel_entry(channel, rev(slot))
    script.load(table)
    script.commit()
    script.run(1)
    script.wait_slot(0, 103)
    script.run(0)
    script.wait_clocks(10)
    script.run(1)
    script.check(0, 0)
    script.wait_slot(1, END_SLOT)


def test_restart_rule(script):
    """Changes that keep the channel running and changes that restart it, under traffic."""
    table = {}
    for index in range(24):
        channel = 40 + index
        table[channel] = channel_entry(channel, rev(20 + index), mod=1, rate_step=RATE_STEP_MAX)
    script.load(table)
    script.commit()
    script.run(1)
    script.wait_slot(0, 100)
    changed = dict(table)
    changed[40] = replace(table[40], gain=0x2345)
    changed[41] = replace(table[41], fine_freq=0x1357)
    changed[42] = replace(table[42], bin_offset=-200)
    changed[43] = replace(table[43], profile=5)
    changed[44] = replace(table[44], subband=rev(70))
    changed[45] = replace(table[45], gain=0x1111, bin_offset=100, subband=rev(21))
    changed[46] = replace(table[46], mod=2)
    changed[47] = replace(table[47], rate_step=RATE_STEP_MIN)
    changed[48] = replace(table[48], mod=4, gain=0x3000)
    del changed[49]
    script.load(changed)
    script.commit()
    script.wait_slot(1, 2)
    for channel in [40, 41, 44, 45, 46, 47, 48, 50]:
        script.lines.append(f"status {channel}")

    # Enable again, the only change that restarts without a field change
    script.wait_slot(1, 100)
    again = dict(changed)
    again[49] = table[49]
    script.load(again)
    script.commit()
    script.wait_slot(2, 2)
    script.lines.append("status 49")
    script.check(0, 2)
    script.wait_slot(2, 110)


def bounded_plan(rng, first_channel=0):
    """Clusters of up to 36 channels per sub-band, grown until the receiver rejects them."""
    slots = {}
    for _ in range(rng.randrange(1, 5)):
        first = rng.randrange(SLOTS)
        spacing = rng.choice([1, 1, 2, 3])
        for index in range(rng.randrange(2, 40)):
            slots[(first + index * spacing) % SLOTS] = rng.choice([36, 36, 30, 24, 12, 1])
    counts = slot_counts(slots)
    return near_limit(rng, counts, None)


def near_limit(rng, counts, start):
    """Scale a plan down until the receiver admits it from start, then add channels."""
    admitted = lambda c: receiver.run_queue(c, start[0] if start else (0,) * RECEIVER.SPEC_POOL,
                                            start[1] if start else 0).overrun_step < 0
    counts = {b: n for b, n in counts.items() if n}
    while counts and (sum(counts.values()) > CHANNELS or not admitted(counts)):
        subband = rng.choice(sorted(counts))
        counts[subband] -= 1
        if counts[subband] == 0:
            del counts[subband]
    for _ in range(64):
        subband = rng.randrange(SUBBANDS)
        if counts.get(subband, 0) >= CHANNELS_PER_SUBBAND or sum(counts.values()) >= CHANNELS:
            continue
        trial = dict(counts)
        trial[subband] = trial.get(subband, 0) + 1
        if admitted(trial):
            counts = trial
    return counts


def receiver_start(counts):
    """The receiver's carried state after an idle start of an admitted plan."""
    result = receiver.run_queue(counts, (0,) * RECEIVER.SPEC_POOL, 0)
    carried = receiver.carried(result)
    return carried, carried[-1]


def assign(previous, counts):
    """A table for counts that keeps the channels of previous in their sub-bands."""
    table = {}
    for channel in sorted(previous):
        subband = previous[channel].subband
        if sum(1 for entry in table.values() if entry.subband == subband) < counts.get(subband, 0):
            table[channel] = previous[channel]
    free = iter(channel for channel in range(CHANNELS) if channel not in table)
    for subband in sorted(counts):
        present = sum(1 for entry in table.values() if entry.subband == subband)
        for _ in range(counts[subband] - present):
            channel = next(free)
            table[channel] = channel_entry(channel, subband)
    return table


def test_random_bounded(script):
    """Bounded plans and switches near the receiver's limit, each admitted by the receiver."""
    rng = script.random

    # From idle, in the testbench and in the reference
    table = {}
    for _ in range(40):
        table = assign(table, bounded_plan(rng))
        script.load(table)
        script.commit()

    # Further plans from idle and switches from them, in the reference alone
    for _ in range(200):
        first = bounded_plan(rng)
        following = {subband: count for subband, count in first.items() if rng.random() < 0.5}
        for slot in rng.sample(range(SLOTS), rng.randrange(1, 12)):
            following[rev(slot)] = rng.choice([36, 30, 12, 1])
        following = near_limit(rng, following, receiver_start(first))
        reference = Admission()
        for counts, running in [(first, False), (following, True)]:
            subband, latest = reference.check(counts, running, False)
            script.compared += 1
            script.latest = max(script.latest, latest)
            if subband is not None:
                script.mismatches.append(f"reference switch {script.compared}")
                break

    # One switch under traffic, without moves
    first = bounded_plan(rng)
    table = assign(table, first)
    script.load(table)
    script.commit()
    script.run(1)
    script.wait_slot(0, 100)
    following = {subband: count for subband, count in first.items() if rng.random() < 0.7}
    for slot in rng.sample(range(SLOTS), rng.randrange(1, 8)):
        following[rev(slot)] = rng.choice([36, 30, 12, 1])
    following = near_limit(rng, following, receiver_start(first))
    script.load(assign(table, following))
    script.commit()
    script.check(0, 1)
    script.wait_slot(2, END_SLOT)


def test_empty_block(script):
    """The only channels of a sub-band walked in the first frame are disabled,
    so its next block is an empty inverse job, and then enabled again."""
    table = light_plan(script)
    subband = rev(128)
    fewer = {channel: entry for channel, entry in table.items() if entry.subband != subband}
    script.load(table)
    script.commit()
    script.run(1)
    script.wait_slot(0, 100)
    script.load(fewer)
    script.commit()
    script.wait_slot(2, 100)
    script.load(table)
    script.commit()
    script.check(0, 4)
    script.wait_slot(5, END_SLOT)


TESTS = {
    "full_load": test_full_load,
    "raster": test_raster,
    "move_t2": test_move_t2,
    "retry_in_flight": test_retry_in_flight,
    "disable_enable": test_disable_enable,
    "run_toggle": test_run_toggle,
    "overload_reject": test_overload_reject,
    "range_reject": test_range_reject,
    "status_snapshot": test_status_snapshot,
    "reset_mid_traffic": test_reset_mid_traffic,
    "rx_examples": test_rx_examples,
    "t7_pool_wait": test_t7_pool_wait,
    "restart_rule": test_restart_rule,
    "random_bounded": test_random_bounded,
    "dense_fast": test_dense_fast,
    "run_during_build": test_run_during_build,
    "run_quick_toggle": test_run_quick_toggle,
    "empty_block": test_empty_block,
    "reset_mid_traffic_one": test_reset_mid_traffic,
}

RANDOM_TESTS = 6



def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for seed, (name, test) in enumerate(TESTS.items(), start=1):
        script = Script(name, seed)
        test(script)
        (out / f"{name}.txt").write_text(script.text())
    for index in range(1, RANDOM_TESTS + 1):
        script = Script(f"random_{index}", 100 + index)
        script.short = index % 2 == 1
        test_random(script)
        (out / f"random_{index}.txt").write_text(script.text())


if __name__ == "__main__":
    main()
