#!/usr/bin/env python3
# =============================================================================
# check_layout.py : sign-off checks on the flow metrics of one unit
# =============================================================================

import json
import sys
from pathlib import Path

# Metric, stage file, least allowed value, most allowed value
CHECKS = [
    ("finish__timing__setup__ws",                   "6_report.json",  0.0, None),
    ("finish__timing__hold__ws",                    "6_report.json",  0.0, None),
    ("finish__timing__drv__setup_violation_count",  "6_report.json",  None, 0),
    ("finish__timing__drv__hold_violation_count",   "6_report.json",  None, 0),
    ("detailedroute__route__drc_errors",            "5_2_route.json", None, 0),
    ("detailedroute__antenna__violating__nets",     "5_2_route.json", None, 0),
    ("globalroute__design__violations",             "5_1_grt.json",   None, 0),
]


def main():
    logs = Path(sys.argv[1])
    unit = sys.argv[2]
    failures = []
    figures = []

    for metric, stage, least, most in CHECKS:
        path = logs / stage
        if not path.is_file():
            failures.append(f"{stage} missing")
            continue
        metrics = json.loads(path.read_text())
        if metric not in metrics:
            failures.append(f"{metric} missing")
            continue
        value = float(metrics[metric])
        figures.append(f"{metric.split('__', 1)[1]}={value:g}")
        if least is not None and value < least:
            failures.append(f"{metric} {value:g} below {least:g}")
        if most is not None and value > most:
            failures.append(f"{metric} {value:g} above {most:g}")

    report = json.loads((logs / "6_report.json").read_text()) if (logs / "6_report.json").is_file() else {}
    cells = report.get("finish__design__instance__count__stdcell")
    area = report.get("finish__design__instance__area")
    if cells is not None:
        figures.insert(0, f"stdcells={cells:g} area={area:g}")

    verdict = "fail" if failures else "pass"
    print(f"{verdict} pnr {unit}: " + " ".join(figures))
    for failure in failures:
        print(f"  {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
