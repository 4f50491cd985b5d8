# =============================================================================
# tx_bank.py : bit-exact synthesis bank
# =============================================================================

from dataclasses import dataclass

import numpy as np

from . import fixed
from .fft import fft
from .tx_params import TX, UNITY_SCALE
from .tx_spectrum import rounded


@dataclass
class BankOutput:
    re: np.ndarray
    im: np.ndarray
    clip: np.ndarray


class Bank:
    """History of the last 24 transform outputs with valid bits.

    Follows the Transmitter Datapath Arithmetic, section 10.
    """

    def __init__(self, prototype, scale=UNITY_SCALE, p=TX):
        self.p = p
        self.prototype = fixed.as_int(prototype)
        assert self.prototype.shape == (p.TX_PFB_TAPS,)
        self.scale = int(scale)
        # Reset clears no RAM, so invalid entries hold garbage that must never be read
        rng = np.random.default_rng(0xB4A)
        top = 1 << (p.TX_HIST_W - 1)
        self.history_re = rng.integers(-top, top, (p.TX_HISTORY, p.TX_BRANCHES))
        self.history_im = rng.integers(-top, top, (p.TX_HISTORY, p.TX_BRANCHES))
        self.valid = np.zeros(p.TX_HISTORY, dtype=bool)
        self.frames = 0

    def transform(self, sub_re, sub_im):
        """256-point inverse transform V_P of one PFB frame's sub-band samples."""
        p = self.p
        result = fft(sub_re, sub_im, p.TX_BRANCHES, True, p.TX_FFT256_W, p.TX_FFT256_SHIFTS,
                     p.TWIDDLE_W, p.TX_HIST_W, p.TX_HIST_SHIFT, bool(p.TX_FFT_EVEN))
        return result.re, result.im

    def frame(self, sub_re, sub_im):
        """128 output samples of the next PFB frame with their clip flags."""
        p = self.p
        v_re, v_im = self.transform(sub_re, sub_im)
        row = self.frames % p.TX_HISTORY
        self.history_re[row], self.history_im[row] = v_re, v_im
        self.valid[row] = True
        self.frames += 1
        return self.outputs(row)

    def outputs(self, newest):
        p = self.p
        r = np.arange(p.TX_PFB_FRAME)
        acc_re = np.zeros(p.TX_PFB_FRAME, dtype=np.int64)
        acc_im = np.zeros(p.TX_PFB_FRAME, dtype=np.int64)
        for t in range(p.TX_HISTORY):
            row = (newest - t) % p.TX_HISTORY
            if not self.valid[row]:
                continue
            tap = r + p.TX_PFB_FRAME * t
            coef = self.prototype[tap]
            acc_re += coef * self.history_re[row][tap % p.TX_BRANCHES]
            acc_im += coef * self.history_im[row][tap % p.TX_BRANCHES]
        return scale_outputs(acc_re, acc_im, self.scale, p)


def scale_outputs(acc_re, acc_im, scale, p=TX):
    """Bank sums to output samples and clip flags.

    Follows the Transmitter Datapath Arithmetic, section 10.
    """
    clip = np.zeros(len(acc_re), dtype=bool)
    parts = []
    for acc in (acc_re, acc_im):
        w = rounded(acc, p.TX_BANK_SHIFT)
        clip |= w != fixed.saturate(w, p.TX_BANK_W)
        w = fixed.saturate(w, p.TX_BANK_W)
        out = rounded(w * int(scale), p.TX_SCALE_SHIFT)
        clip |= out != fixed.saturate(out, p.TX_OUT_W)
        parts.append(fixed.saturate(out, p.TX_OUT_W))
    return BankOutput(parts[0], parts[1], clip)


def synthesize(sub_re, sub_im, prototype, scale=UNITY_SCALE, p=TX):
    """Bank output of PFB frames 0, 1, ... from RUN at once, one row of sub_re per frame.

    Same bits as Bank.frame over the rows (Transmitter Datapath Arithmetic, section 10).
    """
    acc_re, acc_im = bank_sums(sub_re, sub_im, prototype, p)
    return scale_outputs(acc_re, acc_im, scale, p)


def bank_sums(sub_re, sub_im, prototype, p=TX):
    """Bank sums of every output sample before OUT_SCALE, for synthesize."""
    sub_re, sub_im = fixed.as_int(sub_re), fixed.as_int(sub_im)
    frames = sub_re.shape[0]
    result = fft(sub_re, sub_im, p.TX_BRANCHES, True, p.TX_FFT256_W, p.TX_FFT256_SHIFTS,
                 p.TWIDDLE_W, p.TX_HIST_W, p.TX_HIST_SHIFT, bool(p.TX_FFT_EVEN))
    prototype = fixed.as_int(prototype)
    r = np.arange(p.TX_PFB_FRAME)
    acc_re = np.zeros((frames, p.TX_PFB_FRAME), dtype=np.int64)
    acc_im = np.zeros((frames, p.TX_PFB_FRAME), dtype=np.int64)
    for t in range(min(p.TX_HISTORY, frames)):
        tap = r + p.TX_PFB_FRAME * t
        coef = prototype[tap]
        acc_re[t:] += coef * result.re[:frames - t][:, tap % p.TX_BRANCHES]
        acc_im[t:] += coef * result.im[:frames - t][:, tap % p.TX_BRANCHES]
    return acc_re.ravel(), acc_im.ravel()
