# =============================================================================
# tx_params.py : transmitter constants and channel entries
# =============================================================================

from dataclasses import dataclass, replace
from types import SimpleNamespace

from .params import FULL

# -----------------------------------------------------------------------------
# Word lengths
# -----------------------------------------------------------------------------

# Values of the word-length table in the transmitter datapath arithmetic
WIDTHS = dict(
    TX_POINT_W          = 13,
    TX_PULSE_W          = 16,
    TX_SHAPE_SHIFT      = 11,
    TX_MOD_W            = 18,
    TX_GAIN_W           = 16,
    TX_GAIN_SHIFT       = 14,
    TX_MIX_SHIFT        = 17,
    TX_FFT128_W         = 24,
    TX_FFT128_SHIFTS    = 0b0000000,
    TX_CHAN_BIN_W       = 24,
    TX_CHAN_BIN_SHIFT   = 0,
    TX_PROFILE_COEF_W   = 16,
    TX_PLACE_SHIFT      = 12,
    TX_POOL_W           = 26,
    TX_FFT1024_W        = 28,
    TX_FFT1024_SHIFTS   = 0b0001111111,
    TX_SUB_W            = 19,
    TX_SUB_SHIFT        = 3,
    TX_FFT256_W         = 24,
    TX_FFT256_SHIFTS    = 0b11100000,
    TX_HIST_W           = 20,
    TX_HIST_SHIFT       = 0,
    TX_PFB_COEF_W       = 14,
    TX_BANK_SHIFT       = 10,
    TX_BANK_W           = 27,
    TX_SCALE_W          = 16,
    TX_SCALE_SHIFT      = 15,
    TX_OUT_W            = 16,
    TX_FFT_EVEN         = 1,
)

# Field widths and the time base
STRUCTURE = dict(
    TX_SEQUENCE_W       = 16,
    TX_SYMBOL_INDEX_W   = 20,
    TX_TIMING_FRAC_W    = 19,
    TX_TIMING_W         = 39,
    TX_GENERATION_W     = 4,
    TX_UNDERRUN_W       = 16,
    TX_JOB_FIRST        = 32,
    TX_JOB_SAMPLES      = 64,
    TX_BLOCK_SYMBOLS    = 16,
    TX_WINDOW_BLOCKS    = 8,
    TX_FETCH_BLOCKS     = 4,
    TX_REQUEST_FIFO     = 512,
    TX_LEAD             = 16,
    TX_PULSE_PHASES     = 64,
    TX_PULSE_SPAN       = 8,
    TX_PULSE_ENTRIES    = 512,
    TX_PROFILES         = 8,
    TX_PROFILE_BINS     = 128,
    TX_SPEC_BINS        = 1024,
    TX_SUB_HALF         = 512,
    TX_BRANCHES         = 256,
    TX_PFB_FRAME        = 128,
    TX_PFB_TAPS         = 3072,
    TX_HISTORY          = 24,
    TX_SLOTS            = 256,
    TX_SLOT_PFB_FRAMES  = 2,
    TX_FRAME_PFB_FRAMES = 512,
    SUBBANDS            = 256,
    CHANNELS            = 2048,
)

# Shared with the receiver
SHARED = dict(
    TWIDDLE_W       = FULL.TWIDDLE_W,
    FINE_FREQ_W     = FULL.FINE_FREQ_W,
    FINE_FREQ_SHIFT = FULL.FINE_FREQ_SHIFT,
    NCO_PHASE_W     = FULL.NCO_PHASE_W,
    SINCOS_W        = FULL.SINCOS_W,
    FRAME_NUMBER_W  = FULL.FRAME_NUMBER_W,
)


# The lead is 32 PFB frames, and never less than 2 slots
LEAD_PFB_FRAMES = 32


def make(**overrides):
    """Constants with overrides. A build with fewer sub-bands has as many, longer slots."""
    values = {**WIDTHS, **STRUCTURE, **SHARED}
    unknown = set(overrides) - set(values)
    assert not unknown, unknown
    values.update(overrides)
    if "SUBBANDS" in overrides:
        values["TX_SLOTS"] = values["SUBBANDS"]
        values["TX_SLOT_PFB_FRAMES"] = values["TX_FRAME_PFB_FRAMES"] // values["SUBBANDS"]
        if "TX_LEAD" not in overrides:
            values["TX_LEAD"] = max(2, LEAD_PFB_FRAMES // values["TX_SLOT_PFB_FRAMES"])
    return SimpleNamespace(**values)


TX = make()

# -----------------------------------------------------------------------------
# Channel entries
# -----------------------------------------------------------------------------

MOD_BPSK, MOD_QPSK, MOD_8PSK, MOD_PI4QPSK, MOD_DQPSK = range(5)

UNITY_GAIN  = 1 << 14
# The bank output keeps TX_SCALE_SHIFT - 12 bits below the output LSB
UNITY_SCALE = 1 << 12


@dataclass(frozen=True)
class TxEntry:
    channel:    int
    enable:     bool = True
    mod:        int = MOD_QPSK
    subband:    int = 0
    bin_offset: int = 0
    fine_freq:  int = 0
    profile:    int = 0
    gain:       int = UNITY_GAIN
    rate_step:  int = 1 << 18

    def words(self):
        """CHAN_DATA0, CHAN_DATA1 and CHAN_DATA2 of the entry."""
        data0 = (int(self.enable) | (self.mod & 0x7) << 4 | (self.subband & 0xFF) << 8
                 | (self.bin_offset & 0x3FF) << 16 | (self.profile & 0x7) << 28)
        data1 = (self.fine_freq & 0xFFFF) | (self.gain & 0xFFFF) << 16
        data2 = self.rate_step & 0xFFFFF
        return data0, data1, data2

    def key(self):
        return replace(self, channel=0)

    def restarts(self, old):
        """A commit restarts the channel when it enables it or changes MOD or RATE_STEP."""
        return self.enable and (old is None or not old.enable or old.mod != self.mod
                                or old.rate_step != self.rate_step)


def rate_step(symbol_rate, p=TX):
    """RATE_STEP for a symbol rate, symbols per 50 ksample/s sample."""
    return int(round(symbol_rate / 50e3 * (1 << p.TX_TIMING_FRAC_W)))
