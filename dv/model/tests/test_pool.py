# =============================================================================
# test_pool.py : unit tests of the pool model and dropped forward jobs
# =============================================================================

import pytest

from gdc_model import plans, pool
from gdc_model.params import FULL
from gdc_model.schedule import Epoch, schedule


def test_limit_plan_keeps_the_pool_at_the_nominal_rate():
    counts = plans.by_slot({slot: 51 for slot in range(5)}, FULL)
    outcome = pool.claims(counts, 2, pool.slot_clocks_of(7.5), tolerance=pool.Tolerance(0, 0, 0, 0))
    assert len(outcome) == 10
    assert not any(claim.dropped for claim in outcome)


def test_fast_source_drops_the_fifth_spectrum():
    counts = plans.by_slot({slot: 51 for slot in range(5)}, FULL)
    outcome = pool.claims(counts, 2, pool.slot_clocks_of(6.1))
    assert [(claim.frame, claim.slot) for claim in outcome if claim.dropped] == [(0, 4), (1, 4)]


def test_close_claim_is_undecided():
    counts = plans.by_slot({slot: 51 for slot in range(5)}, FULL)
    with pytest.raises(pool.Undecided):
        pool.claims(counts, 1, pool.slot_clocks_of(7.5))


def test_dropped_job_carries_the_restart():
    entries = plans.fill({3: 2, 9: 1}, FULL)
    plan = {entry.channel: entry for entry in entries}
    jobs = schedule([Epoch(0, plan)], 2, FULL, dropped={(0, 3)})
    # Sub-band 9 sits in slot 144, ahead of sub-band 3 in slot 192
    assert [(job.frame, job.channel, job.restart) for job in jobs] == [
        (0, 2, True), (1, 2, False), (1, 0, True), (1, 1, True)]
