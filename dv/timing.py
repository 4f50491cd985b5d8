#!/usr/bin/env python3
# =============================================================================
# timing.py : timed runs, CPU accounting and the CI time report
# =============================================================================

import argparse
import fnmatch
import os
import pathlib
import re
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD_ROOT = pathlib.Path(os.environ.get("GDC_BUILD", ROOT / "build")).resolve()
TIMING_DIR = BUILD_ROOT / "timing"
COLUMNS = ("step", "kind", "name", "start", "end", "wall", "cpu", "code")
TIMEOUT_CODE = 124

_lock = threading.Lock()


def cores():
    """Cores this process may run on, which taskset or a container can limit."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def record(step, kind, name, start, end, cpu, code):
    """Append one row to the step's timing file, so that a stopped run keeps its times."""
    TIMING_DIR.mkdir(parents=True, exist_ok=True)
    row = (step, kind, name, f"{start:.1f}", f"{end:.1f}", f"{end - start:.1f}", f"{cpu:.1f}",
           str(code))
    with _lock, open(TIMING_DIR / f"{step}.tsv", "a") as handle:
        handle.write("\t".join(row) + "\n")


def run(command, log=None, timeout=None, env=None, cwd=ROOT, timing=None, cpu_limit=None, append=False,
        guard=4):
    """Run a command in its own process group and return its exit code.

    The CPU time is the user and system time of the command and of every
    process below it that it waited for. timeout is a wall-clock limit, which
    kills the whole group. cpu_limit is a CPU-time limit for each process of
    the command, which does not depend on how loaded the machine is, and it
    brings a wall-clock guard of guard times its value. A command stopped by
    either limit gets code 124 and a line saying so at the end of its log.
    timing is (step, kind, name), or None to record nothing. With append the
    log is extended.
    """
    if cpu_limit:
        command = ["bash", "-c", f'ulimit -S -t {int(cpu_limit)} && exec "$@"', "limit"] + list(command)
        timeout = min(timeout or guard * cpu_limit, guard * cpu_limit)
    handle = open(log, "a" if append else "w") if log else None
    start = time.time()
    try:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=handle,
                                   stderr=subprocess.STDOUT if handle else None,
                                   start_new_session=True)
    except OSError as error:
        if handle:
            handle.write(f"could not start {command[0]}: {error}\n")
            handle.close()
        if timing:
            record(*timing, start, time.time(), 0.0, 127)
        return 127

    expired = threading.Event()

    def stop():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    if timer:
        timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    end = time.time()
    cpu = usage.ru_utime + usage.ru_stime

    # A process that reached its CPU limit dies of SIGXCPU, and a tool that
    # runs it as a child fails with its own code, once the limit is spent
    spent = cpu_limit and process.returncode != 0 and \
        (process.returncode == -signal.SIGXCPU or cpu >= cpu_limit - 1)
    code = TIMEOUT_CODE if expired.is_set() or spent else process.returncode

    # Orphans left by a killed command go with their group
    if code == TIMEOUT_CODE:
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    if handle:
        if expired.is_set():
            handle.write(f"\nwall-clock limit of {timeout:.0f} s reached, run stopped\n")
        elif spent:
            handle.write(f"\nCPU-time limit of {cpu_limit:.0f} s reached, run stopped\n")
        handle.close()
    if timing:
        record(*timing, start, end, cpu, code)
    return code


def limit_text(timeout=None, cpu_limit=None):
    """How a stopped run's limit is named in its result line."""
    if cpu_limit:
        return f"stopped by its time-out of {cpu_limit:.0f} s of CPU time"
    return f"stopped by its time-out of {timeout:.0f} s"


# =============================================================================
# Report
# =============================================================================

def read_rows(folder=None):
    rows = []
    for path in sorted(pathlib.Path(folder or TIMING_DIR).glob("*.tsv")):
        for line in path.read_text().splitlines():
            words = line.split("\t")
            if len(words) != len(COLUMNS):
                continue
            row = dict(zip(COLUMNS, words))
            for key in ("start", "end", "wall", "cpu"):
                row[key] = float(row[key])
            rows.append(row)
    return rows


def critical_path(pieces):
    """Chain of pieces that set the length of the run.

    The chain starts at the piece that ended last and steps back each time to
    the piece that ended last before the current one started, which is the
    one it waited for or the last that held its slot.
    """
    if not pieces:
        return []
    chain = [max(pieces, key=lambda row: row["end"])]
    while True:
        current = chain[-1]
        before = [row for row in pieces
                  if row is not current and row["end"] <= current["start"] + 1.0
                  and row["start"] < current["start"]]
        if not before:
            return chain[::-1]
        chain.append(max(before, key=lambda row: row["end"]))


def label(row):
    return f"{row['step']} {row['kind']} {row['name']}"


def report(out, largest, folder=None):
    rows = read_rows(folder)
    steps = [row for row in rows if row["kind"] == "step"]
    pieces = [row for row in rows if row["kind"] != "step"]
    lines = []
    if not rows:
        lines.append("no timing rows recorded")
    else:
        first = min(row["start"] for row in rows)
        last = max(row["end"] for row in rows)
        lines.append(f"span {last - first:.0f} s, CPU {sum(r['cpu'] for r in pieces):.0f} s "
                     f"in {len(pieces)} pieces")
        lines.append("")
        lines.append("step             span s    CPU s   pieces")
        for name in sorted({row["step"] for row in pieces}):
            own = [row for row in pieces if row["step"] == name]
            span = max(r["end"] for r in own) - min(r["start"] for r in own)
            lines.append(f"{name:<14} {span:>8.0f} {sum(r['cpu'] for r in own):>8.0f} {len(own):>8}")
        for step in steps:
            lines.append(f"{'make ' + step['name']:<14} {step['wall']:>8.0f} {step['cpu']:>8.0f}"
                         f"        1   started at {step['start'] - first:.0f} s")
        lines.append("")
        lines.append("step           kind       CPU s   pieces")
        for step, kind in sorted({(row["step"], row["kind"]) for row in pieces}):
            own = [row for row in pieces if row["step"] == step and row["kind"] == kind]
            lines.append(f"{step:<14} {kind:<8} {sum(r['cpu'] for r in own):>7.0f} {len(own):>8}")
        lines.append("")
        lines.append(f"largest {largest} pieces by CPU time")
        lines.append("CPU s    wall s   piece")
        for row in sorted(pieces, key=lambda row: -row["cpu"])[:largest]:
            lines.append(f"{row['cpu']:>6.0f} {row['wall']:>9.0f}   {label(row)}")
        lines.append("")
        # Runs of short pieces of one step and kind are shown as one line
        lines.append("critical path (start s, wall s, piece)")
        groups = []
        for row in critical_path(pieces):
            if groups and groups[-1][-1]["step"] == row["step"] and groups[-1][-1]["kind"] == row["kind"] \
                    and row["wall"] < 60 and groups[-1][-1]["wall"] < 60:
                groups[-1].append(row)
            else:
                groups.append([row])
        for group in groups:
            start = group[0]["start"] - first
            wall = group[-1]["end"] - group[0]["start"]
            name = label(group[0]) if len(group) == 1 else \
                f"{group[0]['step']} {group[0]['kind']}, {len(group)} pieces from {group[0]['name']}"
            lines.append(f"{start:>7.0f} {wall:>7.0f}   {name}")
        lines.append("")
        for cores in (2, 8):
            try:
                total, _ = estimate([dict(row) for row in rows], cores)
                lines.append(f"replayed on {cores} cores (dv/timing.py --estimate {cores}): {total:.0f} s")
            except (KeyError, ValueError, ZeroDivisionError) as error:
                lines.append(f"no replay on {cores} cores: {error!r}")
        stopped = [row for row in rows if row["code"] == str(TIMEOUT_CODE)]
        for row in stopped:
            lines.append(f"time-out: {label(row)} after {row['wall']:.0f} s")
    text = "\n".join(lines) + "\n"
    if out:
        pathlib.Path(out).write_text(text)
    return text


# =============================================================================
# Estimate
# =============================================================================

def share(cores, numerator, denominator):
    return max(1, cores * numerator // denominator)


def ci_plan(cores):
    """Steps of make ci on a number of cores, as the Makefile sets them up.

    Each step gives the steps it waits for, its job slots, and for the
    testbench runs the builds side by side and the compiler jobs of each.
    This table must follow the ci target of the Makefile.
    """
    builds = max(1, cores // 4)
    return {
        "formal":     ((), max(2, share(cores, 1, 2)), 0, 1),
        "lint":       ((), 1, 0, 1),
        "elab":       ((), 1, 0, 1),
        "test4-top":  ((), 1, 0, 1),
        "model":      ((), 1, 0, 1),
        "selftest":   ((), 1, 0, 1),
        "test-top":   ((), cores, builds, cores // builds),
        "test-units": ((), share(cores, 1, 2), builds, cores // builds),
        "mutants":    (("test-units",), share(cores, 1, 2), 0, 2),
        "test4":      (("test-units",), share(cores, 1, 2), 0, 1),
        "coverage":   (("test-top", "mutants", "test4"), 1, 0, 1),
    }


def make_list(name):
    """Words of a list variable of the Makefile, with the lists it names expanded."""
    text = (ROOT / "Makefile").read_text().replace("\\\n", " ")
    match = re.search(rf"^{name}\s*\??:?=(.*)$", text, re.M)
    words = []
    for word in match[1].split() if match else []:
        inner = re.fullmatch(r"\$\((\w+)\)", word)
        words += make_list(inner[1]) if inner else [word]
    return words


# Builds start in the order that make ci gives dv/run_tests.py with --first,
# then by name
BUILD_ORDER = {"test-top": "CI_TOP_FIRST", "test-units": "CI_UNIT_FIRST"}

# Share of an undivided build's CPU time that the verilation takes, on one
# core. Verilator took 13 to 19 s of the top-level builds of 700 to 1,035 s.
VERILATE_SHARE = 0.03


class Job:
    """Pieces that run one after another in one job slot."""

    def __init__(self, step, pieces, slot, threads, needs=()):
        self.step, self.slot, self.needs = step, slot, list(needs)
        self.parts = []
        for row in pieces:
            if row["kind"] == "build" and threads > 1 and row.get("whole"):
                self.parts.append([row["cpu"] * VERILATE_SHARE, 1])
                self.parts.append([row["cpu"] * (1 - VERILATE_SHARE), threads])
            else:
                self.parts.append([row["cpu"], threads if row["kind"] == "build" else 1])
        self.order = min((row["start"] for row in pieces), default=0.0)
        self.leader = None
        self.start = self.end = None


def ci_jobs(rows, cores):
    """The recorded pieces of a CI run, as the jobs of make ci on a number of cores."""
    plan = ci_plan(cores)
    pieces = [row for row in rows if row["kind"] != "step"]
    steps = {row["name"]: row for row in rows if row["kind"] == "step"}
    jobs = []
    for step, (_, slots, builds, threads) in plan.items():
        own = sorted((row for row in pieces if row["step"] == step), key=lambda row: row["start"])
        if not own and step in steps:
            own = [dict(steps[step], kind="piece")]
        if builds:
            # Tests wait for the build and vectors of their testbench
            units = {}
            split = {row["name"] for row in own if row["kind"] == "verilate"}
            for row in own:
                unit = row["name"].split("/")[0]
                units.setdefault(unit, {"build": [], "vectors": [], "test": []})
                kind = "build" if row["kind"] in ("build", "verilate") else row["kind"]
                if kind == "build" and row["kind"] == "build" and unit not in split:
                    row = dict(row, whole=True)
                units[unit].setdefault(kind, []).append(row)
            first = make_list(BUILD_ORDER[step])
            rank = {unit: number for number, unit in enumerate(first)}
            rank.update({unit: len(first) + number
                         for number, unit in enumerate(sorted(set(units) - set(first)))})
            for unit, parts in units.items():
                build = Job(step, parts["build"], "build", threads) if parts["build"] else None
                side = [Job(step, [row], None, 1) for row in parts["vectors"]]
                for job in side:
                    job.leader = build
                # Builds sort ahead of every recorded start time
                if build:
                    build.order = -1e9 + rank[unit]
                    jobs.append(build)
                jobs += side
                ready = ([build] if build else []) + side
                for row in parts["test"]:
                    jobs.append(Job(step, [row], "test", 1, ready))
                    jobs[-1].order = -row["cpu"]
        elif step in ("mutants", "formal"):
            # A mutant's build, test and proof, and a run and its cover task, share a slot
            chains = {}
            for row in own:
                chains.setdefault(row["name"].removesuffix("_cover"), []).append(row)
            jobs += [Job(step, chain, "run", threads) for chain in chains.values()]
        else:
            jobs += [Job(step, [row], "run", 1) for row in own]
    return plan, jobs


def estimate(rows, cores):
    """Replay the pieces of a CI run on a number of cores.

    Jobs start when their step may start, the pieces they wait for have
    ended and their step has a free slot. Testbench builds start in the
    order of the lists of make ci, tests longest first, and the other jobs in
    the order they were recorded.
    Running pieces share the cores by their threads, as the kernel shares
    them, so a build of four compiler jobs gets four shares. Returns the
    predicted wall time and the start and end of every step.
    """
    plan, jobs = ci_jobs(rows, cores)
    limits = {(step, slot): count for step, (_, count, builds, _) in plan.items()
              for slot, count in (("run", count), ("test", count), ("build", builds or 1))}
    busy = {key: 0 for key in limits}
    ended = {}
    waiting = sorted(jobs, key=lambda job: job.order)
    running = []
    now = 0.0
    while waiting or running:
        for job in list(waiting):
            after = plan[job.step][0]
            if any(step not in ended for step in after) or \
                    any(need.end is None for need in job.needs):
                continue
            if job.slot is None and job.leader is not None and job.leader.start is None:
                continue
            if job.slot and busy[job.step, job.slot] >= limits[job.step, job.slot]:
                continue
            waiting.remove(job)
            if job.slot:
                busy[job.step, job.slot] += 1
            job.start = now
            running.append(job)
        if not running:
            break
        threads = sum(job.parts[0][1] for job in running)
        rate = min(1.0, cores / threads)
        step_time = min(job.parts[0][0] / (job.parts[0][1] * rate) for job in running)
        now += step_time
        for job in list(running):
            job.parts[0][0] -= step_time * job.parts[0][1] * rate
            if job.parts[0][0] <= 1e-6:
                job.parts.pop(0)
                if not job.parts:
                    job.end = now
                    running.remove(job)
                    if job.slot:
                        busy[job.step, job.slot] -= 1
        for step in plan:
            own = [job for job in jobs if job.step == step]
            if step not in ended and all(job.end is not None for job in own):
                ended[step] = max((job.end for job in own), default=now)
    spans = {}
    for step in plan:
        own = [job for job in jobs if job.step == step and job.start is not None]
        if own:
            spans[step] = (min(job.start for job in own), max(job.end for job in own))
    return now, spans


def adjust(rows, changes):
    """Set the CPU time of the pieces whose label matches, as PATTERN=SECONDS or PATTERN=xFACTOR."""
    for change in changes:
        pattern, _, value = change.rpartition("=")
        for row in rows:
            if row["kind"] != "step" and fnmatch.fnmatch(label(row), pattern):
                row["cpu"] = row["cpu"] * float(value[1:]) if value.startswith("x") else float(value)
    return rows


def estimate_text(cores, folder=None, changes=()):
    rows = adjust(read_rows(folder), changes)
    total, spans = estimate(rows, cores)
    cpu = sum(row["cpu"] for row in rows if row["kind"] != "step")
    lines = [f"estimate on {cores} cores: {total:.0f} s ({total / 60:.0f} minutes), "
             f"CPU {cpu:.0f} s, no run shorter than {cpu / cores:.0f} s",
             "", "step              start s    end s"]
    for step, (start, end) in sorted(spans.items(), key=lambda item: item[1]):
        lines.append(f"{step:<14} {start:>10.0f} {end:>8.0f}")
    return "\n".join(lines) + "\n"


# =============================================================================
# Command line
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--step", help="step the timed command belongs to")
    parser.add_argument("--kind", default="step", help="build, test, proof, mutant or step")
    parser.add_argument("--name", help="name of the timed command")
    parser.add_argument("--timeout", type=float, default=None, help="wall-clock limit in seconds")
    parser.add_argument("--cpu-limit", type=float, default=None,
                        help="CPU-time limit in seconds of each process, with a wall-clock guard")
    parser.add_argument("--log", help="log of the command's output")
    parser.add_argument("--report", action="store_true", help="write the time report")
    parser.add_argument("--out", default=str(TIMING_DIR / "report.txt"))
    parser.add_argument("--largest", type=int, default=10)
    parser.add_argument("--estimate", type=int, metavar="CORES",
                        help="replay the recorded run on this many cores and print its wall time")
    parser.add_argument("--dir", help="timing folder to read, by default build/timing")
    parser.add_argument("--cpu", action="append", default=[], metavar="PATTERN=SECONDS",
                        help="for the estimate, set the CPU time of the pieces whose 'step kind name' "
                             "matches, or scale it with =xFACTOR")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()

    if args.estimate:
        print(estimate_text(args.estimate, args.dir, args.cpu), end="")
        return 0
    if args.report:
        print(report(args.out, args.largest, args.dir), end="")
        return 0
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command or not args.step or not args.name:
        parser.error("--step, --name and a command are needed")
    code = run(command, log=args.log, timeout=args.timeout, cwd=os.getcwd(),
               timing=(args.step, args.kind, args.name), cpu_limit=args.cpu_limit)
    if code == TIMEOUT_CODE:
        print(f"fail {args.step} {args.name}: {limit_text(args.timeout, args.cpu_limit)}", file=sys.stderr)
    return code


if __name__ == "__main__":
    sys.exit(main())
