# =============================================================================
# pool.py : spectrum pool and forward-job drops at a given source rate
# =============================================================================

from dataclasses import dataclass

from .admission import rev
from .params import FULL


@dataclass(frozen=True)
class PoolTiming:
    """Pool times in clocks, from the slot start unless stated."""
    claim:   int    # first output of the forward job takes a buffer
    ready:   int    # first bin read of a walk that finds the engine idle
    job:     int    # window of one channel job
    release: int    # release after the end of the walk's last window


# Full and reduced builds, from the scheduler specification, section 4.4.4
NOMINAL = PoolTiming(claim=1058, ready=2101, job=128, release=0)


@dataclass(frozen=True)
class Tolerance:
    """Spread around the nominal times that every decision must survive."""
    claim:   int = 32
    ready:   int = 32
    job:     int = 1
    release: int = 32


class Undecided(Exception):
    """A claim whose outcome the tolerance leaves open."""


@dataclass(frozen=True)
class Claim:
    frame: int
    slot: int
    subband: int
    dropped: bool
    margin: int       # clocks by which the outcome holds at the worst corner


class _Queue:
    def __init__(self, pool):
        self.releases = [float("-inf")] * pool
        self.free = float("-inf")

    def walk(self, ready, count, job, release):
        start = max(ready, self.free)
        self.free = start + count * job
        self.releases = self.releases[1:] + [self.free + release]


def claims(counts, frames, slot_clocks, p=FULL, timing=NOMINAL, tolerance=Tolerance(), pool=None):
    """Outcome of every forward job of frames 0 .. frames-1 after an idle start.

    counts is {sub-band: channels}. Slot k of the run starts at k * slot_clocks,
    which a source of one sample per slot_clocks / (SLOT_PFB_FRAMES *
    PFB_DECIMATION) clocks gives. Two queues run side by side, one with every
    time early and one with every time late, and a claim must find the pool
    full, or a buffer free, in both.
    """
    pool = p.SPEC_POOL if pool is None else pool
    early = _Queue(pool)
    late = _Queue(pool)
    outcome = []
    for frame in range(frames):
        for slot in range(p.SLOTS):
            subband = rev(slot, p.SUBBAND_W)
            count = counts.get(subband, 0)
            if count == 0:
                continue
            start = (frame * p.SLOTS + slot) * slot_clocks
            claim_early = start + timing.claim - tolerance.claim
            claim_late = start + timing.claim + tolerance.claim
            if early.releases[0] > claim_late:
                dropped, margin = True, early.releases[0] - claim_late
            elif late.releases[0] <= claim_early:
                dropped, margin = False, claim_early - late.releases[0]
            else:
                raise Undecided(f"claim of slot {slot} in frame {frame}: held until "
                                f"{early.releases[0]:.0f} to {late.releases[0]:.0f}, claim at "
                                f"{claim_early:.0f} to {claim_late:.0f}")
            outcome.append(Claim(frame, slot, subband, dropped, margin))
            if dropped:
                continue
            early.walk(start + timing.ready - tolerance.ready, count,
                       timing.job - tolerance.job, timing.release - tolerance.release)
            late.walk(start + timing.ready + tolerance.ready, count,
                      timing.job + tolerance.job, timing.release + tolerance.release)
    return outcome


def slot_clocks_of(period, p=FULL):
    """Slot length in clocks for a mean sample period in clocks."""
    return p.SLOT_PFB_FRAMES * p.PFB_DECIMATION * period
