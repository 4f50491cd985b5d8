# =============================================================================
# admission.py : commit admission, field and load checks
# =============================================================================

from dataclasses import dataclass
from functools import lru_cache

from .params import FULL

REJECT_NONE, REJECT_SUBBAND, REJECT_PROFILE, REJECT_HALFBANDS, REJECT_MOD, REJECT_LOAD = range(6)

MOD_LAST = 4
HALFBANDS_MAX = 2


@dataclass(frozen=True)
class Outcome:
    applied: bool
    reason: int = REJECT_NONE
    channel: int = 0


APPLIED = Outcome(True)


# -----------------------------------------------------------------------------
# Field check
# -----------------------------------------------------------------------------

def field_reason(entry, p=FULL):
    """Reason of the first failing field of an enabled entry, or 0."""
    if entry.subband >= p.SUBBANDS:
        return REJECT_SUBBAND
    if entry.profile >= p.PROFILES:
        return REJECT_PROFILE
    if entry.halfbands > HALFBANDS_MAX:
        return REJECT_HALFBANDS
    if entry.mod > MOD_LAST:
        return REJECT_MOD
    return REJECT_NONE


def field_check(plan, p=FULL):
    """First failing enabled entry in channel order, or None."""
    for channel in sorted(plan):
        entry = plan[channel]
        if not entry.enable:
            continue
        reason = field_reason(entry, p)
        if reason != REJECT_NONE:
            return Outcome(False, reason, channel)
    return None


# -----------------------------------------------------------------------------
# Load check
# -----------------------------------------------------------------------------

# The load check of a plan reverses every slot number twice, and the
# transmit scheduler's vectors run it about 100,000 times
@lru_cache(maxsize=None)
def rev(value, width):
    return int(format(value, f"0{width}b")[::-1], 2) if width else 0


def subband_counts(plan):
    counts = {}
    for entry in plan.values():
        if entry.enable:
            counts[entry.subband] = counts.get(entry.subband, 0) + 1
    return counts


def moves_a_channel(active, plan):
    """A channel enabled in both plans with two different sub-bands."""
    if not active:
        return False
    for channel, entry in plan.items():
        old = active.get(channel)
        if entry.enable and old is not None and old.enable and old.subband != entry.subband:
            return True
    return False


@dataclass(frozen=True)
class LoadResult:
    overrun_step: int        # first overrunning step, or -1
    overrun_subband: int
    lap_one: tuple           # r after step SLOTS - 1
    lap_two: tuple           # r after step 2 * SLOTS - 1


def run_queue(counts, start, engine_free, p=FULL, pool=None):
    """Queue of the new plan twice around the frame from a start state."""
    pool = p.SPEC_POOL if pool is None else pool
    releases = list(start)
    assert len(releases) == pool
    free = engine_free
    lap_one = None
    width = p.SUBBAND_W
    for step in range(2 * p.SLOTS):
        slot = step % p.SLOTS
        start_time = step * p.ADMIT_SLOT_CLOCKS
        subband = rev(slot, width)
        count = counts.get(subband, 0)
        if count > 0:
            claim = start_time + p.ADMIT_CLAIM_CLOCKS
            if releases[0] > claim:
                return LoadResult(step, subband, None, None)
            walk = max(start_time + p.ADMIT_READY_CLOCKS, free)
            finish = walk + count * p.ADMIT_JOB_CLOCKS + p.ADMIT_WALK_CLOCKS
            free = finish
            releases = releases[1:] + [finish]
        if step == p.SLOTS - 1:
            lap_one = tuple(releases)
    return LoadResult(-1, -1, lap_one, tuple(releases))


def carried(result, p=FULL):
    frame = p.SLOTS * p.ADMIT_SLOT_CLOCKS
    return tuple(max(0, u - frame, v - 2 * frame) for u, v in zip(result.lap_one, result.lap_two))


# -----------------------------------------------------------------------------
# Admission of a commit
# -----------------------------------------------------------------------------

class Admission:
    """Outcome of each commit, with the active plan and the carried queue state.

    The pool and the margin default to the package values and can be set as
    the scheduler's parameters can.
    """

    def __init__(self, p=FULL, pool=None, margin=None):
        self.p = p
        self.pool = p.SPEC_POOL if pool is None else pool
        self.margin = p.RETRY_MARGIN_H if margin is None else margin
        self.reset()

    def reset(self):
        self.active = None
        self.carried = (0,) * self.pool

    def start_state(self, plan, run, margin=True):
        if not run:
            return (0,) * self.pool, 0
        moved = margin and moves_a_channel(self.active, plan) and self.carried[-1] > 0
        return self.carried, self.carried[-1] + int(moved) * self.margin * self.p.ADMIT_JOB_CLOCKS

    def check(self, plan, run=False, margin=True):
        """Outcome and queue result of a commit of plan (channel -> Entry)."""
        failed = field_check(plan, self.p)
        if failed:
            return failed, None
        start, free = self.start_state(plan, run, margin)
        result = run_queue(subband_counts(plan), start, free, self.p, self.pool)
        if result.overrun_step >= 0:
            channel = min(ch for ch, entry in plan.items()
                          if entry.enable and entry.subband == result.overrun_subband)
            return Outcome(False, REJECT_LOAD, channel), result
        return APPLIED, result

    def commit(self, plan, run=False):
        outcome, result = self.check(plan, run)
        if outcome.applied:
            self.active = dict(plan)
            self.carried = carried(result, self.p)
        return outcome
