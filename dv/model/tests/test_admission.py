# =============================================================================
# test_admission.py : unit tests of the admission model
# =============================================================================

from dataclasses import replace

from gdc_model import admission, params, plans
from gdc_model.admission import (REJECT_HALFBANDS, REJECT_LOAD, REJECT_MOD, REJECT_SUBBAND,
                                 Admission)
from gdc_model.params import FULL


def as_plan(entries):
    return {entry.channel: entry for entry in entries}


# -----------------------------------------------------------------------------
# Field check
# -----------------------------------------------------------------------------

def test_field_order_within_an_entry():
    formal = params.build("formal")
    base = plans.fill({0: 2}, formal)
    worst = replace(base[1], subband=formal.SUBBANDS, halfbands=3, mod=7)
    outcome = admission.field_check(as_plan([base[0], worst]), formal)
    assert (outcome.reason, outcome.channel) == (REJECT_SUBBAND, 1)
    outcome = admission.field_check(as_plan([base[0], replace(worst, subband=0)]), formal)
    assert outcome.reason == REJECT_HALFBANDS
    outcome = admission.field_check(as_plan([base[0], replace(base[1], mod=5)]), formal)
    assert outcome.reason == REJECT_MOD


def test_field_channel_order_and_disabled():
    base = plans.fill({0: 4}, FULL)
    entries = [base[0], replace(base[1], enable=False, halfbands=3), replace(base[2], mod=6),
               replace(base[3], halfbands=3)]
    outcome = admission.field_check(as_plan(entries), FULL)
    assert (outcome.reason, outcome.channel) == (REJECT_MOD, 2)


def test_reduced_build_subband_range():
    reduced = params.build("reduced")
    entry = plans.fill({0: 1}, reduced)[0]
    assert admission.field_check(as_plan([replace(entry, subband=31)]), reduced) is None
    outcome = admission.field_check(as_plan([replace(entry, subband=32)]), reduced)
    assert outcome.reason == REJECT_SUBBAND


def test_rejection_keeps_the_active_plan():
    model = Admission(FULL)
    good = as_plan(plans.throughput_plan(FULL))
    assert model.commit(good).applied
    bad = dict(good)
    bad[5] = replace(bad[5], halfbands=3)
    assert not model.commit(bad).applied
    assert model.active == good
