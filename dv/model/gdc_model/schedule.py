# =============================================================================
# schedule.py : channel plans, job issue and the end-to-end record model
# =============================================================================

from dataclasses import dataclass, field, replace

from . import front
from .condition import ConditionState, condition_job
from .fft import bit_reverse
from .params import FULL
from .symbol import LoopConfig, SymbolState, symbol_job

MOD_BPSK, MOD_QPSK, MOD_8PSK, MOD_PI4QPSK, MOD_DQPSK = range(5)


# -----------------------------------------------------------------------------
# Channel entries and plans
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class Entry:
    channel:    int
    enable:     bool = True
    mod:        int = MOD_QPSK
    subband:    int = 0
    bin_offset: int = 0
    fine_freq:  int = 0
    profile:    int = 0
    halfbands:  int = 0
    rate_step:  int = 1 << 19

    def words(self):
        """CHAN_DATA0, CHAN_DATA1 and CHAN_DATA2 of the entry."""
        data0 = (int(self.enable) | (self.mod & 0x7) << 4 | (self.subband & 0xFF) << 8
                 | (self.bin_offset & 0x3FF) << 16)
        data1 = (self.fine_freq & 0xFFFF) | (self.profile & 0x7) << 16 | (self.halfbands & 0x3) << 20
        data2 = self.rate_step & 0xFFFFF
        return data0, data1, data2

    def key(self):
        return replace(self, channel=0)


DISABLED = Entry(channel=0, enable=False, mod=0, subband=0, bin_offset=0, fine_freq=0,
                 profile=0, halfbands=0, rate_step=0)


def rate_step(symbol_rate, halfbands, p=FULL):
    """Timing step for a symbol rate after the given number of half-bands."""
    sample_rate = 50e3 / (1 << halfbands)
    return int(round(2.0 * symbol_rate / sample_rate * (1 << p.RATE_STEP_FRAC)))


@dataclass
class Epoch:
    """A plan and the first frame n at which it is active."""
    frame: int
    entries: dict = field(default_factory=dict)   # channel -> Entry

    def enabled(self):
        return [self.entries[ch] for ch in sorted(self.entries) if self.entries[ch].enable]


# -----------------------------------------------------------------------------
# Job issue
# -----------------------------------------------------------------------------

@dataclass
class ScheduledJob:
    frame: int          # frame n from the end of priming
    slot: int
    entry: Entry
    restart: bool

    @property
    def channel(self):
        return self.entry.channel


def slot_of(subband, p=FULL):
    return int(bit_reverse(subband, p.SUBBAND_W))


def epoch_of(epochs, frame):
    active = None
    for epoch in sorted(epochs, key=lambda e: e.frame):
        if epoch.frame <= frame:
            active = epoch
    return active


def schedule(epochs, frames, p=FULL, dropped=()):
    """Channel jobs of frames 0 .. frames-1 after RUN, in issue order.

    RUN goes to 1 before frame 0, so every channel enabled in the plan of
    frame 0 restarts, and every later activation restarts its changed channels.
    dropped holds the (frame, sub-band) of forward jobs lost to a pool overrun.
    Their channels get no job in that frame and keep an owed restart for the
    next one.
    """
    pending = set()
    previous = {}
    jobs = []
    ordered = sorted(epochs, key=lambda e: e.frame)
    for frame in range(frames):
        epoch = epoch_of(ordered, frame)
        if epoch is not None and epoch.frame == frame:
            for ch in set(previous) | set(epoch.entries):
                old = previous.get(ch, DISABLED).key()
                new = epoch.entries.get(ch, DISABLED).key()
                if old != new:
                    pending.add(ch)
            previous = dict(epoch.entries)
        if frame == 0 and epoch is not None:
            pending |= {entry.channel for entry in epoch.enabled()}
        if epoch is None:
            continue
        by_subband = {}
        for entry in epoch.enabled():
            assert 0 <= entry.subband < p.SUBBANDS, entry
            by_subband.setdefault(entry.subband, []).append(entry)
        for slot in range(p.SLOTS):
            if (frame, slot_of(slot, p)) in dropped:
                continue
            for entry in by_subband.get(slot_of(slot, p), []):
                jobs.append(ScheduledJob(frame, slot, entry, entry.channel in pending))
                pending.discard(entry.channel)
    return jobs


def input_samples(frames, p=FULL):
    """Input length that covers every job of frames 0 .. frames-1 and starts none after.

    The input stops half a slot after the last slot starts, so the next
    frame's slot 0 cannot start whichever edge of the PFB frame the slot
    timer uses.
    """
    first = front.first_frame(p)
    end = first + p.FRAME_PFB_FRAMES * frames - p.SLOT_PFB_FRAMES // 2
    return p.PFB_DECIMATION * end


# -----------------------------------------------------------------------------
# End to end
# -----------------------------------------------------------------------------

@dataclass
class Result:
    jobs: list            # ScheduledJob with y, mf and cond samples attached
    records: dict         # channel -> [Record]
    status: dict          # channel -> (STATUS_DATA0, STATUS_DATA1)


def matched_filter(x_re, x_im, jobs, coef, profiles, p=FULL):
    """Attach the 128 matched-filter outputs y[t] to every scheduled job."""
    chain = front.Chain(p)
    by_frame_plan = {}
    for job in jobs:
        by_frame_plan.setdefault(job.frame, []).append(job)
    for frame, members in by_frame_plan.items():
        plan = [front.Channel(job.channel, job.entry.subband, job.entry.bin_offset,
                              job.entry.profile) for job in members]
        outputs = front.matched_filter_jobs(x_re, x_im, plan, [frame], coef, profiles, chain)
        lookup = {out.channel: out for out in outputs}
        for job in members:
            out = lookup[job.channel]
            job.y_re, job.y_im = out.y_re, out.y_im
            job.mf_re, job.mf_im = out.mf_re, out.mf_im


def records(x_re, x_im, epochs, frames, coef, profiles, cfg=LoopConfig(), p=FULL,
            overload=False, dropped=()):
    """Per-channel records of frames 0 .. frames-1 of a run, from its input samples.

    overload is the flag of every job, or a function of the scheduled job that
    gives it. Every job keeps its flag, its status words and its lock flags
    before and after.
    """
    jobs = schedule(epochs, frames, p, dropped)
    matched_filter(x_re, x_im, jobs, coef, profiles, p)

    conditioning = {}
    loops = {}
    result = {}
    for job in jobs:
        entry = job.entry
        cond = conditioning.setdefault(job.channel, ConditionState())
        loop = loops.setdefault(job.channel, SymbolState())
        v_re, v_im = condition_job(cond, job.mf_re, job.mf_im, entry.fine_freq,
                                   entry.halfbands, job.restart, p)
        job.cond_re, job.cond_im = v_re, v_im
        samples = list(zip((int(v) for v in v_re), (int(v) for v in v_im)))
        job.overload = bool(overload(job) if callable(overload) else overload)
        before = (0, 0) if job.restart else (loop.timing_lock, loop.carrier_lock)
        out = symbol_job(loop, samples, job.channel, entry.rate_step, job.overload,
                         job.restart, cfg, p, entry.mod)
        job.records = out
        job.status = loop.status_words()
        job.locks = (before, (loop.timing_lock, loop.carrier_lock))
        result.setdefault(job.channel, []).extend(out)
    status = {ch: loops[ch].status_words() for ch in loops}

    # A channel disabled in the plan of the last frame reads 0
    last = epoch_of(epochs, frames - 1)
    enabled = {entry.channel for entry in last.enabled()} if last is not None else set()
    for ch in status:
        if ch not in enabled:
            status[ch] = (0, 0)
    return Result(jobs, result, status)


def frame_number(frame, p=FULL):
    return frame % (1 << p.FRAME_NUMBER_W)

