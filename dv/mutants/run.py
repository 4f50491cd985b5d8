#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================

import argparse
import os
import pathlib
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD_ROOT = pathlib.Path(os.environ.get("GDC_BUILD", ROOT / "build")).resolve()


def passing_units(results):
    units = {}
    for line in results.read_text().splitlines():
        words = line.split()
        if len(words) >= 3 and words[1] == "test":
            unit = words[2].split("/")[0]
            units[unit] = units.get(unit, True) and words[0] == "pass"
    return {unit for unit, good in units.items() if good}


def run_mutant(row, args):
    ident, file, number, _, unit, test, old, new = row
    work = BUILD_ROOT / "mutants" / ident
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv", "include"):
        if (args.source / folder).exists():
            shutil.copytree(args.source / folder, work / folder,
                            ignore=shutil.ignore_patterns("__pycache__"))
    target = work / file
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # The line may have moved: take the copy of its text nearest the drawn line
        matches = [number for number, line in enumerate(lines) if line.strip() == old]
        if not matches:
            return ident, "gone", "line no longer in the file"
        index = min(matches, key=lambda found: abs(found - index))
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("".join(lines))

    seed = "1"
    for line in (ROOT / "dv" / unit / "tests.txt").read_text().splitlines():
        words = line.split()
        if words and words[0] == test:
            seed = words[1] if len(words) > 1 else "1"
    build = work / "build" / unit
    compile_command = ["verilator", "--binary", "--timing", "--assert", "-j", "2", "-Wno-fatal",
                       "-Wno-lint", "-Wno-style", "-f", f"dv/{unit}/tb.f", "--top-module", f"tb_{unit}",
                       "--Mdir", str(build / "obj")]
    build.mkdir(parents=True, exist_ok=True)
    with open(build / "compile.log", "w") as log:
        if subprocess.run(compile_command, cwd=work, stdout=log, stderr=subprocess.STDOUT).returncode:
            return ident, "no-build", "compile failed"
    vectors = BUILD_ROOT / unit / "vectors"
    command = [str(build / "obj" / f"Vtb_{unit}"), f"+test={test}", f"+seed={seed}",
               f"+vectors={vectors}"]
    with open(build / "test.log", "w") as log:
        try:
            code = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=args.timeout).returncode
        except subprocess.TimeoutExpired:
            return ident, "timeout", "wall-clock limit reached, which is no kill"
    text = (build / "test.log").read_text(errors="replace")
    if code != 0 or f"TEST PASSED {test}" not in text:
        return ident, "killed", test
    return ident, "survived", test


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--results", default=str(BUILD_ROOT / "results" / "test.txt"))
    parser.add_argument("--out", default=str(BUILD_ROOT / "results" / "mutants.txt"))
    parser.add_argument("--waived", default=str(ROOT / "dv" / "mutants" / "waived.txt"))
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--source", type=pathlib.Path, default=ROOT,
                        help="tree the mutants are applied to a copy of")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--only", nargs="*", default=[], help="mutant ids to run")
    args = parser.parse_args()

    rows = [line.split("\t") for line in pathlib.Path(args.table).read_text().splitlines()[1:] if line]
    units = passing_units(pathlib.Path(args.results))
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
    selected = [row for row in rows if row[4] in units and (not args.only or row[0] in args.only)]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_mutant(row, args), selected))

    lines = []
    for ident, state, note in outcomes:
        if state == "killed":
            lines.append(f"pass mutant {ident} killed by {note}")
        elif state == "survived" and ident in proved:
            lines.append(f"pass mutant {ident} equivalent, {proved[ident]}")
        elif ident in waived:
            lines.append(f"known mutant {ident} {state}, waived")
        else:
            lines.append(f"fail mutant {ident} {state} ({note})")
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n" if lines else "")
    print("\n".join(lines))
    print(f"mutants run for units {sorted(units)}: {len(selected)} of {len(rows)}")
    return 1 if any(line.startswith("fail") for line in lines) else 0


if __name__ == "__main__":
    sys.exit(main())
