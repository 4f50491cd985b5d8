#!/usr/bin/env python3
# =============================================================================
# vectors.py : long-run loop stimulus and expected records
# =============================================================================

import argparse
import os
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import loops  # noqa: E402
from gdc_model import symbol  # noqa: E402

QPSK = symbol.MOD_QPSK
PSK8 = symbol.MOD_8PSK
WORKERS = min(4, os.cpu_count() or 1)
LOW_RATE_SEEDS = 2
SWEEP_SYMBOLS = 600

# Runs of the model's phase sweep that miss: rate, rate offset in ppm, carrier
# offset in Hz, initial timing phase in sixteenths of a symbol and the sweep's
# seed number
LATE_8PSK_16 = (
    ("6k25", -200, -300,  2, 10314),
    ("6k25", -200, -300, 14, 31758),
    ("6k25", -200,  300,  2, 12317),
    ("6k25", -200,  300,  0, 31243),
    ("25k",  -200, -300, 12, 37662),
    ("25k",   200, -300,  3, 10334),
    ("25k",   200, -300, 10, 33593),
    ("6k25", -200, -300, 13, 13721),
    ("25k",   200, -300, 13, 48704),
    ("25k",  -200,  300,  4, 169369),
    ("12k5", -200, -300, 14, 129747),
    ("6k25", -200, -300, 10, 83610),
)
LATE_QPSK_10 = (
    ("25k",  -200, -300, 13, 38592),
    ("6k25",  200,  300, 14, 38659),
)


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

def lock_table(mod, esn0):
    return [case for case in loops.lock_cases() if case.mod == mod and case.esn0_db == esn0]


def others(mod):
    return [case for case in loops.other_cases() if case.mod == mod]


def wrong_mod(mod):
    return [case for case in loops.wrong_mod_cases() if case.mod == mod]


def low_rate_sweep(mod, esn0, seed, channel, column):
    return loops.phase_cases(mod, esn0, seed, channel, seeds=LOW_RATE_SEEDS,
                             setting=loops.SETTINGS[column])


def sweep_runs(mod, esn0, runs, channel):
    settings = {name: (baud, halfbands) for name, baud, halfbands in loops.SETTINGS}
    cases = []
    for rate_name, ppm, carrier, phase, seed in runs:
        baud, halfbands = settings[rate_name]
        name = (loops.case_name(mod, rate_name, halfbands, esn0, ppm, carrier)
                + f"_t{phase:02d}_{seed}")
        cases.append(loops.Case(name, mod, baud, halfbands, esn0, ppm, carrier, SWEEP_SYMBOLS,
                                seed, channel=channel + len(cases), start=phase / loops.PHASES))
    return cases


# Eb/N0 of the QPSK curve at 1e-3 plus the allowed loss, as Es/N0
BER_ESN0 = round(float(loops.qpsk_ebn0_at(loops.BER_TARGET)) + loops.LOSS_TARGET
                 + 10 * np.log10(2), 2)

TESTS = {
    "lock_qpsk_10":         lambda: lock_table(QPSK, 10.0),
    "lock_qpsk_16":         lambda: lock_table(QPSK, 16.0),
    "lock_8psk_10":         lambda: lock_table(PSK8, 10.0),
    "lock_8psk_10_long":    lambda: loops.long_cases(),
    "lock_8psk_16":         lambda: lock_table(PSK8, 16.0),
    "lock_bpsk":            lambda: others(symbol.MOD_BPSK),
    "lock_pi4qpsk":         lambda: others(symbol.MOD_PI4QPSK),
    "lock_dqpsk":           lambda: others(symbol.MOD_DQPSK),
    "sweep_8psk_16":        lambda: loops.phase_cases(PSK8, 16.0, 5000, 1000),
    "sweep_qpsk_10":        lambda: loops.phase_cases(QPSK, 10.0, 5400, 1200),
    "sweep_qpsk_16":        lambda: loops.phase_cases(QPSK, 16.0, 5800, 1400),
    "sweep_8psk_16_12k5":   lambda: low_rate_sweep(PSK8, 16.0, 6200, 1600, 1),
    "sweep_8psk_16_6k25":   lambda: low_rate_sweep(PSK8, 16.0, 6400, 1728, 2),
    "sweep_qpsk_10_12k5":   lambda: low_rate_sweep(QPSK, 10.0, 6600, 1856, 1),
    "sweep_qpsk_10_6k25":   lambda: low_rate_sweep(QPSK, 10.0, 6800, 256, 2),
    "sweep_qpsk_16_12k5":   lambda: low_rate_sweep(QPSK, 16.0, 7000, 640, 1),
    "sweep_qpsk_16_6k25":   lambda: low_rate_sweep(QPSK, 16.0, 7200, 768, 2),
    "late_8psk_16":         lambda: sweep_runs(PSK8, 16.0, LATE_8PSK_16, 1984),
    "late_qpsk_10":         lambda: sweep_runs(QPSK, 10.0, LATE_QPSK_10, 2000),
    "no_lock_noise":        lambda: loops.noise_cases(),
    "no_lock_8psk_as_qpsk": lambda: wrong_mod(QPSK),
    "no_lock_qpsk_as_8psk": lambda: wrong_mod(PSK8),
    "burst_after_silence":  lambda: loops.burst_cases(),
    "relock_step":          lambda: loops.relock_cases("step"),
    "relock_fade":          lambda: loops.relock_cases("fade"),
    "ber":                  lambda: loops.ber_cases([BER_ESN0], 2500, repeats=16, seed=2000),
    "ber_curve":            lambda: loops.ber_cases(),
    "ber_long":             lambda: loops.ber_cases(symbols=100000, seed=4000),
}
REGULAR = [name for name in TESTS if name != "ber_long"]


def theory_ber(case):
    if case.mod == PSK8:
        return float(loops.psk8_ber(case.esn0_db))
    if case.mod == QPSK:
        return float(loops.qpsk_ber(case.esn0_db - 10 * np.log10(2)))
    return float(loops.theory_ser(case.mod, case.esn0_db)) / loops.BITS[case.mod]


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def expected(case):
    samples, rate_step, per_job, index = loops.stimulus(case)
    state = symbol.SymbolState()
    jobs = []
    records = []
    for start in range(0, len(samples), per_job):
        out = symbol.symbol_job(state, samples[start:start + per_job], case.channel, rate_step,
                                False, start == 0, symbol.LoopConfig(), mod=case.mod)
        jobs.append(samples[start:start + per_job])
        records += [(record, int(k == len(out) - 1)) for k, record in enumerate(out)]
    soft_i = [r.soft_i for r, _ in records]
    soft_q = [r.soft_q for r, _ in records]
    both = [r.timing_lock and r.carrier_lock for r, _ in records]
    lock = both.index(True) if any(both) else len(records)
    bits = loops.truth(case, index, soft_i, soft_q, lock)
    return case, rate_step, jobs, records, bits, state.status_words(), index


def write_test(name, cases, folder):
    folder.mkdir(parents=True, exist_ok=True)
    with ProcessPoolExecutor(max_workers=WORKERS) as pool:
        results = list(pool.map(expected, cases))

    # Jobs of all channels interleave, one job of each channel in turn
    cfg = symbol.LoopConfig()
    longest = max(len(result[2]) for result in results)
    total = sum(len(result[3]) for result in results)
    with open(folder / "jobs.txt", "w") as handle:
        handle.write(symbol.config_lines(cfg))
        handle.write(f"count {sum(len(r[2]) for r in results)} {total} {len(results)}\n")
        for case, *_ in results:
            handle.write(f"channel {case.channel} {case.mod} {int(case.negative)} "
                         f"{case.esn0_db:.2f} {theory_ber(case):.4e} "
                         f"{float(loops.theory_ser(case.mod, case.esn0_db)):.4e} {case.name}\n")

        # Symbol rate of the signal, which the rate offset of rate_step leaves nominal
        for case, *_ in results:
            handle.write(f"rate {case.channel} {case.baud:.3f} {int(not case.noise_only)}\n")

        for job in range(longest):
            for case, rate_step, jobs, *_ in results:
                if job < len(jobs):
                    handle.write(f"job {case.channel} {int(job == 0)} {case.mod} {rate_step} "
                                 f"{case.halfbands} {len(jobs[job])}\n")
                    handle.write("".join(f"{re} {im}\n" for re, im in jobs[job]))
    with open(folder / "expect.txt", "w") as handle:
        for case, _, _, records, bits, _, _ in results:
            for (record, job_end), label in zip(records, bits):
                handle.write(f"{case.channel} {record.word():016x} {job_end} {label}\n")
        for case, _, _, _, _, (word0, word1), _ in results:
            handle.write(f"{case.channel} {(word1 << 32) | word0:016x} 2 -1\n")

    # Closed-form QPSK curve at the BER target
    with open(folder / "theory.txt", "w") as handle:
        handle.write(f"ebn0_at_target {float(loops.qpsk_ebn0_at(loops.BER_TARGET)):.6f}\n")

    # Decision index of every sent symbol, for the testbench's own alignment
    with open(folder / "sent.txt", "w") as handle:
        for case, _, _, _, _, _, index in results:
            handle.write(f"sent {case.channel} {len(index)}\n")
            for start in range(0, len(index), 64):
                handle.write(" ".join(str(int(v)) for v in index[start:start + 64]) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--tests", nargs="*", default=REGULAR)
    args = parser.parse_args()
    for name in args.tests:
        write_test(name, TESTS[name](), Path(args.out) / name)


if __name__ == "__main__":
    main()
