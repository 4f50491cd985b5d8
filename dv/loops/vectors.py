#!/usr/bin/env python3
# =============================================================================
# vectors.py : long-run loop stimulus and expected records
# =============================================================================

import argparse
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import loops  # noqa: E402
from gdc_model import symbol  # noqa: E402

PSK8 = symbol.MOD_8PSK


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

def lock_time():
    return [case for case in loops.lock_cases()
            if case.baud in (25000.0, 6250.0) and case.level == loops.LEVEL]


# Eb/N0 of the QPSK curve at 1e-3 plus the allowed loss, as Es/N0
BER_ESN0 = round(float(loops.qpsk_ebn0_at(loops.BER_TARGET)) + loops.LOSS_TARGET
                 + 10 * np.log10(2), 2)

TESTS = {
    "lock_time": lambda: lock_time(),
    "ber":       lambda: loops.ber_cases([BER_ESN0], 2500, repeats=16, seed=2000),
    "ber_curve": lambda: loops.ber_cases(),
    "ber_long":  lambda: loops.ber_cases(symbols=100000, seed=4000),
}


def theory_ber(case):
    if case.mod == PSK8:
        return float(loops.psk8_ber(case.esn0_db))
    return float(loops.qpsk_ber(case.esn0_db - 10 * np.log10(2)))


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
    return case, rate_step, jobs, records, bits, state.status_words()


def write_test(name, cases, folder):
    folder.mkdir(parents=True, exist_ok=True)
    with ProcessPoolExecutor() as pool:
        results = list(pool.map(expected, cases))

    # Jobs of all channels interleave, one job of each channel in turn
    cfg = symbol.LoopConfig()
    longest = max(len(jobs) for _, _, jobs, _, _, _ in results)
    total = sum(len(records) for _, _, _, records, _, _ in results)
    with open(folder / "jobs.txt", "w") as handle:
        handle.write(f"cfg {cfg.agc_reference} {cfg.agc_shift} {cfg.timing_kp_shift} "
                     f"{cfg.timing_ki_shift} {cfg.pll_kp_shift} {cfg.pll_ki_shift} "
                     f"{cfg.fll_shift} {cfg.timing_lock_threshold} {cfg.carrier_lock_threshold}\n")
        handle.write(f"count {sum(len(r[2]) for r in results)} {total} {len(results)}\n")
        for case, _, _, _, _, _ in results:
            handle.write(f"channel {case.channel} {case.mod} {case.esn0_db:.2f} "
                         f"{theory_ber(case):.4e} {case.name}\n")
        for job in range(longest):
            for case, rate_step, jobs, _, _, _ in results:
                if job < len(jobs):
                    handle.write(f"job {case.channel} {int(job == 0)} {case.mod} {rate_step} "
                                 f"{case.halfbands} {len(jobs[job])}\n")
                    handle.write("".join(f"{re} {im}\n" for re, im in jobs[job]))
    with open(folder / "expect.txt", "w") as handle:
        for case, _, _, records, bits, status in results:
            for (record, job_end), label in zip(records, bits):
                handle.write(f"{case.channel} {record.word():016x} {job_end} {label}\n")
        for case, _, _, _, _, (word0, word1) in results:
            handle.write(f"{case.channel} {(word1 << 32) | word0:016x} 2 -1\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--tests", nargs="*", default=["lock_time", "ber", "ber_curve"])
    args = parser.parse_args()
    for name in args.tests:
        write_test(name, TESTS[name](), Path(args.out) / name)


if __name__ == "__main__":
    main()
