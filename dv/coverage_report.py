#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merge coverage databases and check the RTL goals
# =============================================================================

import argparse
import fnmatch
import os
import pathlib
import re
import subprocess
import sys
from collections import defaultdict

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD_ROOT = pathlib.Path(os.environ.get("GDC_BUILD", ROOT / "build")).resolve()

sys.path.insert(0, str(ROOT / "dv"))
from results import mark_known  # noqa: E402
MERGE = "verilator_coverage"
SHIPPED_LIST = ROOT / "rtl" / "gdc_full.f"
NOT_RTL = ("*_checker.sv", "*_bind.sv")


def is_rtl(path):
    name = pathlib.PurePosixPath(path).name
    return path.startswith("rtl/") and not any(fnmatch.fnmatch(name, glob) for glob in NOT_RTL)


def read_points(path):
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, _, count = line[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        yield fields, int(count)


def span(fields):
    lines = []
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_waivers(path):
    waivers = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = re.match(r'(\S+)\s+(\d+)\s+"([^"]+)"\s+(\S.*)', line.strip())
        if not match:
            sys.exit(f"{path.name}:{number}: expected file, line, quoted source text and reason")
        waivers.append({"file": match[1], "line": int(match[2]), "text": match[3],
                        "reason": match[4], "used": 0})
    return waivers


def read_plan(path):
    plan = []
    for line in path.read_text().splitlines():
        if line.strip() and not line.lstrip().startswith("#"):
            name, _, text = line.strip().partition(" ")
            plan.append((name, text.strip()))
    return plan


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    runs = []
    for number in sorted(numbers):
        if runs and number == runs[-1][1] + 1:
            runs[-1][1] = number
        else:
            runs.append([number, number])
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="*")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--waivers", default=str(ROOT / "dv" / "coverage_waivers.txt"))
    parser.add_argument("--plan", default=str(ROOT / "dv" / "cover_points.txt"))
    parser.add_argument("--out", default=str(BUILD_ROOT / "coverage"))
    parser.add_argument("--results", default=str(BUILD_ROOT / "results" / "coverage.txt"))
    args = parser.parse_args()

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    units = args.units or sorted(p.parent.name for p in (ROOT / "dv").glob("*/tb.f"))
    lines = []

    # Merge per testbench, then over all testbenches
    merged = []
    for unit in units:
        tests = sorted((BUILD_ROOT / unit / "cov" / "tests").glob("*.dat"))
        if not tests:
            lines.append(f"fail coverage run {unit} (no passing test wrote a database)")
            continue
        database = BUILD_ROOT / unit / "cov" / "coverage.dat"
        subprocess.run([MERGE, "--write", str(database)] + [str(t) for t in tests], cwd=ROOT,
                       check=True, stdout=subprocess.DEVNULL)
        merged.append(database)
    total = out / "coverage.dat"
    subprocess.run([MERGE, "--write", str(total), "--write-info", str(out / "coverage.info")]
                   + [str(m) for m in merged], cwd=ROOT, check=True, stdout=subprocess.DEVNULL)

    # A waiver holds only while its line still has the expected text
    waivers = read_waivers(pathlib.Path(args.waivers))
    for waiver in waivers:
        source = (ROOT / waiver["file"]).read_text(errors="replace").splitlines()
        number = waiver["line"]
        waiver["holds"] = number <= len(source) and waiver["text"] in source[number - 1]
    active = {(w["file"], w["line"]): w for w in waivers if w["holds"]}

    # Sum every point over instances and builds
    measured = set()
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    cover_hits = defaultdict(int)
    for fields, count in read_points(total):
        kind = fields.get("t", "")
        path = fields.get("f", "")
        if kind == "user":
            cover_hits[fields.get("o", "?")] += count
            continue
        if kind not in ("line", "branch") or not is_rtl(path):
            continue
        measured.add(path)
        waiver = active.get((path, int(fields["l"])))
        if waiver:
            waiver["used"] += 1
            continue
        for number in span(fields):
            line_hits[path, number] += count

        # A case item is a branch arm as much as an if or else
        if kind == "branch" or fields.get("o") == "case":
            branch_hits[path, int(fields["l"]), fields.get("n", ""), fields.get("o", "")] += count

    # Per file, per unit and total figures
    def figure(metric, name, hit, count):
        state = "pass" if percent(hit, count) >= args.goal else "fail"
        return f"{state} coverage {metric} {name} {percent(hit, count):.1f}% ({hit}/{count})"

    tally = defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    for path in sorted(measured):
        file_lines = {n: c for (p, n), c in line_hits.items() if p == path}
        file_branches = [c for key, c in branch_hits.items() if key[0] == path]
        counts = [sum(c > 0 for c in file_lines.values()), len(file_lines),
                  sum(c > 0 for c in file_branches), len(file_branches)]
        parts = path.split("/")
        unit = parts[1] if len(parts) > 2 else "top"
        for key in (unit, "total"):
            tally[key] = [a + b for a, b in zip(tally[key], counts)]
        if counts[1]:
            lines.append(figure("line", path, counts[0], counts[1]))
        if counts[3]:
            lines.append(figure("branch", path, counts[2], counts[3]))
        for first, last in ranges(n for n, c in file_lines.items() if c == 0):
            uncovered.append((last - first + 1, f"{path}:{first}-{last}"))
        for (where, number, _, arm), count in branch_hits.items():
            if where == path and count == 0 and line_hits.get((path, number)):
                uncovered.append((0, f"{path}:{number} {arm} arm"))
    for name in sorted(tally, key=lambda key: (key == "total", key)):
        hit_lines, all_lines, hit_branches, all_branches = tally[name]
        lines.append(figure("line", f"unit {name}" if name != "total" else "total",
                            hit_lines, all_lines))
        lines.append(figure("branch", f"unit {name}" if name != "total" else "total",
                            hit_branches, all_branches))

    # Shipped files with procedural code that no testbench compiled. Verilator
    # gives continuous assignments and instances no points, so a purely
    # structural file such as the top level never shows up.
    procedural = re.compile(r"\b(always|always_ff|always_comb|always_latch|function|initial)\b")
    for entry in SHIPPED_LIST.read_text().split():
        source = ROOT / entry
        if is_rtl(entry) and entry not in measured and procedural.search(source.read_text()):
            lines.append(f"fail coverage line {entry} not measured")

    # Cover points of the plan, then any others
    plan = read_plan(pathlib.Path(args.plan))
    for name, text in plan:
        if name not in cover_hits:
            lines.append(f"fail coverage cover {name} not in the database ({text})")
        else:
            state = "pass" if cover_hits[name] else "fail"
            lines.append(f"{state} coverage cover {name} {cover_hits[name]} hits ({text})")
    planned = {name for name, _ in plan}
    for name in sorted(set(cover_hits) - planned):
        state = "pass" if cover_hits[name] else "fail"
        lines.append(f"{state} coverage cover {name} {cover_hits[name]} hits")

    # A waiver whose line has moved must be looked at again
    for waiver in waivers:
        where = f"{waiver['file']}:{waiver['line']}"
        if not waiver["holds"]:
            lines.append(f"fail coverage waiver {where} no longer holds \"{waiver['text']}\"")
        elif not waiver["used"]:
            lines.append(f"fail coverage waiver {where} matches no coverage point")

    uncovered.sort(key=lambda item: (-item[0], item[1]))
    (out / "uncovered.txt").write_text(
        "".join(f"{size:5d}  {where}\n" for size, where in uncovered))

    lines = mark_known(lines)
    results = pathlib.Path(args.results)
    results.parent.mkdir(parents=True, exist_ok=True)
    results.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    failed = sum(line.startswith("fail") for line in lines)
    known = sum(line.startswith("known") for line in lines)
    print(f"coverage: {len(lines) - failed - known} passed, {failed} failed, {known} known")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
