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
from gdc_model.schedule import DISABLED, Entry  # noqa: E402


# -----------------------------------------------------------------------------
# Script writer
# -----------------------------------------------------------------------------

class Script:
    """Commands for the testbench, with the outcome of each commit from the model."""

    def __init__(self, p):
        self.p = p
        self.model = admission.Admission(p)
        self.lines = []
        self.shadow = {}
        self.outcomes = []

    def reset(self):
        self.lines.append("reset")
        self.shadow = {}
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
            if entry is None:
                if channel in self.shadow:
                    self.write(Entry(channel=channel, enable=False, mod=0, subband=0, bin_offset=0,
                                     fine_freq=0, profile=0, halfbands=0, rate_step=0))
                    del self.shadow[channel]
            else:
                self.write(entry)

    def commit(self):
        outcome = self.model.commit(dict(self.shadow))
        self.lines.append(f"commit {int(outcome.applied)} {outcome.reason} {outcome.channel}")
        self.outcomes.append(outcome)
        return outcome

    def run(self, value):
        self.lines.append(f"run {int(value)}")

    def frames(self, count):
        self.lines.append(f"frames {count}")

    def text(self):
        return "\n".join(self.lines) + "\n"

    def summary(self):
        applied = sum(o.applied for o in self.outcomes)
        reasons = {}
        for outcome in self.outcomes:
            if not outcome.applied:
                reasons[outcome.reason] = reasons.get(outcome.reason, 0) + 1
        return f"{len(self.outcomes)} commits, {applied} applied, rejected by reason {reasons}"


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

def random_entry(rng, channel, p, subbands=None):
    subband = int(rng.integers(0, p.SUBBANDS)) if subbands is None else int(rng.choice(subbands))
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


def fields_test(p, rng):
    """Field checks: channel order, field order, disabled entries ignored."""
    script = Script(p)
    script.reset()
    base = [random_entry(rng, channel, p) for channel in range(p.CHANNELS)]
    script.load(base)
    script.commit()

    # One failing field at a time, then all three on one entry
    last = p.CHANNELS - 1
    for fields in ({"subband": p.SUBBANDS}, {"subband": 255}, {"halfbands": 3}, {"mod": 5},
                   {"mod": 7}, {"mod": 6, "halfbands": 3}, {"halfbands": 3, "subband": p.SUBBANDS},
                   {"mod": 7, "halfbands": 3, "subband": 200}):
        script.load(base[:last] + [replace(base[last], **fields)])
        script.commit()

    # The lowest failing channel is reported, whatever its reason
    script.load([replace(base[0], halfbands=3)] + base[1:last] + [replace(base[last], subband=255)])
    script.commit()
    script.load(base[:2] + [replace(base[2], mod=5)] + base[3:5] + [replace(base[5], subband=p.SUBBANDS)]
                + base[6:])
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


TESTS = {
    "full": {},
    "formal": {"admission_fields": fields_test},
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--build", choices=("formal", "full"), default="formal")
    parser.add_argument("--test", action="append")
    args = parser.parse_args()

    p = params.build(args.build)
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
