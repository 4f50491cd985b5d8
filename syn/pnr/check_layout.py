#!/usr/bin/env python3
# =============================================================================
# check_layout.py : sign-off checks on the layout reports of one unit
# =============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# Metric, stage file, most allowed value
METRIC_LIMITS = [
    ("finish__timing__drv__setup_violation_count", "6_report.json",  0),
    ("finish__timing__drv__hold_violation_count",  "6_report.json",  0),
    ("detailedroute__route__drc_errors",           "5_2_route.json", 0),
    ("detailedroute__antenna__violating__nets",    "5_2_route.json", 0),
    ("globalroute__design__violations",            "5_1_grt.json",   0),
]

SIGNOFF_LINE = re.compile(r"^(?:=== corner (\w+)|=== end|(worst|total) slack (max|min) (-?[\d.]+|INF))$")

# A router violation opens with its type, and its details are indented
DRC_TYPE = re.compile(r"^violation type: (.+)$")
DRC_DETAIL = re.compile(r"^\s+(srcs|bbox|layer|comment|congestion information)\b")


def read_metrics(path, failures):
    if not path.is_file():
        failures.append(f"{path.name} missing")
        return {}
    return json.loads(path.read_text())


def read_signoff(path, failures):
    """Worst setup and hold slack of each corner, in picoseconds, and the
    total negative slack where the report gives it."""
    slacks = {}
    if not path.is_file():
        failures.append(f"{path.name} missing")
        return slacks
    corner = None
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = SIGNOFF_LINE.match(line.strip())
        if not match:
            failures.append(f"{path.name}:{number}: unparsed line '{line.strip()}'")
            continue
        if match.group(1):
            corner = match.group(1)
            slacks[corner] = {}
        elif match.group(2):
            if corner is None:
                failures.append(f"{path.name}:{number}: slack outside a corner section")
                continue
            kind = "setup" if match.group(3) == "max" else "hold"
            if match.group(2) == "total":
                kind += "_tns"
            slacks[corner][kind] = float("inf") if match.group(4) == "INF" else float(match.group(4))
        else:
            ended = True
    if not ended:
        failures.append(f"{path.name}: no end line, the report was cut short")
    for name in CORNERS:
        for kind in ("setup", "hold"):
            if kind not in slacks.get(name, {}):
                failures.append(f"{path.name}: no {kind} slack for corner {name}")
    return slacks


def count_drc(path, failures):
    if not path.is_file():
        failures.append(f"{path.name} missing")
        return None
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if DRC_TYPE.match(line):
            count += 1
        elif line.strip() and not DRC_DETAIL.match(line):
            failures.append(f"{path.name}:{number}: unparsed line '{line.strip()}'")
    return count


def main():
    if len(sys.argv) != 3:
        print("usage: check_layout.py WORK_DIR UNIT", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    unit = sys.argv[2]
    logs = work / "logs" / "asap7" / f"gdc_{unit}" / "base"
    reports = work / "reports" / "asap7" / f"gdc_{unit}" / "base"
    failures = []
    figures = []

    # Size
    final = read_metrics(logs / "6_report.json", failures)
    for metric, label in (("finish__design__instance__count__stdcell", "cells"),
                          ("finish__design__instance__count__macros", "macros"),
                          ("finish__design__instance__area", "area"),
                          ("finish__design__instance__utilization", "density")):
        if metric in final:
            figures.append(f"{label}={float(final[metric]):g}")
        elif final:
            failures.append(f"{metric} missing")

    # Timing at each corner, in ps
    slacks = read_signoff(reports / "6_signoff.rpt", failures)
    for name in CORNERS:
        for kind in ("setup", "hold"):
            value = slacks.get(name, {}).get(kind)
            if value is None:
                continue
            figures.append(f"{kind}_{name}={value:g}")
            if value < 0:
                failures.append(f"{kind} slack {value:g} ps at {name}")
            total = slacks.get(name, {}).get(f"{kind}_tns")
            if total is not None:
                figures.append(f"{kind}_tns_{name}={total:g}")

    # Router violations, from the report and from the metrics
    drc = count_drc(reports / "5_route_drc.rpt", failures)
    if drc is not None:
        figures.append(f"drc={drc}")
        if drc > 0:
            failures.append(f"{drc} router DRC violations")

    stages = {}
    for metric, stage, most in METRIC_LIMITS:
        if stage not in stages:
            stages[stage] = read_metrics(logs / stage, failures)
        metrics = stages[stage]
        if not metrics:
            continue
        if metric not in metrics:
            failures.append(f"{metric} missing")
            continue
        value = float(metrics[metric])
        if value > most:
            failures.append(f"{metric} {value:g} above {most:g}")

    if drc is not None and stages.get("5_2_route.json"):
        metric = stages["5_2_route.json"].get("detailedroute__route__drc_errors")
        if metric is not None and int(float(metric)) != drc:
            failures.append(f"DRC report holds {drc} violations, the metrics {metric}")

    verdict = "fail" if failures else "pass"
    print(f"{verdict} pnr {unit}: " + " ".join(figures))
    for failure in dict.fromkeys(failures):
        print(f"  {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
