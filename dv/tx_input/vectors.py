#!/usr/bin/env python3
# =============================================================================
# vectors.py : window advance cases from the modulator model
# =============================================================================

import argparse
from pathlib import Path

import numpy as np

from gdc_model.tx_modulator import Block, ChannelState, Descriptor, modulator_job
from gdc_model.tx_params import MOD_QPSK, TX, UNITY_GAIN

CASES = 400


def random_case(rng):
    one = 1 << TX.TX_TIMING_FRAC_W
    timing_mod = 1 << TX.TX_TIMING_W
    base = int(rng.integers(0, 1 << TX.TX_SEQUENCE_W))
    running = bool(rng.integers(0, 4) != 0)
    restart = bool(rng.integers(0, 8) == 0)

    # A running channel's time lies 3 to 19 symbols past its base
    relative = int(rng.integers(3 * one, 19 * one))
    timing = (16 * base * one + relative) % timing_mod
    rate = int(rng.integers(one >> 3, (one >> 1) + 1))

    present = int(rng.integers(0, 16))
    end_of_burst = int(rng.integers(0, 16)) if rng.integers(0, 2) else 0
    blocks = []
    for entry in range(TX.TX_FETCH_BLOCKS):
        if present >> entry & 1:
            word = int(rng.integers(0, 1 << 48))
            blocks.append(Block.from_word(word, end_of_burst >> entry & 1))
        else:
            blocks.append(None)
    return restart, running, timing, base, rate, present, end_of_burst, blocks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    rng = np.random.default_rng(7)
    pulse = np.zeros(TX.TX_PULSE_ENTRIES, dtype=np.int64)
    lines = []
    for _ in range(CASES):
        restart, running, timing, base, rate, present, end_of_burst, blocks = random_case(rng)
        state = ChannelState(running=running, timing=timing)
        desc = Descriptor(mod=MOD_QPSK, rate_step=rate, gain=UNITY_GAIN, fine_freq=0,
                          restart=restart, frame=0)
        result = modulator_job(state, desc, base, blocks, pulse)
        lines.append(f"{int(restart)} {int(running)} {timing:010x} {base:04x} {rate:05x} "
                     f"{present:x} {end_of_burst:x} {result.advance:x} "
                     f"{int(result.state.running)} {result.state.timing:010x}\n")
    (out / "advance.txt").write_text("".join(lines))


if __name__ == "__main__":
    main()
