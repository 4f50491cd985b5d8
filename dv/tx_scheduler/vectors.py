#!/usr/bin/env python3
# =============================================================================
# vectors.py : transmit scheduler scripts and expected job sequences
# =============================================================================

import argparse
import random
from dataclasses import dataclass, replace
from pathlib import Path

# -----------------------------------------------------------------------------
# Full build constants (Transmitter Datapath Arithmetic and Ports and Registers)
# -----------------------------------------------------------------------------

SUBBANDS = 256
CHANNELS = 2048
SLOTS = SUBBANDS
SUBBAND_W = 8
LEAD = 4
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

# Load check constants of the Transmit Scheduler document, section 4.4
PFB_FRAME_CLOCKS = 768
STEP_CLOCKS = SLOT_PFB_FRAMES * PFB_FRAME_CLOCKS
LEAD_FRAMES = LEAD * SLOT_PFB_FRAMES
DEADLINE_CLOCKS = LEAD_FRAMES * PFB_FRAME_CLOCKS - 32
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

# Testbench timeline: a PFB frame every TICK_BASE to TICK_BASE + TICK_JITTER clocks
TICK_BASE = 768
TICK_JITTER = 48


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


class Admission:
    """Queue model of the load check, with the state carried between plans."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.carried = [0] * (POOL + 2)

    def check(self, counts, running, moved):
        if running:
            release = list(self.carried[:POOL])
            engine = self.carried[POOL] + (MARGIN_JOBS * JOB_CLOCKS if moved else 0)
            inverse = self.carried[POOL + 1]
        else:
            release = [0] * POOL
            engine = 0
            inverse = 0
        lap = None
        for step in range(2 * SLOTS):
            start = step * STEP_CLOCKS
            ready = start + READY_CLOCKS
            subband = rev(step % SLOTS)
            count = counts.get(subband, 0)
            if count:
                walk = max(ready, engine, release[0])
                jobs_end = walk + count * JOB_CLOCKS + WALK_CLOCKS
                inverse_begin = max(jobs_end + PLACE_CLOCKS, inverse)
            else:
                inverse_begin = max(ready, inverse)
            inverse_end = inverse_begin + INVERSE_CLOCKS
            if count and inverse_end + OUTPUT_CLOCKS > start + DEADLINE_CLOCKS:
                return subband
            if count:
                release = release[1:] + [inverse_end]
                engine = jobs_end
            inverse = inverse_end
            if step == SLOTS - 1:
                lap = release + [engine, inverse]
        final = release + [engine, inverse]
        self.carried = [max(0, first - LAP_CLOCKS, second - 2 * LAP_CLOCKS)
                        for first, second in zip(lap, final)]
        return None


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
        self.running = False
        self.epoch = 0
        self.position = None
        self.plans = []
        self.checks = []
        self.config(done_delay=200, done_jitter=100, release_delay=600, stall=0)

    # Settings of the stubs
    def config(self, done_delay, done_jitter, release_delay, stall):
        self.lines.append(f"config {TICK_BASE} {TICK_JITTER} {done_delay} {done_jitter} "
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

    def commit(self):
        """Request a commit and expect the outcome of the reference."""
        self.lines.append("commit")
        table = {channel: entry for channel, entry in self.shadow.items() if entry.enable}
        failed = range_check(table)
        if failed is None:
            counts = {}
            for entry in table.values():
                counts[entry.subband] = counts.get(entry.subband, 0) + 1
            moved = any(channel in self.active and self.active[channel].subband != entry.subband
                        for channel, entry in table.items())
            subband = self.admission.check(counts, self.running, moved)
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
            earliest = slot + BUILD_MIN / (SLOT_PFB_FRAMES * (TICK_BASE + TICK_JITTER))
            latest = slot + BUILD_MAX / (SLOT_PFB_FRAMES * TICK_BASE) + 0.02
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
                owed_new = {channel for channel in set(table) | set(new)
                            if table.get(channel, DISABLED).normal()
                            != new.get(channel, DISABLED).normal()}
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
        return "\n".join(self.lines + ["end"] + self.expected) + "\n"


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
    script.wait_slot(2, 8)


def test_raster(script):
    script.load(raster_plan(64))
    script.commit()
    script.run(1)
    script.check(0, 1)
    script.wait_slot(2, 8)


def test_move_t2(script):
    """Moves both ways with commits that end in the last TX_LEAD bank slots."""
    table = light_plan(script)
    script.load(table)
    script.commit()
    script.run(1)
    # Channel 16 sits in slot 250 and channel 2 in slot 1
    script.wait_slot(0, 251)
    moved = dict(table)
    moved[16] = replace(table[16], subband=rev(1))
    moved[2] = replace(table[2], subband=rev(250))
    script.load(moved)
    script.commit()
    # Back again, with the build ending just before issue slot 0
    script.wait_slot(2, 248)
    script.load(table)
    script.commit()
    script.check(0, 4)
    script.wait_slot(5, 8)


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
    script.wait_slot(4, 8)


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
    script.wait_slot(5, 8)


def test_run_toggle(script):
    table = light_plan(script)
    script.load(table)
    script.commit()
    script.run(1)
    script.check(0, 1)
    script.wait_slot(2, 8)
    script.run(0)
    script.wait_clocks(20000)
    script.run(1)
    script.check(0, 1)
    script.wait_slot(2, 8)
    script.run(0)
    script.wait_clocks(20000)
    changed = dict(table)
    changed[5] = replace(table[5], gain=0x1234)
    script.load(changed)
    script.commit()
    script.run(1)
    script.check(0, 1)
    script.wait_slot(2, 8)


def test_overload_reject(script):
    table = light_plan(script)
    script.load(table)
    script.commit()
    script.run(1)
    script.wait_slot(0, 40)
    heavy = dict(table)
    for index in range(64):
        heavy[1000 + index] = channel_entry(1000 + index, rev(60))
    script.load(heavy)
    script.commit()
    script.wait_slot(1, 40)
    several = dict(table)
    for slot in range(60, 64):
        for index in range(40):
            channel = 1200 + (slot - 60) * 40 + index
            several[channel] = channel_entry(channel, rev(slot))
    script.load(several)
    script.commit()
    script.load(table)
    script.check(0, 3)
    script.wait_slot(4, 8)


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
    script.wait_slot(2, 8)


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
    script.wait_slot(3, 8)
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
    script.wait_slot(2, 8)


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
        for slot in range(first, first + rng.randrange(1, 4)):
            subband = rev(slot % SLOTS)
            present = sum(1 for entry in table.values() if entry.subband == subband)
            free = [channel for channel in range(CHANNELS) if channel not in table]
            for channel in rng.sample(free, max(0, rng.randrange(8, 40) - present)):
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
        script.wait_slot(frame, 8)
        script.run(0)
        script.wait_clocks(20000)
        script.load(random_plan(script, script.active))
        script.commit()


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
