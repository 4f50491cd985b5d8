# =============================================================================
# tx_admission.py : field and load checks of a transmit commit
# =============================================================================

from dataclasses import dataclass, field
from types import SimpleNamespace

from .tx_params import MOD_DQPSK, TX
from .tx_spectrum import subband_slot

# -----------------------------------------------------------------------------
# Queue constants of the full build
# -----------------------------------------------------------------------------

# TS and TD take the consumer's fastest sustained pace of 958 clocks per PFB
# frame, with a lead of 32 PFB frames less 2,935 and 32 clocks
LOAD = SimpleNamespace(
    TS = 1916,
    TD = 27689,
    TR = 32,
    TJ = 130,
    TW = 0,
    TP = 576,
    TI = 1024,
    TO = 1088,
    P  = 4,
    H  = 6,
)

RATE_STEP_MIN = 0x10000
RATE_STEP_MAX = 0x40000

REASON_SUBBAND   = 1
REASON_PROFILE   = 2
REASON_MOD       = 4
REASON_LOAD      = 5
REASON_RATE_STEP = 6


@dataclass
class State:
    engine:   int = 0
    inverse:  int = 0
    releases: list = field(default_factory=lambda: [0] * LOAD.P)


@dataclass
class Outcome:
    applied: bool
    reason:  int = 0
    channel: int = 0
    step:    int = -1


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

def field_reason(entry, p=TX):
    if entry.subband >= p.SUBBANDS:
        return REASON_SUBBAND
    if entry.profile >= p.TX_PROFILES:
        return REASON_PROFILE
    if entry.mod > MOD_DQPSK:
        return REASON_MOD
    if not RATE_STEP_MIN <= entry.rate_step <= RATE_STEP_MAX:
        return REASON_RATE_STEP
    return 0


def load_laps(counts, state, active=(), load=LOAD, p=TX):
    """Step of the first missed deadline, or -1, and the state after each lap.

    active holds the sub-bands with channels in the active plan, whose empty
    steps of the first lap charge an empty inverse job for their tail.
    """
    engine, inverse, releases = state.engine, state.inverse, list(state.releases)
    laps = []
    for step in range(2 * p.TX_SLOTS):
        t = step * load.TS
        subband = next(s for s in range(p.SUBBANDS) if subband_slot(s, p) == step % p.TX_SLOTS)
        n = counts.get(subband, 0)
        if n > 0:
            walk = max(t + load.TR, engine, releases[0])
            end = walk + n * load.TJ + load.TW
            engine = end
            start = max(end + load.TP, inverse)
            inverse = start + load.TI
            releases = releases[1:] + [inverse]
            if inverse + load.TO > t + load.TD:
                return step, subband, laps
        elif step < p.TX_SLOTS and subband in active:
            inverse = max(t + load.TR, inverse) + load.TI
        if step % p.TX_SLOTS == p.TX_SLOTS - 1:
            laps.append((engine, inverse, list(releases)))
    return -1, -1, laps


def carried(laps, load=LOAD, p=TX):
    frame = p.TX_SLOTS * load.TS
    (e1, i1, r1), (e2, i2, r2) = laps
    keep = lambda x1, x2: max(0, x1 - frame, x2 - 2 * frame)
    return State(keep(e1, e2), keep(i1, i2), [keep(a, b) for a, b in zip(r1, r2)])


def check(plan, active=None, state=None, running=False, load=LOAD, p=TX):
    """Outcome of a commit of plan (every entry of the table) and the carried state."""
    enabled = sorted((e for e in plan if e.enable), key=lambda e: e.channel)
    for entry in enabled:
        reason = field_reason(entry, p)
        if reason:
            return Outcome(False, reason, entry.channel), state

    counts = {}
    for entry in enabled:
        counts[entry.subband] = counts.get(entry.subband, 0) + 1
    start = State() if not running or state is None else State(state.engine, state.inverse,
                                                                list(state.releases))
    subbands = set()
    if running and active is not None:
        before = {e.channel: e.subband for e in active if e.enable}
        subbands = set(before.values())
        if any(e.channel in before and before[e.channel] != e.subband for e in enabled):
            start.engine += load.H * load.TJ
    step, subband, laps = load_laps(counts, start, subbands, load, p)
    if step >= 0:
        channel = min(e.channel for e in enabled if e.subband == subband)
        return Outcome(False, REASON_LOAD, channel, step), state
    return Outcome(True), carried(laps, load, p)
