#!/usr/bin/env python3
# =============================================================================
# vectors.py : admission scripts of the scheduler tests
# =============================================================================

import argparse
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from gdc_model import admission, params, plans  # noqa: E402
from gdc_model.schedule import DISABLED, Entry, slot_of  # noqa: E402


# -----------------------------------------------------------------------------
# Script writer
# -----------------------------------------------------------------------------

class Script:
    """Commands for the testbench, with the outcome of each commit from the model."""

    def __init__(self, p, pool=None, margin=None):
        self.p = p
        self.model = admission.Admission(p, pool, margin)
        self.lines = [f"config {self.model.pool} {self.model.margin}"]
        self.shadow = {}
        self.running = False
        self.outcomes = []
        self.switches = 0
        self.by_switch = 0
        self.by_margin = 0

    def reset(self):
        self.lines.append("reset")
        self.shadow = {}
        self.running = False
        self.model.reset()

    def write(self, entry):
        old = self.shadow.get(entry.channel, DISABLED)
        if old.words() != entry.words():
            self.lines.append("write {} {} {} {} {} {} {} {} {}".format(
                entry.channel, int(entry.enable), entry.mod, entry.subband, entry.bin_offset,
                entry.fine_freq, entry.profile, entry.halfbands, entry.rate_step))
        self.shadow[entry.channel] = entry

    def load(self, entries):
        """Shadow table holding exactly these entries, every other channel disabled."""
        wanted = {entry.channel: entry for entry in entries}
        for channel in range(self.p.CHANNELS):
            entry = wanted.get(channel)
            if entry is not None:
                self.write(entry)
            elif channel in self.shadow:
                self.write(Entry(channel=channel, enable=False, mod=0, subband=0, bin_offset=0,
                                 fine_freq=0, profile=0, halfbands=0, rate_step=0))
                del self.shadow[channel]

    def plan(self):
        return dict(self.shadow)

    def commit(self, expect=None, busy=False):
        plan = self.plan()
        if self.running and self.model.carried[-1] > 0:
            self.switches += 1
            idle, _ = self.model.check(plan, False)
            still, _ = self.model.check(plan, True, margin=False)
            rejected, _ = self.model.check(plan, True)
            self.by_switch += idle.applied and not rejected.applied
            self.by_margin += still.applied and not rejected.applied
        outcome = self.model.commit(plan, self.running)
        if expect is not None:
            assert outcome == expect, (outcome, expect)
        command = "commit_busy" if busy else "commit"
        self.lines.append(f"{command} {int(outcome.applied)} {outcome.reason} {outcome.channel}")
        self.outcomes.append(outcome)
        return outcome

    def run(self, value):
        self.running = bool(value)
        self.lines.append(f"run {int(value)}")

    def frames(self, count):
        self.lines.append(f"frames {count}")

    def ready(self, percent):
        self.lines.append(f"ready {percent}")

    def clocks(self, count):
        self.lines.append(f"clocks {count}")

    def engine(self, delay):
        self.lines.append(f"engine {delay}")

    def seed(self, value):
        self.lines.append(f"seed {value}")

    def status(self):
        self.lines.append("status")

    def check(self):
        self.lines.append("check")

    def drain(self):
        self.running = False
        self.lines.append("drain")

    def text(self):
        return "\n".join(self.lines) + "\n"

    def summary(self):
        applied = sum(o.applied for o in self.outcomes)
        reasons = {}
        for outcome in self.outcomes:
            if not outcome.applied:
                reasons[outcome.reason] = reasons.get(outcome.reason, 0) + 1
        return (f"{len(self.outcomes)} commits, {applied} applied, rejected by reason {reasons}, "
                f"{self.switches} from a running backlog, of which {self.by_switch} rejected only "
                f"for it and {self.by_margin} only for the margin")


# -----------------------------------------------------------------------------
# Entries
# -----------------------------------------------------------------------------

def random_entry(rng, channel, p, subband=None):
    if subband is None:
        subband = int(rng.integers(0, p.SUBBANDS))
    return Entry(channel=channel, enable=True, mod=int(rng.integers(0, 5)), subband=subband,
                 bin_offset=int(rng.integers(-512, 512)), fine_freq=int(rng.integers(0, 1 << 16)),
                 profile=int(rng.integers(0, p.PROFILES)), halfbands=int(rng.integers(0, 3)),
                 rate_step=int(rng.integers(1 << 18, 1 << 19)))


def spoil(entry, rng, p):
    """The entry with one to three fields out of range."""
    fields = {}
    for name in rng.permutation(["subband", "halfbands", "mod"])[:int(rng.integers(1, 4))]:
        if name == "subband":
            fields[name] = int(rng.integers(p.SUBBANDS, 256))
        elif name == "halfbands":
            fields[name] = 3
        else:
            fields[name] = int(rng.integers(5, 8))
    return replace(entry, **fields)


# -----------------------------------------------------------------------------
# Plans near the load limit
# -----------------------------------------------------------------------------

class Grower:
    """Channels added one at a time to random slots, in a fixed order.

    Plan t holds the first t additions, so plans t and t + 1 differ by one
    channel, and the load check, which only gains work from a channel, admits
    every plan up to some t and none after.
    """

    def __init__(self, rng, p, numbers=None):
        weights = np.zeros(p.SLOTS)
        for _ in range(int(rng.integers(1, 4))):
            start = int(rng.integers(0, p.SLOTS))
            length = int(rng.integers(1, max(2, p.SLOTS // 16) + 1))
            for k in range(length):
                weights[(start + k) % p.SLOTS] += rng.uniform(0.5, 1.0)
        weights += rng.uniform(0.0, 0.05) * rng.random(p.SLOTS) * weights.sum() / p.SLOTS
        weights /= weights.sum()
        slots = rng.choice(p.SLOTS, size=p.CHANNELS, p=weights)
        if numbers is None:
            numbers = rng.permutation(p.CHANNELS)
        self.entries = [random_entry(rng, int(numbers[i]), p, slot_of(int(slots[i]), p))
                        for i in range(p.CHANNELS)]

    def plan(self, count):
        return self.entries[:count]

    def limit(self, admitted):
        """Largest count whose plan the predicate admits."""
        low, high = 0, len(self.entries)
        if admitted(self.plan(high)):
            return high
        while high - low > 1:
            middle = (low + high) // 2
            if admitted(self.plan(middle)):
                low = middle
            else:
                high = middle
        return low


def admitted_by(script, run, margin):
    model = script.model

    def check(entries):
        outcome, _ = model.check({e.channel: e for e in entries}, run, margin)
        return outcome.applied
    return check


def near_limit(rng, script, grower):
    """A count at the limit, one beyond, or a little either side.

    While running, the limit is sometimes taken from an idle start or without
    the margin, so that plans rejected only for the switch or only for the
    margin come up.
    """
    run, margin = script.running, True
    if script.running and rng.random() < 0.5:
        run, margin = (False, True) if rng.random() < 0.5 else (True, False)
    limit = grower.limit(admitted_by(script, run, margin))
    choice = rng.random()
    if choice < 0.35:
        count = limit
    elif choice < 0.7:
        count = limit + 1
    else:
        count = limit + int(rng.integers(-3, 4))
    return max(1, min(count, script.p.CHANNELS))


def random_sequences(p, rng, sequences, commits, pool=None, margin=None, running=0.5,
                     frames=1):
    """Sequences of commits near the limit, each from reset, with RUN mixed in."""
    script = Script(p, pool, margin)
    numbers = rng.permutation(p.CHANNELS)
    for _ in range(sequences):
        script.reset()
        grower = Grower(rng, p, numbers)
        for _ in range(commits):
            want_run = rng.random() < running
            if want_run != script.running:
                script.run(want_run)
            if rng.random() < 0.6 or not script.shadow:
                grower = Grower(rng, p, numbers)
            script.load(grower.plan(near_limit(rng, script, grower)))
            script.commit()
            if script.running and frames:
                script.frames(frames)
        if script.running:
            script.run(0)
    return script


def renumbered(entries, numbers):
    return [replace(entry, channel=int(number)) for entry, number in zip(entries, numbers)]


def margin_case(rng, p, first, pool=None, margin=None, tries=4000):
    """A plan rejected from first's backlog only for the margin, and its twin.

    The plan moves a channel of first. Its twin has the same sub-band counts
    on channels that first does not use, so it moves none and is admitted.
    """
    model = admission.Admission(p, pool, margin)
    assert model.commit({e.channel: e for e in first}).applied and model.carried[-1] > 0
    used = {entry.channel for entry in first}
    free = [channel for channel in range(p.CHANNELS) if channel not in used]
    for _ in range(tries):
        grower = Grower(rng, p)
        script = Script(p, pool, margin)
        script.model = model
        script.running = True
        count = grower.limit(admitted_by(script, True, False))
        plan = {e.channel: e for e in grower.plan(count)}
        if (count == 0 or count > len(free) or model.check(plan, True)[0].applied
                or not admission.moves_a_channel(model.active, plan)):
            continue
        twin = renumbered(grower.plan(count), rng.permutation(free)[:count])
        if model.check({e.channel: e for e in twin}, True)[0].applied:
            return grower.plan(count), twin
    raise RuntimeError("no margin case found")


def margin_test(first_counts, cases, pool=None, margin=None, frames=1):
    """From a running backlog: rejected for the margin, then its twin without a move."""
    def make(p, rng):
        script = Script(p, pool, margin)
        first = plans.fill(first_counts(p), p)
        for _ in range(cases):
            moved, twin = margin_case(rng, p, first, pool, margin)
            script.reset()
            script.load(first)
            script.commit(admission.APPLIED)
            script.run(1)
            if frames:
                script.frames(frames)
            script.load(moved)
            outcome = script.commit()
            assert outcome.reason == admission.REJECT_LOAD
            script.load(twin)
            script.commit(admission.APPLIED)
            if frames:
                script.frames(frames)
            script.run(0)
        return script
    return make


# -----------------------------------------------------------------------------
# Random traffic
# -----------------------------------------------------------------------------

# The testbench stretches the formal time base by eight
TB_STRETCH = 8


def traffic_entry(rng, channel, p, dense):
    """A random entry, enabled four times in five, dense in the first and last slots."""
    if dense:
        subband = slot_of(int(rng.choice([0, p.SLOTS - 1])), p)
    else:
        subband = int(rng.integers(0, p.SUBBANDS))
    return replace(random_entry(rng, channel, p, subband), enable=bool(rng.random() < 0.8))


def traffic(script, rng, p, dense, rounds=24):
    """One seed: a random plan, then rounds of writes, commits, RUN toggles and reads.

    Every commit's outcome comes from the model, so a plan that the load check
    rejects is expected to be rejected with its reason and channel.
    """
    slot = p.SLOT_CLOCKS * (TB_STRETCH if p.TIME_SCALED else 1)
    frame = p.SLOTS * slot
    script.reset()
    for channel in range(p.CHANNELS):
        script.write(traffic_entry(rng, channel, p, dense))
    script.commit()
    script.run(1)
    for _ in range(rounds):
        script.engine(int(rng.integers(slot // 4, 2 * slot + 1)))
        script.ready(int(rng.integers(30, 101)))
        script.clocks(int(rng.integers(1, 3 * frame + 1)))
        choice = int(rng.integers(0, 5))
        if choice < 2:
            for _ in range(int(rng.integers(1, 4))):
                script.write(traffic_entry(rng, int(rng.integers(0, p.CHANNELS)), p, dense))
            script.commit(busy=bool(rng.random() < 0.5))
        elif choice == 2:
            script.run(0)
            script.clocks(int(rng.integers(1, frame + 1)))
            if rng.random() < 0.5:
                script.write(traffic_entry(rng, int(rng.integers(0, p.CHANNELS)), p, dense))
                script.commit()
            script.run(1)
        elif choice == 3:
            script.status()
        else:
            script.check()
    script.drain()


def traffic_test(seeds, dense=False):
    def make(p, rng):
        script = Script(p)
        for seed in seeds:
            script.seed(seed)
            traffic(script, np.random.default_rng(seed), p, dense)
        return script
    return make


RANDOM_SEEDS = 4
DENSE_SEEDS = 3


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

def fields_test(p, rng):
    """Field checks: channel order, field order, disabled entries ignored."""
    script = Script(p)
    script.reset()
    base = [random_entry(rng, channel, p) for channel in range(p.CHANNELS)]
    script.load(base)
    script.commit()

    # One failing field at a time, then two and three on one entry
    last = p.CHANNELS - 1
    for fields in ({"subband": p.SUBBANDS}, {"subband": 255}, {"halfbands": 3}, {"mod": 5},
                   {"mod": 7}, {"mod": 6, "halfbands": 3}, {"halfbands": 3, "subband": p.SUBBANDS},
                   {"mod": 7, "halfbands": 3, "subband": 200}):
        script.load(base[:last] + [replace(base[last], **fields)])
        script.commit()

    # The lowest failing channel is reported, whatever its reason
    script.load([replace(base[0], halfbands=3)] + base[1:last] + [replace(base[last], subband=255)])
    script.commit()
    script.load(base[:2] + [replace(base[2], mod=5)] + base[3:5]
                + [replace(base[5], subband=p.SUBBANDS)] + base[6:])
    script.commit()

    # A disabled entry is not checked
    script.load(base[:last] + [replace(base[last], enable=False, subband=255, halfbands=3, mod=7)])
    script.commit()
    script.load(base)
    script.commit()

    # Random spoiled entries, some disabled
    for _ in range(60):
        entries = []
        for channel in range(p.CHANNELS):
            entry = random_entry(rng, channel, p)
            if rng.random() < 0.15:
                entry = spoil(entry, rng, p)
            if rng.random() < 0.2:
                entry = replace(entry, enable=False)
            entries.append(entry)
        script.load(entries)
        script.commit()
    return script


FORMAL_POOL = 1
FORMAL_MARGIN = 30


def formal_random(sequences, commits, running):
    def make(p, rng):
        return random_sequences(p, rng, sequences, commits, FORMAL_POOL, FORMAL_MARGIN, running)
    return make


def running_test(p, rng):
    """Commits while running with the package's pool, which the formal build never overruns."""
    return random_sequences(p, rng, 8, 6, running=0.8)


def directed_full_test(p, rng):
    """The examples of the description and limit pairs, each from an idle start."""
    script = Script(p)
    for entries in (plans.throughput_plan(p), plans.raster_plan(12.5e3, p),
                    plans.raster_plan(6.25e3, p)):
        script.reset()
        script.load(entries)
        script.commit(admission.APPLIED)

    # One job beyond the limit, after the plan at the limit and from reset
    limit = {slot: 51 for slot in range(5)}
    beyond = dict(limit)
    beyond[0] = 52
    script.reset()
    script.load(plans.fill(plans.by_slot(limit, p), p))
    script.commit(admission.APPLIED)
    script.load(plans.fill(plans.by_slot(beyond, p), p))
    assert script.commit().reason == admission.REJECT_LOAD
    script.reset()
    script.load(plans.fill(plans.by_slot(beyond, p), p))
    script.commit()

    # Random shapes at the limit and one job beyond, on scattered channel numbers
    for _ in range(6):
        grower = Grower(rng, p)
        script.reset()
        count = grower.limit(admitted_by(script, False, True))
        script.load(grower.plan(count))
        script.commit(admission.APPLIED)
        if count < p.CHANNELS:
            script.load(grower.plan(count + 1))
            assert script.commit().reason == admission.REJECT_LOAD
    return script


def switch_full_test(p, rng):
    """The two plans of the description, under traffic and from idle starts."""
    first, second = plans.switch_pair(p)
    script = Script(p)
    script.ready(100)
    script.reset()
    script.load(second)
    script.commit(admission.APPLIED)
    script.reset()
    script.load(first)
    script.commit(admission.APPLIED)
    script.run(1)
    script.frames(1)
    script.load(second)
    outcome = script.commit()
    assert (outcome.reason, outcome.channel) == (admission.REJECT_LOAD, 32), outcome
    script.frames(1)
    script.run(0)
    script.commit(admission.APPLIED)
    return script


def random_full_test(commits, running):
    def make(p, rng):
        return random_sequences(p, rng, max(1, commits // 3), 3, running=running, frames=0)
    return make


def first_heavy_last(p):
    return plans.by_slot({p.SLOTS - 1: 4}, p) if p.CHANNELS <= 8 else \
        plans.by_slot({p.SLOTS - 2: 24, p.SLOTS - 1: 24}, p)


TESTS = {
    "formal": {
        "admission_fields": fields_test,
        "admission_running": running_test,
        **{f"random_{number}": traffic_test(range(RANDOM_SEEDS * (number - 1) + 1,
                                                  RANDOM_SEEDS * number + 1))
           for number in range(1, 12)},
        **{f"random_dense_{number}": traffic_test(range(100 + DENSE_SEEDS * (number - 1) + 1,
                                                        100 + DENSE_SEEDS * number + 1), dense=True)
           for number in range(1, 5)},
    },
    "formal_pool": {
        "admission_random_1": formal_random(20, 6, 0.0),
        "admission_random_2": formal_random(20, 6, 0.5),
        "admission_random_3": formal_random(20, 6, 0.8),
        "admission_random_4": formal_random(20, 6, 0.8),
        "admission_margin": margin_test(lambda p: {1: 4}, 8, FORMAL_POOL, FORMAL_MARGIN),
    },
    "full": {
        "admission_directed": directed_full_test,
        "admission_switch": switch_full_test,
        "admission_margin": margin_test(first_heavy_last, 1, frames=0),
        "admission_random_1": random_full_test(30, 0.0),
        "admission_random_2": random_full_test(12, 0.4),
    },
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--build", choices=sorted(TESTS), default="formal")
    parser.add_argument("--test", action="append")
    args = parser.parse_args()

    p = params.build("formal" if args.build.startswith("formal") else args.build)
    args.out.mkdir(parents=True, exist_ok=True)
    for index, (name, make) in enumerate(sorted(TESTS[args.build].items())):
        if args.test and name not in args.test:
            continue
        script = make(p, np.random.default_rng(1000 + index))
        (args.out / f"{name}.txt").write_text(script.text())
        print(f"{name}: {script.summary()}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
