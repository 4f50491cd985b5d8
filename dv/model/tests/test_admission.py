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


# -----------------------------------------------------------------------------
# Load check
# -----------------------------------------------------------------------------

SPEC_CONSTANTS = {
    "full":    (1916, 1046, 2126, 129, 0, 48),
    "reduced": (15328, 1046, 2126, 129, 0, 21),
    "formal":  (22, 12, 32, 2, 16, 11),
}


def test_constants_match_the_table():
    for name, values in SPEC_CONSTANTS.items():
        p = params.build(name)
        found = (p.ADMIT_SLOT_CLOCKS, p.ADMIT_CLAIM_CLOCKS, p.ADMIT_READY_CLOCKS,
                 p.ADMIT_JOB_CLOCKS, p.ADMIT_WALK_CLOCKS, p.RETRY_MARGIN_H)
        assert found == values, name
        assert p.SPEC_POOL == 4


def slots(counts):
    return as_plan(plans.fill(plans.by_slot(counts, FULL), FULL))


def test_examples_of_the_description():
    for entries in (plans.throughput_plan(FULL), plans.raster_plan(12.5e3, FULL),
                    plans.raster_plan(6.25e3, FULL)):
        assert Admission(FULL).commit(as_plan(entries)).applied
    assert Admission(FULL).commit(slots({slot: 51 for slot in range(5)})).applied

    heavy = {slot: 51 for slot in range(5)}
    heavy[0] = 52
    outcome, result = Admission(FULL).check(slots(heavy))
    assert (outcome.reason, result.overrun_step, result.overrun_subband) == (REJECT_LOAD, 4, 32)
    assert outcome.channel == min(ch for ch, e in slots(heavy).items() if e.subband == 32)


def test_switch_pair():
    first, second = (as_plan(entries) for entries in plans.switch_pair(FULL))
    model = Admission(FULL)
    assert model.commit(first, run=True).applied
    assert model.carried == (0, 2718, 6846, 10974)
    outcome, result = model.check(second, run=True)
    assert (outcome.reason, result.overrun_step, result.overrun_subband) == (REJECT_LOAD, 2, 64)
    assert outcome.channel == min(ch for ch, e in second.items() if e.subband == 64)
    assert model.check(second, run=True, margin=False)[0] == outcome
    assert model.check(second, run=False)[0].applied
    assert Admission(FULL).commit(second, run=True).applied

    # A rejection leaves the carried state, so the same commit is rejected again
    assert not model.commit(second, run=True).applied
    assert model.carried == (0, 2718, 6846, 10974)


def test_margin_only_with_a_move():
    formal = params.build("formal")
    model = Admission(formal, pool=1, margin=30)
    first = as_plan(plans.fill({1: 4}, formal))
    assert model.commit(first).applied and model.carried == (12,)
    moved = as_plan(plans.fill({0: 1, 1: 1}, formal))
    assert admission.moves_a_channel(model.active, moved)
    assert not model.check(moved, run=True)[0].applied
    assert model.check(moved, run=True, margin=False)[0].applied

    # The same counts with no channel moved carry no margin
    kept = as_plan(plans.fill({1: 1}, formal) + plans.fill({0: 1}, formal, numbers=[4]))
    assert not admission.moves_a_channel(model.active, kept)
    assert model.check(kept, run=True)[0].applied


def test_carried_state_is_cut_to_the_frame():
    model = Admission(FULL)
    model.commit(slots({slot: 51 for slot in range(5)}))
    assert model.carried == (0, 0, 0, 0)
    model.commit(slots({FULL.SLOTS - 1: 40}))
    frame = FULL.SLOTS * FULL.ADMIT_SLOT_CLOCKS
    expected = (FULL.SLOTS - 1) * FULL.ADMIT_SLOT_CLOCKS + FULL.ADMIT_READY_CLOCKS + 40 * 129 - frame
    assert model.carried == (0, 0, 0, expected)
    model.reset()
    assert model.carried == (0, 0, 0, 0) and model.active is None
