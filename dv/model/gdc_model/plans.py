# =============================================================================
# plans.py : channel plans for admission and load tests
# =============================================================================

from dataclasses import replace

from .params import FULL
from .schedule import MOD_QPSK, Entry, rate_step, slot_of

BINS_PER_SUBBAND = 512


# -----------------------------------------------------------------------------
# Building blocks
# -----------------------------------------------------------------------------

def spread_offsets(count):
    """Bin offsets of count channels spaced evenly across one sub-band."""
    spacing = BINS_PER_SUBBAND // max(count, 1)
    first = -(count - 1) * spacing // 2
    return [first + spacing * k for k in range(count)]


def fill(counts, p=FULL, first_channel=0, profile=None, halfbands=0, symbol_rate=25000.0,
         numbers=None):
    """Entries for a {sub-band: count} map.

    Channels are numbered in sub-band order from first_channel, or taken in
    turn from numbers. Without a profile the 25 kbaud profiles 0 and 1 alternate.
    """
    entries = []
    index = 0
    for subband in sorted(counts):
        for k, offset in enumerate(spread_offsets(counts[subband])):
            channel = first_channel + index if numbers is None else int(numbers[index])
            entries.append(Entry(channel=channel, mod=MOD_QPSK, subband=subband, bin_offset=offset,
                                 fine_freq=(37 * channel) & 0xFFFF,
                                 profile=k % 2 if profile is None else profile,
                                 halfbands=halfbands, rate_step=rate_step(symbol_rate, halfbands, p)))
            index += 1
    assert max((e.channel for e in entries), default=0) < p.CHANNELS, "channels do not fit"
    return entries


def by_slot(counts, p=FULL):
    """{slot: count} to {sub-band: count}."""
    return {slot_of(slot, p): count for slot, count in counts.items()}


def counts_of(entries):
    """{sub-band: count} of the enabled entries."""
    counts = {}
    for entry in entries:
        if entry.enable:
            counts[entry.subband] = counts.get(entry.subband, 0) + 1
    return counts


# -----------------------------------------------------------------------------
# Directed plans
# -----------------------------------------------------------------------------

def raster_plan(spacing_hz, p=FULL):
    """Contiguous raster from sub-band 0 up, as many channels as the build holds."""
    per_subband = int(round(200e3 / spacing_hz))
    subbands = min(p.SUBBANDS, p.CHANNELS // per_subband)
    symbol_rate = 12500.0 if spacing_hz >= 12.5e3 else 6250.0
    profile = 2 if spacing_hz >= 12.5e3 else 4
    return fill({subband: per_subband for subband in range(subbands)}, p, profile=profile,
                halfbands=1 if spacing_hz >= 12.5e3 else 2, symbol_rate=symbol_rate)


def throughput_plan(p=FULL):
    """Eight 25 kbaud channels in every sub-band, channel 8s + k in sub-band s."""
    entries = []
    for subband in range(p.SUBBANDS):
        for k in range(8):
            offset = -224 + 64 * k + (subband * 5 + k * 3) % 17 - 8
            entries.append(Entry(channel=8 * subband + k, mod=MOD_QPSK, subband=subband,
                                 bin_offset=offset, fine_freq=0, profile=(subband + k) % 2,
                                 halfbands=0, rate_step=rate_step(25000.0, 0, p)))
    return entries[:p.CHANNELS]


def switch_pair(p=FULL, per_slot=32, run=4):
    """Two plans that load the last and then the first slots of the frame.

    Both keep one unchanged channel in slot run. The channels of the first
    plan move to the slots of the second.
    """
    last = fill(by_slot({p.SLOTS - run + k: per_slot for k in range(run)}, p), p)
    moved = fill(by_slot({k: per_slot for k in range(run)}, p), p)
    keeper = fill({slot_of(run, p): 1}, p, first_channel=run * per_slot)
    return last + keeper, moved + keeper


def disabled(entries):
    """The same channels, disabled, to clear them from the shadow table."""
    return [Entry(channel=entry.channel, enable=False, mod=0, subband=0, bin_offset=0,
                  fine_freq=0, profile=0, halfbands=0, rate_step=0) for entry in entries]


# -----------------------------------------------------------------------------
# Random plans
# -----------------------------------------------------------------------------

def random_counts(rng, p=FULL, scale=1.0):
    """Random {slot: count} with a background and one or two bursts of adjacent slots."""
    counts = {}
    background = int(rng.integers(0, 9))
    for slot in range(p.SLOTS):
        if rng.random() < 0.6:
            counts[slot] = int(rng.integers(0, background + 1))
    for _ in range(int(rng.integers(1, 3))):
        start = int(rng.integers(0, p.SLOTS))
        length = int(rng.integers(1, max(2, p.SLOTS // 8) + 1))
        height = int(rng.integers(8, 48))
        for k in range(length):
            slot = (start + k) % p.SLOTS
            counts[slot] = counts.get(slot, 0) + int(round(height * scale * rng.uniform(0.6, 1.0)))
    return {slot: count for slot, count in counts.items() if count > 0}


def trim(counts, p=FULL):
    """Cut the counts down, largest first, until they fit in the build's channels."""
    counts = dict(counts)
    while sum(counts.values()) > p.CHANNELS:
        slot = max(counts, key=lambda s: counts[s])
        counts[slot] -= 1
    return {slot: count for slot, count in counts.items() if count > 0}


# -----------------------------------------------------------------------------
# Plans of the top-level load tests
# -----------------------------------------------------------------------------

def grow(counts, slots, admitted, p=FULL):
    """Add channels to the slots in turn while the plan is admitted.

    Returns the last admitted {slot: count} and the first rejected one.
    """
    counts = dict(counts)
    turn = 0
    while sum(counts.values()) < p.CHANNELS:
        trial = dict(counts)
        slot = slots[turn % len(slots)]
        trial[slot] = trial.get(slot, 0) + 1
        if not admitted(trial):
            return counts, trial
        counts = trial
        turn += 1
    return counts, None


def limit_counts(p=FULL, background=6, burst=10):
    """Background in every slot and a burst across the frame boundary, grown to the limit."""
    from .admission import Admission

    def admitted(counts):
        plan = {e.channel: e for e in fill(by_slot(counts, p), p)}
        return Admission(p).check(plan)[0].applied

    slots = [(p.SLOTS - burst // 2 + k) % p.SLOTS for k in range(burst)]
    return grow({slot: background for slot in range(p.SLOTS)}, slots, admitted, p)


def limit_plan(p=FULL):
    return fill(by_slot(limit_counts(p)[0], p), p)


def dense_plan(p=FULL, slots=4):
    """Every channel in the first slots of the frame, as many in each."""
    return fill(by_slot({slot: p.CHANNELS // slots for slot in range(slots)}, p), p)


def rejected_change(p=FULL):
    """A running plan of one channel per sub-band, and added channels one beyond the limit.

    The added channels take numbers above the running ones, so the offending
    channel is the running channel of the overrunning sub-band.
    """
    from .admission import Admission

    plan = fill({subband: 1 for subband in range(p.SUBBANDS)}, p)
    model = Admission(p)
    assert model.commit({e.channel: e for e in plan}).applied
    slots = [(p.SLOTS - 4 + k) % p.SLOTS for k in range(8)]

    def added(counts):
        return fill(by_slot(counts, p), p, first_channel=len(plan))

    def admitted(counts):
        shadow = {e.channel: e for e in plan + added(counts)}
        return model.check(shadow, run=True)[0].applied

    _, beyond = grow({}, slots, admitted, p)
    return plan, added(beyond)


def fill_slots(counts, slots, admitted, most=None):
    """Add channels to each slot in turn until no slot takes one more."""
    counts = dict(counts)
    open_slots = list(slots)
    while open_slots:
        for slot in list(open_slots):
            trial = dict(counts)
            trial[slot] = trial.get(slot, 0) + 1
            if (most is None or trial[slot] <= most) and admitted(trial):
                counts = trial
            else:
                open_slots.remove(slot)
    return counts


def switch_limit(p=FULL):
    """Plan A of the switch pair, then a plan filled to the limit from its backlog.

    The second plan moves channels of A into the first slots of the frame and
    keeps A's channel in slot 4, so the margin applies.
    """
    from .admission import Admission

    first, _ = switch_pair(p)
    keeper = first[-1]
    model = Admission(p)
    assert model.commit({e.channel: e for e in first}).applied
    numbers = [channel for channel in range(p.CHANNELS) if channel != keeper.channel]

    def second_of(counts):
        return fill(by_slot(counts, p), p, numbers=numbers) + [keeper]

    def admitted(counts):
        if sum(counts.values()) > len(numbers):
            return False
        return model.check({e.channel: e for e in second_of(counts)}, run=True)[0].applied

    second = second_of(fill_slots({}, range(8), admitted, most=48))
    kept = {entry.channel for entry in second}
    change = second + disabled([entry for entry in first if entry.channel not in kept])
    return first, second, change


def switch_tight(p=FULL, moved=28):
    """A plan whose last walk ends just before the boundary, then the limit from idle.

    A holds moved channels in slot SLOTS - 3, as many as end their walk before
    the frame ends, so it carries no backlog and the next commit gets no
    margin. B is 51 channels in each of slots 0 to 4, where the moved channels
    come first in slot 0, and keeps A's channel in slot 4 as it is.
    """
    second = fill(by_slot({slot: 51 for slot in range(5)}, p), p)
    home = slot_of(p.SLOTS - 3, p)
    keeper = next(entry for entry in second if entry.subband == slot_of(4, p))
    first = [replace(entry, subband=home) for entry in second[:moved]] + [keeper]
    change = second
    return first, second, change
