# =============================================================================
# test_tx_admission.py : transmit load check against its worked budgets
# =============================================================================

import pytest

from gdc_model import tx_admission
from gdc_model.tx_params import TxEntry
from gdc_model.tx_spectrum import subband_slot

SUBBAND_OF_SLOT = {subband_slot(s): s for s in range(256)}


def plan(counts, first=0):
    entries, channel = [], first
    for subband, count in counts:
        for _ in range(count):
            entries.append(TxEntry(channel=channel, subband=subband, rate_step=1 << 18))
            channel += 1
    return entries


def in_slots(slots, count, first=0):
    return plan([(SUBBAND_OF_SLOT[u], count) for u in slots], first)


@pytest.mark.parametrize("entries, step", [
    (plan([(s, 8) for s in range(256)]), -1),
    (plan([(s, 16) for s in range(64, 192)]), -1),
    (plan([(s, 32) for s in range(64, 128)]), 2),
    (plan([(s, 11) for s in range(256)]), -1),
    (in_slots([0], 26), -1),
    (in_slots([0], 27), 0),
    (in_slots(range(60, 64), 40), 60),
])
def test_worked_budgets(entries, step):
    outcome, _ = tx_admission.check(entries)
    assert outcome.step == step
    assert outcome.applied == (step < 0)
    if step >= 0:
        assert outcome.reason == tx_admission.REASON_LOAD


def test_switch_carries_the_queue_and_a_move_adds_the_margin():
    plan_a = in_slots(range(252, 256), 13)
    outcome, state = tx_admission.check(plan_a)
    assert outcome.applied
    assert (state.engine, state.inverse, state.releases) == (648, 2248, [0, 0, 558, 2248])
    plan_b = in_slots(range(0, 4), 13, first=100)
    assert tx_admission.check(plan_b, plan_a, state, running=True)[0].applied
    moved = plan_b + [TxEntry(channel=0, subband=SUBBAND_OF_SLOT[0], rate_step=1 << 18)]
    rest = [e for e in plan_a if e.channel != 0]
    outcome, _ = tx_admission.check(moved + rest, plan_a, state, running=True)
    assert not outcome.applied and outcome.step == 2


def test_field_reasons_come_in_channel_then_field_order():
    entries = [TxEntry(channel=9, subband=3, rate_step=0x40001),
               TxEntry(channel=2000, mod=5, rate_step=0xFFFF)]
    outcome, _ = tx_admission.check(entries)
    assert (outcome.reason, outcome.channel) == (tx_admission.REASON_RATE_STEP, 9)
    outcome, _ = tx_admission.check(entries[1:])
    assert (outcome.reason, outcome.channel) == (tx_admission.REASON_MOD, 2000)
