#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the unit and top-level testbenches
# =============================================================================

import argparse
import os
import pathlib
import re
import shlex
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from queue import PriorityQueue

import timing

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD_ROOT = pathlib.Path(os.environ.get("GDC_BUILD", ROOT / "build")).resolve()
PASS_PATTERN = "TEST PASSED {name}"
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]

VERILATE = "verilator --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style"

# The per-clock code of a model is compiled at -O1 or -O2 in the testbenches
# whose tests take a minute or more in all. With the functions split, a top
# test ran 16% longer at -O1 than at -O2, and -O1 saved a third of the top
# build, a fifth of its unsplit build. -O2 is kept where 16% of the tests'
# CPU time outweighs that fifth. The
# code that runs once keeps the default of no optimisation, because at -O2
# its largest file of a top-level model took ten minutes to compile. The
# unit testbenches whose tests take a few seconds in all are built without
# optimisation, which cuts their builds by a third to three quarters and
# makes their tests three to seven times slower.
FAST_OPTIMIZATION = {"top": "-O2", "top_load": "-O2", "tx_top": "-O2", "tx_scheduler": "-O2"}
LONG_BENCHES = {"top", "top_load", "tx_top", "tx_top_load", "tx_loopback", "loops",
                "tx_scheduler", "scheduler_full", "subband", "subband_reduced", "tx_place"}

# Functions of the model are split at 1,000 statements, because the
# compiler's time grows faster than the length of a function, and the
# largest functions of a top-level model held 7,000 to 23,000 lines. The
# split cut the top build at -O2 by a third and made its tests 6% faster.
SPLIT_FUNCTIONS = ["--output-split-cfuncs", "1000"]

# The model's files are grouped into a fixed number of compiler runs. By
# default the grouping follows the build's job count, which differs between
# the test and mutant builds and between machines, and a different grouping
# keeps the compiler cache from matching any grouped file.
OUTPUT_GROUPS = ["--output-groups", "4"]

# A build that the mutants repeat on copies with one line changed is made
# without precompiled headers, because the header file differs in every build
# and keeps the compiler cache from matching any file of the model
CACHEABLE_FLAGS = ["VK_PCH_I_FAST=", "VK_PCH_I_SLOW="]
C_COMPILE = ["gcc", "-std=c99", "-pedantic", "-Wall", "-Wextra", "-Werror"]


def load_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                known[key] = reason.strip()
    return known


def read_tests(unit_dir):
    tests = []
    for line in (unit_dir / "tests.txt").read_text().splitlines():
        words = line.split()
        if words and not words[0].startswith("#"):
            tests.append((words[0], words[1] if len(words) > 1 else "1", words[2:]))
    return tests


def run(command, log, timeout, env=None, piece=None):
    return timing.run(command, log=log, timeout=timeout, env=env, timing=piece)


def failure(code, args):
    return timing.limit_text(args.build_timeout) if code == timing.TIMEOUT_CODE else "failed"


def unit_build(unit, args):
    build = BUILD_ROOT / unit
    return build / "cov" if args.coverage else build


def c_source(unit):
    """The C program of a unit that has one in place of a testbench."""
    unit_dir = ROOT / "dv" / unit
    source = unit_dir / f"tb_{unit}.c"
    return source if source.exists() and not (unit_dir / "tb.f").exists() else None


def build_c_unit(unit, args):
    build = unit_build(unit, args)
    build.mkdir(parents=True, exist_ok=True)
    where = os.path.relpath(build, ROOT)
    vectors = BUILD_ROOT / unit / "vectors"
    command = [sys.executable, str(ROOT / "dv" / unit / "vectors.py"), "--out", str(vectors)]
    code = run(command, build / "vectors.log", args.build_timeout, piece=(args.step, "vectors", unit))
    if code != 0:
        return f"vector generation {failure(code, args)}, see {where}/vectors.log"
    (build / "obj").mkdir(exist_ok=True)
    command = C_COMPILE + ["-I", str(ROOT / "include"), "-I", str(vectors),
                           "-o", str(build / "obj" / f"Vtb_{unit}"), str(c_source(unit))]
    code = run(command, build / "compile.log", args.build_timeout, piece=(args.step, "build", unit))
    if code != 0:
        return f"compile {failure(code, args)}, see {where}/compile.log"
    return None


def build_commands(verilate, unit, folder, jobs, coverage, cacheable):
    """Verilation and compilation of a testbench, which the mutant runner repeats on its copies."""
    command = shlex.split(verilate) + OUTPUT_GROUPS + SPLIT_FUNCTIONS + [
        "-f", f"dv/{unit}/tb.f", "--top-module", f"tb_{unit}", "--Mdir", str(folder)]
    if coverage:
        command += COVERAGE_FLAGS
    answer_once = [sys.executable, str(ROOT / "dv" / "ci_assert_control.py"), str(folder)]
    compile = ["make", "-C", str(folder), "-f", f"Vtb_{unit}.mk", "-j", str(jobs)]
    fast = FAST_OPTIMIZATION.get(unit, "-O1") if unit in LONG_BENCHES else "-O0"
    compile += [f"OPT_FAST={fast}", "OPT_GLOBAL=-O2"]
    if cacheable:
        compile += CACHEABLE_FLAGS
    return [("verilate", command), ("verilate", answer_once), ("build", compile)]


def build_model(commands, log, timeout, cwd, step, name):
    """Run the build commands into one log, and return the first failing code or 0."""
    log.unlink(missing_ok=True)
    for kind, command in commands:
        code = timing.run(command, log=log, timeout=timeout, cwd=cwd, timing=(step, kind, name),
                          append=True)
        if code != 0:
            return code
    return 0


def build_unit(unit, args):
    if c_source(unit):
        return build_c_unit(unit, args)
    unit_dir = ROOT / "dv" / unit
    build = unit_build(unit, args)
    build.mkdir(parents=True, exist_ok=True)
    where = os.path.relpath(build, ROOT)
    jobs = args.compile_jobs or max(1, timing.cores() // args.build_jobs)
    commands = build_commands(args.verilate, unit, build / "obj", jobs, args.coverage,
                              unit in args.cacheable)
    if args.coverage:
        for database in (build / "tests").glob("*.dat"):
            database.unlink()

    # The model writes the vectors while the testbench compiles
    vectors = unit_dir / "vectors.py"
    with ThreadPoolExecutor(max_workers=1) as side:
        written = None
        if vectors.exists():
            env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
            model = [sys.executable, str(vectors), "--out", str(BUILD_ROOT / unit / "vectors")]
            written = side.submit(run, model, build / "vectors.log", args.build_timeout, env,
                                  (args.step, "vectors", unit))
        compiled = build_model(commands, build / "compile.log", args.build_timeout, ROOT,
                               args.step, unit)
        generated = written.result() if written else 0
        if generated != 0:
            return f"vector generation {failure(generated, args)}, see {where}/vectors.log"
    if compiled != 0:
        return f"compile {failure(compiled, args)}, see {where}/compile.log"
    return None


def run_test(unit, name, seed, extra, args):
    build = unit_build(unit, args)
    plusargs = [f"+test={name}", f"+seed={seed}", f"+vectors={BUILD_ROOT / unit / 'vectors'}"] + extra
    database = build / "tests" / f"{name}.dat"
    if args.coverage and not c_source(unit):
        database.parent.mkdir(exist_ok=True)
        database.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{database}")
    if args.simulator:
        log = build / f"{name}.{args.tag}.log"
        command = shlex.split(args.simulator) + [
            "-f", f"dv/{unit}/tb.f", "--top", f"tb_{unit}", "--seed", seed] + plusargs
    else:
        log = build / f"{name}.log"
        command = [str(build / "obj" / f"Vtb_{unit}")] + plusargs + [f"+verilator+seed+{seed}"]
    code = timing.run(command, log=log, cpu_limit=args.test_timeout, timing=(args.step, "test", f"{unit}/{name}"))
    text = log.read_text(errors="replace")
    passed = code == 0 and PASS_PATTERN.format(name=name) in text

    # Only passing tests count towards coverage
    if args.coverage and not passed:
        database.unlink(missing_ok=True)
    where = os.path.relpath(log, ROOT)
    if code == timing.TIMEOUT_CODE:
        return False, f"{timing.limit_text(cpu_limit=args.test_timeout)}, see {where}"
    return passed, where


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*")
    parser.add_argument("--verilate", default=VERILATE, help="verilator command of the builds")
    parser.add_argument("--simulator", default="",
                        help="run the tests in this simulator, which compiles and runs in one call")
    parser.add_argument("--tag", default="test", help="kind written in the result lines")
    parser.add_argument("--step", default="", help="step of the timing rows, by default the tag")
    parser.add_argument("--exclude", nargs="*", default=[], help="testbenches to leave out")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-point coverage into build/<unit>/cov")
    parser.add_argument("--jobs", type=int, default=timing.cores())
    parser.add_argument("--build-jobs", type=int, default=max(1, timing.cores() // 4),
                        help="testbenches built side by side")
    parser.add_argument("--cacheable", default="",
                        help="testbenches, in one word separated by commas, built so that the "
                             "compiler cache serves the mutant builds")
    parser.add_argument("--compile-jobs", type=int, default=0,
                        help="compiler jobs of each build, by default the cores shared among the builds")
    parser.add_argument("--first", nargs="*", default=[],
                        help="testbenches to build and run ahead of the others, longest first")
    parser.add_argument("--longest", nargs="*", default=[],
                        help="tests, as unit/test, that start ahead of every other once built")
    parser.add_argument("--build-timeout", type=int, default=1200)
    parser.add_argument("--test-timeout", type=int, default=900, help="CPU seconds of one test")
    parser.add_argument("--known", default=str(ROOT / "dv" / "known_issues.txt"))
    parser.add_argument("--results", default=str(BUILD_ROOT / "results" / "test.txt"))
    args = parser.parse_args()
    args.step = args.step or args.tag
    args.cacheable = args.cacheable.replace(",", " ").split()
    if args.coverage and args.simulator:
        parser.error("--coverage runs in Verilator only")

    units = args.units or sorted(p.parent.name for p in (ROOT / "dv").glob("*/tb.f"))

    # C programs have no four-state run
    if not args.units and not args.simulator:
        units = sorted(units + [p.parent.name for p in (ROOT / "dv").glob("*/tb_*.c")
                                if c_source(p.parent.name) == p])
    units = [unit for unit in units if unit not in args.exclude]
    known = load_known(pathlib.Path(args.known))
    lines = []

    # Builds start in the order of --first, then by name, and the tests of a
    # testbench are queued as soon as its build ends, the tests of --longest
    # first and then the earlier units first
    rank = {unit: number for number, unit in enumerate(args.first)}
    units.sort(key=lambda unit: (rank.get(unit, len(rank)), unit))
    tests = {unit: read_tests(ROOT / "dv" / unit) for unit in units}
    queue = PriorityQueue()
    outcomes = {}
    (timing.TIMING_DIR / f"{args.step}.tsv").unlink(missing_ok=True)

    def build(position, unit):
        if args.simulator:
            problem = "a C program has no four-state run" if c_source(unit) else \
                None if (BUILD_ROOT / unit / "vectors").exists() or \
                not (ROOT / "dv" / unit / "vectors.py").exists() \
                else "vectors missing, run the two-state tests first"
        else:
            try:
                problem = build_unit(unit, args)
            except Exception as error:  # a build that cannot run fails its tests
                problem = f"build could not run: {error}"
        for number, (name, seed, extra) in enumerate(tests[unit]):
            rank = 0 if f"{unit}/{name}" in args.longest else 1
            queue.put((rank, position, number, (unit, name, seed, extra, problem)))

    def worker():
        while True:
            *_, item = queue.get()
            if item is None:
                return
            unit, name, seed, extra, problem = item
            if problem:
                outcomes[unit, name] = False, problem
            else:
                try:
                    outcomes[unit, name] = run_test(unit, name, seed, extra, args)
                except Exception as error:
                    outcomes[unit, name] = False, f"test could not run: {error}"

    workers = [threading.Thread(target=worker) for _ in range(args.jobs)]
    for thread in workers:
        thread.start()
    build_jobs = 1 if args.simulator else args.build_jobs
    with ThreadPoolExecutor(max_workers=build_jobs) as pool:
        list(pool.map(build, range(len(units)), units))
    for number in range(args.jobs):
        queue.put((2, len(units), number, None))
    for thread in workers:
        thread.join()

    outcomes = [((unit, name, seed, extra),) + outcomes[unit, name]
                for unit in sorted(units) for name, seed, extra in tests[unit]]

    for (unit, name, _, _), passed, note in outcomes:
        plain = args.tag == "test" or args.coverage
        key = f"{unit}/{name}" if plain else f"{args.tag}:{unit}/{name}"
        if passed:
            state = "pass"
        elif key in known:
            state = "known"
            note = f"{note} ({known[key]})"
        else:
            state = "fail"
        lines.append(f"{state} {args.tag} {unit}/{name} {'' if passed else note}".rstrip())

    results = pathlib.Path(args.results)
    results.parent.mkdir(parents=True, exist_ok=True)
    results.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    failed = sum(line.startswith("fail") for line in lines)
    passed = sum(line.startswith("pass") for line in lines)
    print(f"{args.tag}: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
