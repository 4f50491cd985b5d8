#!/usr/bin/env python3
# =============================================================================
# vectors.py : placement and overlap-add stimulus with expected results
# =============================================================================

import argparse
import pathlib
import sys
from functools import lru_cache

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

from gdc_model import FULL as P                      # noqa: E402
from gdc_model import fft, fixed, params             # noqa: E402
from gdc_model import tx_spectrum                    # noqa: E402
from gdc_model.tx_params import TX                   # noqa: E402

T = params.load(path=pathlib.Path(__file__).resolve().parents[2] / "rtl" / "tx" / "gdc_tx_pkg.sv")

BINS = T.TX_SPEC_BINS
HALF = T.TX_SUB_HALF
CHAN_BINS = T.TX_JOB_POINTS
SLOT_PFB = T.TX_FRAME_PFB_FRAMES // P.SUBBANDS
FRAME_PFB = T.TX_FRAME_PFB_FRAMES
LEAD_PFB = 4 * SLOT_PFB
BRANCHES = 256


# =============================================================================
# Reference arithmetic (transmitter datapath, sections 6 to 9)
# =============================================================================

@lru_cache(maxsize=None)
def rev(value, bits):
    return int(fft.bit_reverse(value, bits))


@lru_cache(maxsize=None)
def block_start(subband):
    """First PFB frame of a sub-band's block within its frame."""
    return SLOT_PFB * rev(subband, int(np.log2(P.SUBBANDS)))


def place(spectrum, touched, x_re, x_im, offset, coefficients, frame):
    d = np.arange(CHAN_BINS)
    d = np.where(d < CHAN_BINS // 2, d, d - CHAN_BINS)
    weight = np.asarray(coefficients, dtype=np.int64)[d + CHAN_BINS // 2]
    c_re = fixed.rq(np.asarray(x_re, dtype=np.int64) * weight, T.TX_PLACE_SHIFT, T.TX_POOL_W)
    c_im = fixed.rq(np.asarray(x_im, dtype=np.int64) * weight, T.TX_PLACE_SHIFT, T.TX_POOL_W)
    if offset % 2 == 1 and frame % 2 == 1:
        c_re = fixed.neg(c_re, T.TX_POOL_W)
        c_im = fixed.neg(c_im, T.TX_POOL_W)
    q = (offset + d) % BINS
    spectrum[0][q] = np.where(touched[q], fixed.saturate(spectrum[0][q] + c_re, T.TX_POOL_W), c_re)
    spectrum[1][q] = np.where(touched[q], fixed.saturate(spectrum[1][q] + c_im, T.TX_POOL_W), c_im)
    touched[q] = True


def inverse(s_re, s_im):
    result = fft.fft(np.array(s_re), np.array(s_im), BINS, True, T.TX_FFT1024_W, T.TX_FFT1024_SHIFTS,
                     P.TWIDDLE_W, T.TX_SUB_W, T.TX_SUB_SHIFT, bool(T.TX_FFT_EVEN))
    return result.re.astype(np.int64), result.im.astype(np.int64)


# =============================================================================
# Scenario
# =============================================================================

class Job:
    def __init__(self, offset, profile, x_re, x_im):
        self.offset = offset
        self.profile = profile
        self.x_re = x_re
        self.x_im = x_im


class Block:
    def __init__(self, tick, subband, frame, jobs, gap, empty, late, aborted, before_run):
        self.tick = tick
        self.subband = subband
        self.frame = frame
        self.jobs = jobs
        self.gap = gap
        self.empty = empty
        self.late = late
        self.aborted = aborted
        self.before_run = before_run


class Segment:
    def __init__(self, start, ticks, reset_delay):
        self.start = start
        self.ticks = ticks
        self.reset_delay = reset_delay
        self.blocks = []


class Scenario:
    def __init__(self, rng, profiles):
        self.rng = rng
        self.profiles = profiles
        self.segments = []
        self.reads = 0

    def segment(self, ticks, start=0, reset_delay=0):
        self.segments.append(Segment(start, ticks, reset_delay))

    def bins(self, scale):
        top = (1 << (T.TX_CHAN_BIN_W - 1)) - 1
        if scale >= 1.0:
            pick = self.rng.choice([-top - 1, top], size=(2, CHAN_BINS))
            return pick[0].astype(np.int64), pick[1].astype(np.int64)
        values = np.round(self.rng.normal(0, scale * top, size=(2, CHAN_BINS)))
        values = np.clip(values, -top - 1, top).astype(np.int64)
        return values[0], values[1]

    def block(self, subband, frame, offsets, tick=None, gap=0, profiles=None, scale=0.02,
              late=False, aborted=False, before_run=False):
        """Jobs of block frame of subband, issued after tick (LEAD ahead unless given).

        A block before run is issued at tick -2, with run low and the timeline
        stopped, and the restart at the rise of run then clears it.
        """
        if before_run:
            tick = -2
        elif tick is None:
            tick = FRAME_PFB * frame + block_start(subband) - LEAD_PFB
            tick = max(tick, -1)
        jobs = []
        for k, offset in enumerate(offsets):
            profile = profiles[k] if profiles is not None else int(self.rng.integers(P.PROFILES))
            x_re, x_im = self.bins(scale)
            jobs.append(Job(int(offset), profile, x_re, x_im))
        self.segments[-1].blocks.append(Block(tick, subband, frame, jobs, gap, not jobs, late, aborted,
                                              before_run))


def random_profiles(rng, extreme=False):
    top = (1 << (T.TX_PROFILE_COEF_W - 1)) - 1
    table = rng.integers(-top - 1, top + 1, size=(P.PROFILES, CHAN_BINS))
    if extreme:
        table[0, :] = top
        table[1, :] = -top - 1
    table[2, :4] = [-top - 1, top, -1, 0]
    return table


def smooth_profiles():
    unity = 1 << T.TX_PLACE_SHIFT
    d = np.arange(CHAN_BINS) - CHAN_BINS // 2
    table = []
    for k in range(P.PROFILES):
        width = 20 + 5 * k
        table.append(np.round(unity * np.exp(-0.5 * (d / width) ** 2)).astype(np.int64))
    return np.array(table)


def scenario(name, rng):
    profiles = random_profiles(rng, extreme=(name == "saturation"))
    if name in ("overlap_add", "run_restart"):
        profiles = smooth_profiles()
    s = Scenario(rng, profiles)

    if name == "placement":
        # Odd and even offsets and frames, wrap past bin 0 and bin 1023
        s.segment(ticks=300)
        s.block(0, 0, [0, 1, -1, 63, -64, 511, -512, 7], gap=5)
        s.block(128, 0, [-511, 510, 3, -3], gap=40, profiles=[0, 1, 2, 3])
        s.block(64, 0, [100, 101, -200, -201, 64, -65], gap=1)
        s.block(32, 0, [2, 5, -9], gap=200)
        s.block(16, 0, [-60, 60, 61, -61, 1], gap=3, profiles=[4, 5, 6, 7, 4])
        s.block(96, 0, [], gap=0)
        s.block(8, 0, [400, -400, 401, -401, 255, -256, 0, 1], gap=0)
    elif name == "forwarding":
        # Back-to-back jobs whose windows meet within the pipeline
        s.segment(ticks=300)
        s.block(0, 0, [100, 95, 94, 97, 90, 91, 100, 99], gap=0)
        s.block(128, 0, [-1, -6, -3, -8, 0, -2, -7, -5], gap=0)
        s.block(64, 0, [500, 510, -512, -507, 505, 511, -510, 506], gap=0)
        s.block(32, 0, [10, 10, 11, 11, 12, 12, 13, 14], gap=0)
        s.block(160, 0, [40, 33, 38, 35, 36, 41, 34, 39], gap=0, profiles=[3] * 8)
        s.block(16, 0, [50, 48, 46, 43, 41, 40, 37, 36], gap=0)
        s.block(144, 0, [200, 198, 197, 195, 192, 191, 189, 186], gap=0)
        s.block(80, 0, [-300, -302, -305, -306, -309, -311, -312, -314], gap=0)
    elif name == "saturation":
        s.segment(ticks=200)
        s.block(0, 0, [5, 5, 5, 5], gap=0, profiles=[0, 0, 0, 0], scale=1.0)
        s.block(128, 1, [-3, -3, -2, -3], gap=2, profiles=[1, 1, 0, 1], scale=1.0, tick=-1)
        s.block(64, 0, [0, 1, 2, 3, 4, 5, 6, 7], gap=0, profiles=[0, 1, 0, 1, 0, 1, 0, 1], scale=0.6)
        s.block(32, 0, [20, 20, 20], gap=0, profiles=[0, 0, 0], scale=0.7)
    elif name == "overlap_add":
        # Blocks in consecutive frames, a flush by an empty job, and silence
        s.segment(ticks=1540)
        s.block(0, 0, [3, -40, 77], gap=10)
        s.block(128, 0, [-5, 9], gap=0)
        s.block(0, 1, [3, -40, 77, 150], gap=10)
        s.block(128, 1, [-5, 10, 200], gap=30)
        s.block(64, 1, [33], gap=0)
        s.block(0, 2, [])
        s.block(128, 2, [-5, 9], gap=0)
        s.block(64, 2, [])
        s.block(128, 3, [], tick=1530)
    elif name == "late_block":
        # Block 1 of sub-band 0 misses its first read, and block 2 adds no tail
        s.segment(ticks=1100)
        s.block(0, 0, [3, 8, -20], gap=0)
        s.block(128, 0, [100], gap=0)
        s.block(0, 1, [4, 8, -20], tick=FRAME_PFB + block_start(0), late=True)
        s.block(128, 1, [101], gap=0)
        s.block(64, 1, [-7, 7], tick=FRAME_PFB + block_start(64) + 1, late=True)
        s.block(0, 2, [5, 8, -20], gap=0)
        s.block(128, 2, [102], gap=0)
    elif name == "late_behind":
        # Frame 2 of sub-band 0 passes the inverse transform right behind the
        # late frame 1, beginning before frame 1 has ended, and adds no tail
        s.segment(ticks=1100)
        s.block(0, 0, [3, 8, -20], gap=0)
        s.block(0, 1, [4, 8, -20], tick=FRAME_PFB + block_start(0), late=True)
        s.block(0, 2, [5, 8, -20], tick=FRAME_PFB + block_start(0), gap=0)
        s.block(128, 2, [102], gap=0)
    elif name == "run_restart":
        # Tails and ready flags from before a restart never reach the output
        s.segment(ticks=40)
        s.block(0, 0, [10, 20], tick=-1)
        s.block(128, 0, [30], tick=-1)
        s.block(64, 0, [-30, 12], tick=-1)
        s.block(192, 0, [50, 51], tick=-1)
        s.block(32, 0, [60], tick=-1)
        s.block(1, 0, [15], tick=-1)
        s.segment(ticks=560, start=0)
        s.block(0, 0, [10, 20], tick=-1)
        s.block(64, 1, [-30], gap=0)
        s.block(0, 1, [11, 21], gap=3)
    elif name in ("reset_mid_job", "reset_mid_job_one"):
        # After the reset a block of deadline 0 ends before run rises, and
        # must be in time since no tick has come
        s.segment(ticks=40, reset_delay=1500)
        s.block(0, 0, [10, 20, 30], tick=-1)
        s.block(128, 0, [5], tick=-1)
        s.block(8, 0, [-9, 9, 100, -100, 3, 4, 5, 6], tick=39, gap=0, aborted=True)
        s.block(136, 0, [1, 2], tick=39, gap=0, aborted=True)
        s.segment(ticks=560, start=1)
        s.block(0, 0, [40, -50], before_run=True)
        s.block(0, 0, [10, 20, 30], tick=-1)
        s.block(8, 0, [-9, 9, 100, -100, 3, 4, 5, 6], gap=0)
        s.block(0, 1, [10, 22, 31], gap=0)
    elif name == "random_load":
        s.reads = 200
        s.segment(ticks=560)
        order = [int(rev(b, int(np.log2(P.SUBBANDS)))) for b in range(P.SUBBANDS)]
        for b in range(4, P.SUBBANDS):
            subband = order[b]
            count = int(rng.integers(0, 7))
            offsets = rng.integers(-512, 512, size=count)
            s.block(subband, 0, offsets, gap=int(rng.choice([0, 0, 1, 7])))
        for b in range(0, 20):
            subband = order[b]
            count = int(rng.integers(1, 5))
            s.block(subband, 1, rng.integers(-512, 512, size=count), gap=0)
    else:
        raise ValueError(name)
    return s


# =============================================================================
# Expected results
# =============================================================================

def reference(s):
    """Independent reference of the blocks, from the datapath arithmetic alone."""
    spectra = []
    bank = []
    for segment in s.segments:
        tails = {}
        ready = {}
        for block in sorted(segment.blocks, key=lambda b: b.tick):
            s_re = np.zeros(BINS, dtype=np.int64)
            s_im = np.zeros(BINS, dtype=np.int64)
            touched = np.zeros(BINS, dtype=bool)
            for job in block.jobs:
                place((s_re, s_im), touched, job.x_re, job.x_im, job.offset,
                      s.profiles[job.profile], block.frame)
            spectra.append((s_re, s_im))
            if block.aborted or block.before_run:
                continue
            y_re, y_im = inverse(s_re, s_im)
            tail = tails.get(block.subband)
            if block.late:
                tails[block.subband] = None
                continue
            if tail is not None:
                z_re = fixed.saturate(y_re[:HALF] + tail[0], T.TX_SUB_W)
                z_im = fixed.saturate(y_im[:HALF] + tail[1], T.TX_SUB_W)
            else:
                z_re, z_im = y_re[:HALF], y_im[:HALF]
            ready[(block.subband, block.frame)] = (z_re, z_im)
            tails[block.subband] = None if block.empty else (y_re[HALF:], y_im[HALF:])
        samples = []
        for p in range(segment.ticks):
            for branch in range(min(BRANCHES, P.SUBBANDS)):
                start = block_start(branch)
                if p < start:
                    continue
                n, j = (p - start) // HALF, (p - start) % HALF
                z = ready.get((branch, n))
                if z is None:
                    continue
                re, im = int(z[0][j]), int(z[1][j])
                if branch % 2 == 1 and p % 2 == 1:
                    re, im = int(fixed.neg(re, T.TX_SUB_W)), int(fixed.neg(im, T.TX_SUB_W))
                if re or im:
                    samples.append((p, branch, re, im))
        bank.append(samples)
    return spectra, bank


def expected(s):
    """Inverse inputs per block, bank samples and events per segment, from the model."""
    spectra = []
    bank = []
    events = []
    for segment in s.segments:
        tails = {}
        ready = {}
        seg_events = []
        for block in sorted(segment.blocks, key=lambda b: b.tick):
            spectrum = None
            if not block.empty:
                spectrum = tx_spectrum.Spectrum.empty(TX)
                for job in block.jobs:
                    tx_spectrum.place(spectrum, job.x_re, job.x_im, job.offset,
                                      s.profiles[job.profile], block.frame, TX)
            if spectrum is None:
                s_re = s_im = np.zeros(BINS, dtype=np.int64)
            else:
                s_re, s_im = spectrum.bins()
            spectra.append((block, [int(v) for v in s_re], [int(v) for v in s_im]))
            if block.aborted or block.before_run:
                continue
            tail = tails.get(block.subband, tx_spectrum.Tail.invalid(TX))
            if block.late:
                tails[block.subband] = tx_spectrum.Tail.invalid(TX)
                seg_events.append((block.subband, block.frame))
                continue
            z_re, z_im, tails[block.subband] = tx_spectrum.inverse_job(spectrum, tail, TX)
            ready[(block.subband, block.frame)] = (z_re, z_im)
        samples = []
        for p in range(segment.ticks):
            re, im = tx_spectrum.subband_samples(p, ready, TX)
            for branch in np.nonzero((re != 0) | (im != 0))[0]:
                samples.append((p, int(branch), int(re[branch]), int(im[branch])))
        bank.append(samples)
        events.append(seg_events)

    # The model and the independent reference must agree
    ref_spectra, ref_bank = reference(s)
    for (block, s_re, s_im), (r_re, r_im) in zip(spectra, ref_spectra):
        assert list(r_re) == s_re and list(r_im) == s_im, "placement differs from the reference"
    assert ref_bank == bank, "sub-band samples differ from the reference"
    return spectra, bank, events


def write_test(out, name, seed):
    rng = np.random.default_rng(seed)
    s = scenario(name, rng)
    spectra, bank, events = expected(s)

    lines = [str(s.reads)]
    lines += [" ".join(str(int(v)) for v in row) for row in s.profiles]
    lines.append(str(len(s.segments)))
    for segment in s.segments:
        lines.append(f"{segment.start} {segment.ticks} {segment.reset_delay} {len(segment.blocks)}")
        for block in sorted(segment.blocks, key=lambda b: b.tick):
            lines.append(f"{block.tick} {block.subband} {block.frame} {int(block.empty)} "
                         f"{len(block.jobs)} {block.gap} {int(block.aborted)}")
            for job in block.jobs:
                lines.append(f"{job.offset} {job.profile} {int(rng.integers(P.CHANNELS))}")
                lines += [f"{int(a)} {int(b)}" for a, b in zip(job.x_re, job.x_im)]
    (out / f"{name}.stim").write_text("\n".join(lines) + "\n")

    lines = [str(len(spectra))]
    for block, s_re, s_im in spectra:
        lines.append(f"{block.subband} {block.frame} {int(block.empty)} {int(block.aborted)}")
        lines += [f"{a} {b}" for a, b in zip(s_re, s_im)]
    for samples, seg_events in zip(bank, events):
        lines.append(f"{len(samples)} {len(seg_events)}")
        lines += [f"{p} {b} {re} {im}" for p, b, re, im in samples]
        lines += [f"{sub} {frame}" for sub, frame in seg_events]
    (out / f"{name}.exp").write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for line in pathlib.Path(__file__).with_name("tests.txt").read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            write_test(out, words[0], int(words[1]))


if __name__ == "__main__":
    main()
