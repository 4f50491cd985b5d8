#!/usr/bin/env python3
# =============================================================================
# results.py : merge check results and apply the known issues
# =============================================================================

import argparse
import os
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD_ROOT = pathlib.Path(os.environ.get("GDC_BUILD", ROOT / "build")).resolve()
TIMEOUT_CODE = "124"

# Every result line of a run stopped by its limit holds these words
TIMED_OUT = "stopped by its time-out"


def known_keys(path=None):
    keys = {}
    path = pathlib.Path(path or ROOT / "dv" / "known_issues.txt")
    if not path.exists():
        return keys
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            key, _, reason = line.partition(" ")
            keys[key] = reason
    return keys


def result_key(words):
    # test lines key on unit/test, four-state lines on test4:unit/test, others
    # on kind and subject joined by colons
    kind = words[1]
    if kind == "test":
        return words[2]
    if kind.startswith("test4") or kind == "coverage-test":
        return f"{kind}:{words[2]}"
    return ":".join(words[1:4])


def mark_known(lines, keys=None):
    """Failures listed in the known issues, turned into known lines.

    A run stopped by its time-out stays a failure, even where its check is a
    known issue, because it did not reach the result that the issue gives.
    """
    keys = known_keys() if keys is None else keys
    marked = []
    for line in lines:
        words = line.split()
        if len(words) >= 3 and words[0] == "fail" and result_key(words) in keys \
                and TIMED_OUT not in line:
            line = "known " + line[len("fail "):] + f" ({keys[result_key(words)]})"
        marked.append(line)
    return marked


def check(paths):
    """Mark the known issues in the result files of one step, and fail on any other failure."""
    keys = known_keys()
    failed = 0
    for path in map(pathlib.Path, paths):
        if not path.exists():
            print(f"fail missing {path.name}, the step did not run")
            failed += 1
            continue
        lines = mark_known(path.read_text().splitlines(), keys)
        path.write_text("\n".join(lines) + "\n" if lines else "")
        failed += sum(line.startswith("fail") for line in lines) + (not lines)
    return 1 if failed else 0


# Every CI step writes one of these, so a missing file is a step that did not run
EXPECTED = ("lint", "model", "selftest", "test", "test-units", "test4", "test4-top", "elab",
            "coverage", "mutants", "formal")


def stopped_pieces(timing):
    """A failure line for every recorded piece that its time-out stopped."""
    lines = []
    for path in sorted(pathlib.Path(timing).glob("*.tsv")):
        for row in path.read_text().splitlines():
            words = row.split("\t")
            if len(words) == 8 and words[7] == TIMEOUT_CODE:
                step, kind, name, wall = words[0], words[1], words[2], float(words[5])
                lines.append(f"fail time-out {step} {kind} {name} {TIMED_OUT} after {wall:.0f} s "
                             f"of wall time (see {path.name})")
    return lines


def summary(results, timing, keys, make_status=None):
    """Lines of the CI summary and its exit code."""
    lines = [f"fail missing {name}.txt, the step did not run"
             for name in EXPECTED if not (results / f"{name}.txt").exists()]
    for path in sorted(results.glob("*.txt")):
        if path.name == "all.txt":
            continue
        lines += mark_known([line for line in path.read_text().splitlines() if len(line.split()) >= 3],
                            keys)
    lines += stopped_pieces(timing)
    failed = sum(line.startswith("fail") for line in lines)

    # Every step fails only on a failure that is not a known issue, so make
    # and the summary must agree
    if make_status and not failed:
        lines.append(f"fail make ci exited with {make_status} with no failure counted")
    if not lines:
        lines.append("fail no result lines, no step ran")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", nargs="+", metavar="RESULTS",
                        help="mark the known issues in one step's files and fail on any other failure")
    parser.add_argument("--make-status", type=int, default=None, help="exit code of make ci")
    parser.add_argument("--build", default=str(BUILD_ROOT), help="build folder of the run")
    parser.add_argument("--known", default=str(ROOT / "dv" / "known_issues.txt"))
    args = parser.parse_args()
    if args.check:
        return check(args.check)
    build = pathlib.Path(args.build)
    (build / "results").mkdir(parents=True, exist_ok=True)
    lines = summary(build / "results", build / "timing", known_keys(args.known), args.make_status)
    (build / "results" / "all.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        if not line.startswith("pass"):
            print(line)
    passed = sum(line.startswith("pass") for line in lines)
    failed = sum(line.startswith("fail") for line in lines)
    known = sum(line.startswith("known") for line in lines)
    print(f"known issues that do not fail CI: {known}")
    print(f"results: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
