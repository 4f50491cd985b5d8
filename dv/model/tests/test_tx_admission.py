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
    (plan([(s, 32) for s in range(64, 128)]), -1),
    (plan([(s, 32) for s in range(32, 96)]), -1),
    (plan([(s, 36) for s in range(0, 56)]), -1),
    (in_slots(range(5), 36), -1),
    (in_slots(range(8), 36), -1),
    (in_slots(range(9), 36), 8),
    (in_slots([0], 36) + in_slots(range(1, 5), 1, first=100), -1),
    (in_slots([0], 51) + in_slots(range(1, 5), 1, first=100), -1),
    (in_slots(range(5), 51), 4),
    (plan([(5, 64)]), -1),
    (in_slots(range(60, 64), 64), 63),
])
def test_worked_budgets(entries, step):
    outcome, _ = tx_admission.check(entries)
    assert outcome.step == step
    assert outcome.applied == (step < 0)
    if step >= 0:
        assert outcome.reason == tx_admission.REASON_LOAD


def test_switch_carries_the_queue_and_a_move_is_admitted():
    plan_a = in_slots(range(252, 256), 32) + in_slots([4], 1, first=200)
    outcome, state = tx_admission.check(plan_a)
    assert outcome.applied
    assert (state.engine, state.inverse, state.releases) == (9008, 10608, [0, 2288, 6448, 10608])
    plan_b = in_slots(range(0, 4), 32, first=300) + in_slots([4], 1, first=200)
    assert tx_admission.check(plan_b, plan_a, state, running=True)[0].applied
    moved = plan_b + [TxEntry(channel=0, subband=SUBBAND_OF_SLOT[0], rate_step=1 << 18)]
    assert tx_admission.check(moved, plan_a, state, running=True)[0].applied


def test_field_reasons_come_in_channel_then_field_order():
    entries = [TxEntry(channel=9, subband=3, rate_step=0x40001),
               TxEntry(channel=2000, mod=5, rate_step=0xFFFF)]
    outcome, _ = tx_admission.check(entries)
    assert (outcome.reason, outcome.channel) == (tx_admission.REASON_RATE_STEP, 9)
    outcome, _ = tx_admission.check(entries[1:])
    assert (outcome.reason, outcome.channel) == (tx_admission.REASON_MOD, 2000)
