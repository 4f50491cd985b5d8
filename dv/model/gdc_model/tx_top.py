# =============================================================================
# tx_top.py : transaction model of the whole transmitter
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import fixed
from .tx_bank import synthesize
from .tx_modulator import ChannelState, Descriptor, modulator_job
from .tx_params import TX, UNITY_SCALE
from .tx_spectrum import (Spectrum, Tail, channel_spectrum, inverse_job, place,
                          subband_slot)

# Drop reason of a block that a job end passes after it arrived in the job's flight
DROP_WINDOW = 2


# -----------------------------------------------------------------------------
# Inputs and results
# -----------------------------------------------------------------------------

@dataclass
class Epoch:
    """A plan and the issue frame from which it applies."""
    frame: int
    entries: list


@dataclass
class Request:
    channel:    int
    generation: int
    sequence:   int
    frame:      int      # issue frame of the job that posted it
    pfb_frame:  int      # PFB frame at which that job's issue slot starts


@dataclass
class JobRecord:
    channel:    int
    frame:      int
    subband:    int
    restart:    bool
    base:       int
    present:    tuple
    advance:    int
    events:     list
    underruns:  int
    generation: int = 0
    level:      int = 0
    pfb_frame:  int = 0
    late_drops: int = 0


@dataclass
class TxResult:
    re: np.ndarray
    im: np.ndarray
    clip: np.ndarray
    requests: list = field(default_factory=list)
    jobs: list = field(default_factory=list)
    events: list = field(default_factory=list)
    blocks: dict = field(default_factory=dict)
    saturations: int = 0


class Host:
    """Answers every request with the supplied block after a delay in channel jobs.

    blocks maps a channel to {sequence: Block}. A block requested at the end
    of a channel's job J is in the queue from job J + delay on. late maps
    (channel, sequence) to extra jobs of delay, or None for a block that is
    never sent. release maps (channel, sequence) to the PFB frame from which
    jobs that issue see the block, for a record that the host holds back.

    stall = (end, answer) is a host that takes no request before PFB frame
    end, so at most TX_REQUEST_FIFO requests wait and the rest wait for the
    channel's next job. A request posted before end is seen from PFB frame
    answer on.

    during maps (channel, sequence) to the issue frame of the channel's job
    in whose flight the record arrives, after the job has taken its window.
    That job and the ones before it see the block absent.
    """

    def __init__(self, blocks, delay=1, late=None, release=None, stall=None, during=None):
        self.blocks = blocks
        self.delay = delay
        self.late = late or {}
        self.release = dict(release or {})
        self.stall = stall
        self.during = dict(during or {})

    def stalled(self, pfb):
        return self.stall is not None and pfb < self.stall[0]

    def visible(self, channel, sequence, pfb, frame=None):
        if frame is not None and frame <= self.during.get((channel, sequence), -1):
            return False
        return pfb >= self.release.get((channel, sequence), pfb)

    def arrival(self, channel, sequence, job):
        if sequence not in self.blocks.get(channel, {}):
            return None
        extra = self.late.get((channel, sequence), 0)
        if extra is None:
            return None
        return job + self.delay + extra


@dataclass
class InputState:
    base:         int = 0
    generation:   int = 0
    next_request: int = 0
    jobs:         int = 0
    arrivals:     dict = field(default_factory=dict)


# -----------------------------------------------------------------------------
# Time base
# -----------------------------------------------------------------------------

def issue_pfb_frame(frame, slot, p=TX):
    """PFB frame at which issue slot u of issue frame n starts."""
    return p.TX_FRAME_PFB_FRAMES * frame + p.TX_SLOT_PFB_FRAMES * (slot - p.TX_LEAD)


def first_read(subband, frame, p=TX):
    return p.TX_FRAME_PFB_FRAMES * frame + p.TX_SLOT_PFB_FRAMES * subband_slot(subband, p)


def issue_order(p=TX):
    """Sub-bands in issue slot order."""
    return sorted(range(p.SUBBANDS), key=lambda s: subband_slot(s, p))


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------

class Transmitter:
    """Bit-exact transmitter from CTRL.RUN going to 1.

    epochs lists the plans by the issue frame from which they apply. The plan
    of frame 0 is the one committed before RUN, and every channel enabled in
    it restarts at its first job. A later plan restarts a channel that it
    enables or whose modulation or rate step it changes, and any other change
    applies from the plan's first job with the queue and context kept.
    dropped holds (sub-band, frame) of blocks whose inverse job is taken as
    late.
    """

    def __init__(self, epochs, profiles, pulse, prototype, host, scale=UNITY_SCALE,
                 dropped=(), p=TX):
        self.p = p
        self.epochs = sorted(epochs, key=lambda epoch: epoch.frame)
        self.profiles = np.asarray(profiles)
        self.pulse = np.asarray(pulse)
        self.prototype = np.asarray(prototype)
        self.host = host
        self.scale = scale
        self.dropped = set(dropped)
        self.waiting = 0

    def plan_of(self, frame):
        active = None
        for epoch in self.epochs:
            if epoch.frame <= frame:
                active = epoch
        return {} if active is None else {e.channel: e for e in active.entries if e.enable}

    def run(self, pfb_frames):
        p = self.p
        frames = (pfb_frames - 1) // p.TX_FRAME_PFB_FRAMES + 1
        result = TxResult(None, None, None)
        states, inputs = {}, {}
        tails = {s: self.new_tail() for s in range(p.SUBBANDS)}
        pending = set()
        previous_plan = {}
        busy = {s: False for s in range(p.SUBBANDS)}

        for frame in range(frames):
            plan = self.plan_of(frame)
            if frame == 0:
                pending |= set(plan)
            else:
                for channel in plan:
                    if plan[channel].restarts(previous_plan.get(channel)):
                        pending.add(channel)
            previous_plan = plan
            lists = {}
            for channel in sorted(plan):
                lists.setdefault(plan[channel].subband, []).append(plan[channel])

            for subband in issue_order(p):
                slot = subband_slot(subband, p)
                if frame == 0 and slot < p.TX_LEAD:
                    continue
                entries = lists.get(subband, [])
                pfb = issue_pfb_frame(frame, slot, p)
                if not entries and not busy[subband]:
                    continue

                # Channel jobs
                spectrum = self.new_spectrum() if entries else None
                work = []
                for entry in entries:
                    restart = entry.channel in pending
                    pending.discard(entry.channel)
                    job = self._channel_job(entry, frame, restart, states, inputs, pfb, result)
                    work.append((entry, job))
                if spectrum is not None:
                    self.accumulate_block(spectrum, work, frame)

                # Inverse job
                busy[subband] = bool(entries)
                if spectrum is not None:
                    result.saturations += spectrum.saturations
                z_re, z_im, tail = self.inverse(spectrum, tails[subband])
                if (subband, frame) in self.dropped:
                    tail.valid = False
                    tails[subband] = tail
                    result.events.append((pfb, "subband_overrun", subband, frame))
                    continue
                tails[subband] = tail
                result.blocks[(subband, frame)] = (z_re, z_im)

        result.re, result.im, result.clip = self.output(result.blocks, pfb_frames)
        return result

    # Arithmetic of the stages, which the twin replaces

    def new_tail(self):
        return Tail.invalid(self.p)

    def new_spectrum(self):
        return Spectrum.empty(self.p)

    def modulate(self, state, desc, base, blocks):
        return modulator_job(state, desc, base, blocks, self.pulse, self.p)

    def accumulate_block(self, spectrum, work, frame):
        """Place the jobs of one block in issue order. The forward transforms
        of the block run as one batch, which gives the same bits."""
        u_re = np.stack([job.re for _, job in work])
        u_im = np.stack([job.im for _, job in work])
        x_re, x_im = channel_spectrum(u_re, u_im, self.p)
        for (entry, _), row_re, row_im in zip(work, x_re, x_im):
            place(spectrum, row_re, row_im, entry.bin_offset, self.profiles[entry.profile], frame,
                  self.p)

    def inverse(self, spectrum, tail):
        return inverse_job(spectrum, tail, self.p)

    def output(self, blocks, pfb_frames):
        sub_re, sub_im = self.subband_stream(blocks, pfb_frames)
        out = synthesize(sub_re, sub_im, self.prototype, self.scale, self.p)
        return out.re, out.im, out.clip

    def _channel_job(self, entry, frame, restart, states, inputs, pfb, result):
        p = self.p
        channel = entry.channel
        modulus = 1 << p.TX_SEQUENCE_W
        unit = inputs.setdefault(channel, InputState())
        state = states.get(channel, ChannelState())

        # Restart in the input unit
        if restart:
            unit.generation = (unit.generation + 1) % (1 << p.TX_GENERATION_W)
            unit.base = unit.next_request
            unit.arrivals = {}

        # Fetch
        blocks = []
        for index in range(p.TX_FETCH_BLOCKS):
            sequence = unit.base + index
            present = self._present(unit, channel, sequence, pfb, frame)
            blocks.append(self.host.blocks[channel][sequence % modulus] if present else None)

        desc = Descriptor(entry.mod, entry.rate_step, entry.gain, entry.fine_freq, restart,
                          frame % (1 << p.FRAME_NUMBER_W))
        job = self.modulate(state, desc, unit.base % modulus, blocks)
        states[channel] = job.state
        record = JobRecord(channel, frame, entry.subband, restart, unit.base % modulus,
                           tuple(b is not None for b in blocks), job.advance, list(job.events),
                           job.underruns, unit.generation, 0, pfb)
        result.jobs.append(record)
        for event in job.events:
            result.events.append((pfb, event, channel, frame))

        # Window. A record that arrived in this job's flight and that the
        # job's end passes is dropped for the window and counted.
        for q in range(unit.base, unit.base + job.advance):
            if (self.host.during.get((channel, q % modulus)) == frame
                    and q in unit.arrivals and unit.arrivals[q] <= unit.jobs):
                record.late_drops += 1
                result.events.append((pfb, "record_drop", channel | DROP_WINDOW << 12, frame))
        unit.base += job.advance
        unit.next_request = max(unit.next_request, unit.base)
        unit.arrivals = {q: t for q, t in unit.arrivals.items() if q >= unit.base}
        record.level = sum(self._present(unit, channel, q, pfb)
                           for q in range(unit.base, unit.base + p.TX_WINDOW_BLOCKS))

        # Requests, as many as the FIFO has room for
        stalled = self.host.stalled(pfb)
        if not stalled:
            self.waiting = 0
        while (unit.next_request <= unit.base + p.TX_WINDOW_BLOCKS - 1
               and self.waiting < p.TX_REQUEST_FIFO):
            sequence = unit.next_request
            result.requests.append(Request(channel, unit.generation, sequence % modulus,
                                           frame, pfb))
            arrival = self.host.arrival(channel, sequence % modulus, unit.jobs)
            if arrival is not None:
                unit.arrivals[sequence] = arrival
            if stalled:
                self.waiting += 1
                key = (channel, sequence % modulus)
                self.host.release[key] = max(self.host.release.get(key, 0), self.host.stall[1])
            unit.next_request += 1
        unit.jobs += 1
        return job

    def _present(self, unit, channel, sequence, pfb, frame=None):
        arrival = unit.arrivals.get(sequence)
        return (arrival is not None and arrival <= unit.jobs
                and self.host.visible(channel, sequence % (1 << self.p.TX_SEQUENCE_W), pfb, frame))

    def subband_stream(self, blocks, pfb_frames):
        """Sub-band samples of PFB frames 0 .. pfb_frames-1 with the odd rotation."""
        p = self.p
        re = np.zeros((pfb_frames, p.TX_BRANCHES), dtype=np.int64)
        im = np.zeros((pfb_frames, p.TX_BRANCHES), dtype=np.int64)
        for (subband, frame), (z_re, z_im) in blocks.items():
            first = first_read(subband, frame, p)
            rows = first + np.arange(p.TX_SUB_HALF)
            keep = (rows >= 0) & (rows < pfb_frames)
            re[rows[keep], subband] = z_re[keep]
            im[rows[keep], subband] = z_im[keep]
        odd = np.ix_(np.arange(pfb_frames) % 2 == 1, np.arange(p.TX_BRANCHES) % 2 == 1)
        re[odd] = fixed.neg(re[odd], p.TX_SUB_W)
        im[odd] = fixed.neg(im[odd], p.TX_SUB_W)
        return re, im


def simulate(plan, profiles, pulse, prototype, blocks, pfb_frames, scale=UNITY_SCALE,
             delay=1, late=None, changes=(), dropped=(), release=None, stall=None, during=None,
             p=TX):
    """Output of the first pfb_frames PFB frames for a plan committed before RUN.

    changes lists (issue frame, entries) of later plans.
    """
    epochs = [Epoch(0, list(plan))] + [Epoch(frame, list(entries)) for frame, entries in changes]
    host = Host(blocks, delay, late, release, stall, during)
    model = Transmitter(epochs, profiles, pulse, prototype, host, scale, dropped, p)
    return model.run(pfb_frames)
