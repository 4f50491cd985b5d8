#!/usr/bin/env python3
# =============================================================================
# results.py : merge check results and apply the known issues
# =============================================================================

import os
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD_ROOT = pathlib.Path(os.environ.get("GDC_BUILD", ROOT / "build")).resolve()


def known_keys():
    keys = {}
    path = ROOT / "dv" / "known_issues.txt"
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
    """Failures listed in the known issues, turned into known lines."""
    keys = known_keys() if keys is None else keys
    marked = []
    for line in lines:
        words = line.split()
        if len(words) >= 3 and words[0] == "fail" and result_key(words) in keys:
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
EXPECTED = ("lint", "model", "test", "test-units", "test4", "test4-top", "elab", "coverage",
            "mutants", "formal")


def main():
    if sys.argv[1:2] == ["--check"]:
        return check(sys.argv[2:])
    results = BUILD_ROOT / "results"
    keys = known_keys()
    lines = [f"fail missing {name}.txt, the step did not run"
             for name in EXPECTED if not (results / f"{name}.txt").exists()]
    for path in sorted(results.glob("*.txt")):
        if path.name == "all.txt":
            continue
        lines += mark_known([line for line in path.read_text().splitlines() if len(line.split()) >= 3],
                            keys)
    (results / "all.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        if not line.startswith("pass"):
            print(line)
    passed = sum(line.startswith("pass") for line in lines)
    failed = sum(line.startswith("fail") for line in lines)
    known = sum(line.startswith("known") for line in lines)
    print(f"known issues that do not fail CI: {known}")
    print(f"results: {passed} passed, {failed} failed")
    return 1 if failed or not lines else 0


if __name__ == "__main__":
    sys.exit(main())
