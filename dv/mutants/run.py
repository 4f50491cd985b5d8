#!/usr/bin/env python3
# =============================================================================
# run.py : run each planted fault on a copy
# =============================================================================

import argparse
import os
import pathlib
import shutil
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD_ROOT = pathlib.Path(os.environ.get("GDC_BUILD", ROOT / "build")).resolve()

sys.path.insert(0, str(ROOT / "dv"))
from results import mark_known  # noqa: E402
import run_tests  # noqa: E402
import timing  # noqa: E402


def passing_tests(results):
    passed = set()
    if results.exists():
        for line in results.read_text().splitlines():
            words = line.split()
            if len(words) >= 3 and words[:2] == ["pass", "test"]:
                passed.add(words[2])
    return passed


def locate(lines, copy, old):
    """Index of the row's copy of its text, or None when that copy is gone."""
    matches = [found for found, line in enumerate(lines) if line.strip() == old]
    if len(matches) < copy:
        return None
    return matches[copy - 1]


def run_mutant(row, args):
    ident, file, copy, _, unit, test, old, new = row
    work = BUILD_ROOT / "mutants" / ident
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv", "include"):
        if (args.source / folder).exists():
            shutil.copytree(args.source / folder, work / folder,
                            ignore=shutil.ignore_patterns("__pycache__"))
    target = work / file
    if not target.exists():
        return ident, "gone", f"line gone, {file} no longer exists"
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, int(copy), old)
    if index is None:
        return ident, "gone", f"line gone, copy {copy} of the row's text is no longer in {file}"
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("".join(lines))
    where = f"line {index + 1}"

    seed = "1"
    for line in (ROOT / "dv" / unit / "tests.txt").read_text().splitlines():
        words = line.split()
        if words and words[0] == test:
            seed = words[1] if len(words) > 1 else "1"
    build = work / "build" / unit
    commands = run_tests.build_commands(run_tests.VERILATE, unit, build / "obj", args.build_jobs,
                                        args.coverage, args.coverage)
    build.mkdir(parents=True, exist_ok=True)
    code = run_tests.build_model(commands, build / "compile.log", args.build_timeout, work, "mutants", ident)
    if code == timing.TIMEOUT_CODE:
        return ident, "timeout", f"build {timing.limit_text(args.build_timeout)} at {where}"
    if code:
        return ident, "no-build", f"compile failed at {where}"
    vectors = BUILD_ROOT / unit / "vectors"
    command = [str(build / "obj" / f"Vtb_{unit}"), f"+test={test}", f"+seed={seed}",
               f"+vectors={vectors}", f"+verilator+coverage+file+{build / 'coverage.dat'}"]
    code = timing.run(command, log=build / "test.log", cpu_limit=args.timeout, cwd=work,
                      timing=("mutants", "test", ident))
    if code == timing.TIMEOUT_CODE:
        return ident, "timeout", f"{timing.limit_text(cpu_limit=args.timeout)} at {where}, which is no kill"
    text = (build / "test.log").read_text(errors="replace")
    if code != 0 or f"TEST PASSED {test}" not in text:
        return ident, "killed", f"{test} at {where}"
    return ident, "survived", f"{test} at {where}"


def proof_setup(ident):
    for suffix in ("eqy", "sby"):
        setup = ROOT / "dv" / "mutants" / "equivalence" / f"{ident}.{suffix}"
        if setup.exists():
            return setup
    return None


def run_proof(ident, args):
    """Run a survivor's equivalence or bound proof, or None where it has none."""
    setup = proof_setup(ident)
    if setup is None:
        return None
    work = BUILD_ROOT / "mutants" / "proofs"
    work.mkdir(parents=True, exist_ok=True)

    # The eqy set-ups name the mutated copy under build/mutants of the
    # repository, which is moved to the build folder in use
    if setup.suffix == ".eqy":
        config = work / setup.name
        config.write_text(setup.read_text().replace("build/mutants/", f"{BUILD_ROOT}/mutants/"))
        command = ["eqy", "-f", "-j", str(args.proof_jobs), "-d", str(work / ident), str(config)]
    else:
        command = ["sby", "-f", "-j", str(args.proof_jobs), "--prefix", str(work / ident), str(setup)]
    log = work / f"{ident}.log"
    code = timing.run(command, log=log, cpu_limit=args.proof_timeout, cwd=args.source,
                      timing=("mutants", "proof", ident))
    if code == timing.TIMEOUT_CODE:
        return False, f"proof {setup.name} {timing.limit_text(cpu_limit=args.proof_timeout)}, undecided"
    if code == 127:
        return False, f"proof {setup.name} could not run (see {log})"
    if code != 0:
        return False, f"proof {setup.name} did not pass (see {log})"
    return True, f"proof {setup.name} passed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--results", default=str(BUILD_ROOT / "results" / "test.txt"))
    parser.add_argument("--out", default=str(BUILD_ROOT / "results" / "mutants.txt"))
    parser.add_argument("--waived", default=str(ROOT / "dv" / "mutants" / "waived.txt"))
    parser.add_argument("--timeout", type=int, default=600, help="CPU seconds of a test")
    parser.add_argument("--build-timeout", type=int, default=2400)
    parser.add_argument("--proof-timeout", type=int, default=3600, help="CPU seconds of each proof process")
    parser.add_argument("--proof-jobs", type=int, default=1, help="solver jobs of each proof")
    parser.add_argument("--source", type=pathlib.Path, default=ROOT,
                        help="tree the mutants are applied to a copy of")
    parser.add_argument("--jobs", type=int, default=max(1, timing.cores() // 2))
    parser.add_argument("--build-jobs", type=int, default=2, help="compiler jobs of each build")
    parser.add_argument("--coverage", action="store_true",
                        help="build as the coverage run of the tests does, to draw on its compiler cache")
    parser.add_argument("--only", nargs="*", default=[], help="mutant ids to run")
    args = parser.parse_args()

    rows = [line.split("\t") for line in pathlib.Path(args.table).read_text().splitlines()[1:] if line]
    passed = passing_tests(pathlib.Path(args.results))
    waived = set()
    if pathlib.Path(args.waived).exists():
        waived = {line.split()[0] for line in pathlib.Path(args.waived).read_text().splitlines()
                  if line.strip() and not line.startswith("#")}
    proved = {}
    proof_list = ROOT / "dv" / "mutants" / "equivalent.txt"
    if proof_list.exists():
        for line in proof_list.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, how = line.partition(" ")
                proved[ident] = how.strip()

    # A mutant is judged only against a test that passed on the product in this run
    selected = [row for row in rows if not args.only or row[0] in args.only]
    runnable = [row for row in selected if f"{row[4]}/{row[5]}" in passed]

    # Every survivor listed as equivalent is proved again in this run
    def judge(row):
        ident, state, note = run_mutant(row, args)
        if state == "survived" and ident in proved:
            proof = run_proof(ident, args)
            if proof is None:
                return ident, "unproved", f"{note}, no set-up in the equivalence folder"
            if not proof[0]:
                return ident, "unproved", f"{note}, {proof[1]}"
        return ident, state, note

    # Rows with a proof take longest, so they start first. The others take
    # one row of each unit in turn, so that the first build of a unit fills
    # the compiler cache before its next rows build.
    turn = {}
    for row in runnable:
        turn[row[0]] = sum(other[4] == row[4] for other in runnable[:runnable.index(row)])
    runnable.sort(key=lambda row: (row[0] not in proved, turn[row[0]]))

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(judge, runnable))
    outcomes += [(row[0], "not-run", f"{row[4]}/{row[5]} did not pass on the product in this run")
                 for row in selected if row not in runnable]
    order = {row[0]: number for number, row in enumerate(rows)}
    outcomes.sort(key=lambda outcome: order[outcome[0]])

    lines = []
    for ident, state, note in outcomes:
        if state == "killed":
            lines.append(f"pass mutant {ident} killed by {note}")
        elif state == "survived" and ident in proved:
            lines.append(f"pass mutant {ident} equivalent, {proved[ident]}")
        elif state == "survived" and ident in waived:
            lines.append(f"known mutant {ident} survived, waived ({note})")
        else:
            lines.append(f"fail mutant {ident} {state} ({note})")
    lines = mark_known(lines)
    pathlib.Path(args.out).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n" if lines else "")
    print("\n".join(lines))
    print(f"mutants: {sum(line.startswith('pass') for line in lines)} passed, "
          f"{sum(line.startswith('fail') for line in lines)} failed, "
          f"{sum(line.startswith('known') for line in lines)} known, of {len(rows)} rows")
    return 1 if any(line.startswith("fail") for line in lines) or not lines else 0


if __name__ == "__main__":
    sys.exit(main())
