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
    for line in (ROOT / "dv" / "known_issues.txt").read_text().splitlines():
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


# Every CI step writes one of these, so a missing file is a step that did not run
EXPECTED = ("lint", "model", "test", "test4", "test4-top", "elab", "coverage", "mutants",
            "formal")


def main():
    results = BUILD_ROOT / "results"
    keys = known_keys()
    lines = [f"fail missing {name}.txt, the step did not run"
             for name in EXPECTED if not (results / f"{name}.txt").exists()]
    for path in sorted(results.glob("*.txt")):
        if path.name == "all.txt":
            continue
        for line in path.read_text().splitlines():
            words = line.split()
            if len(words) < 3:
                continue
            if words[0] == "fail" and result_key(words) in keys:
                line = "known " + line[len("fail "):] + f" ({keys[result_key(words)]})"
            lines.append(line)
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
