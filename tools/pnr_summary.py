#!/usr/bin/env python3
"""Table of the layouts of make pnr: sign-off figures and result of every unit."""

import argparse
import sys
from pathlib import Path

FIGURES = [
    ("setup_slack_WC", "setup WC"),
    ("hold_slack_WC", "hold WC"),
    ("recovery_slack_WC", "recovery WC"),
    ("removal_slack_WC", "removal WC"),
    ("setup_slack_BC", "setup BC"),
    ("hold_slack_BC", "hold BC"),
    ("recovery_slack_BC", "recovery BC"),
    ("removal_slack_BC", "removal BC"),
    ("unrouted_nets", "unrouted"),
    ("drc_violations", "DRC"),
]


def read_signoff(path):
    values = {}
    if not path.exists():
        return None
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 2:
            values[fields[0]] = fields[1]
    return values


def unit_row(flow_dir, unit):
    result_file = flow_dir / "pnr-all" / f"{unit}.result"
    signoff = read_signoff(flow_dir / "pnr" / f"unit-{unit}" / "signoff" / "signoff.rpt")
    if not result_file.exists():
        return [unit, "fail", "-"] + ["-"] * len(FIGURES) + ["layout did not finish"], False
    result, seconds = (result_file.read_text().split() + ["-"])[:2]
    figures = [signoff.get(key, "missing") if signoff else "-" for key, _ in FIGURES]
    if result == "pass":
        note = "sign-off passed, equivalence proved"
    elif signoff is None:
        note = "stopped before sign-off"
    elif signoff.get("result") != "pass":
        note = "sign-off failed, equivalence not run"
    else:
        note = "sign-off passed, equivalence not proved"
    return [unit, result, seconds] + figures + [note], result == "pass"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flow-dir", required=True, type=Path)
    parser.add_argument("--units", required=True)
    args = parser.parse_args()

    units = args.units.split()
    header = ["unit", "result", "time (s)"] + [name for _, name in FIGURES] + ["note"]
    rows = []
    passed = 0
    for unit in units:
        row, ok = unit_row(args.flow_dir, unit)
        rows.append(row)
        passed += ok
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    print(f"pnr: {passed} of {len(units)} units passed")
    return 0 if passed == len(units) else 1


if __name__ == "__main__":
    sys.exit(main())
