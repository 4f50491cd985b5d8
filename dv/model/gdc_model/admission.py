# =============================================================================
# admission.py : commit admission, field and load checks
# =============================================================================

from dataclasses import dataclass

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
# Admission of a commit
# -----------------------------------------------------------------------------

def load_check(active, plan, p=FULL):
    return None


class Admission:
    """Outcome of each commit, with the active plan that the next commit switches from."""

    def __init__(self, p=FULL):
        self.p = p
        self.active = None

    def reset(self):
        self.active = None

    def check(self, plan):
        return field_check(plan, self.p) or load_check(self.active, plan, self.p) or APPLIED

    def commit(self, plan):
        outcome = self.check(plan)
        if outcome.applied:
            self.active = dict(plan)
        return outcome
