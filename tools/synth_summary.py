#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

LATCH_CELL = re.compile(r"^D[HL]Lx")
FAILING_SHOWN = 15


class MissingSection(Exception):
    pass


def read(path):
    if not path.is_file():
        raise MissingSection(f"{path.name} was not written")
    return path.read_text()


def find(pattern, text, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise MissingSection(f"no {name}")
    return match.group(1)


def cell_counts(area_text):
    counts = {}
    for line in area_text.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0].isdigit() and re.match(r"^[\d.]+$", fields[1]):
            counts[fields[2]] = counts.get(fields[2], 0) + int(fields[0])
    if not counts:
        raise MissingSection("no cell list in area.rpt")
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run_dir", type=Path)
    parser.add_argument("--macros", default="", help="names of the SRAM macros")
    parser.add_argument("--require-slack", action="store_true",
                        help="fail when the worst setup slack of the report is negative")
    args = parser.parse_args()

    try:
        results = read(args.run_dir / "results.rpt")
        timing = read(args.run_dir / "timing.rpt")
        area_text = read(args.run_dir / "area.rpt")
        log = read(args.run_dir / "synth.log")
        violators = read(args.run_dir / "violators.rpt")

        cells = int(find(r"^cells (\d+)", results, "cell count in results.rpt"))
        registers = int(find(r"^registers (\d+)", results, "register count in results.rpt"))
        area = float(find(r"^area ([\d.]+)", results, "area in results.rpt"))
        worst = find(r"^worst slack (\S+)", timing, "worst slack in timing.rpt")
        tns = find(r"^tns (\S+)", timing, "total negative slack in timing.rpt")
        estimate = find(r"\[FLOW-040\] (.*)$", log, "FLOW-040 note in synth.log")
        counts = cell_counts(area_text)
    except MissingSection as error:
        print(f"synth summary: {error}", file=sys.stderr)
        return 1

    endpoints = re.findall(r"^Endpoint (\S+), slack (\S+), from (\S+)", timing, re.MULTILINE)
    failing = [(end, float(slack), start) for end, slack, start in endpoints if float(slack) < 0]
    violating = re.findall(r"^Endpoint (\S+), slack (\S+), from (\S+)", violators, re.MULTILINE)
    if any(float(slack) >= 0 for _, slack, _ in violating):
        print("synth summary: violators.rpt lists an endpoint that meets the clock", file=sys.stderr)
        return 1
    macros = {name: counts[name] for name in args.macros.split() if name in counts}
    latches = sum(count for name, count in counts.items() if LATCH_CELL.match(name))

    lines = [
        f"cells              {cells}",
        f"registers          {registers}",
        f"area               {area:.1f} um2",
        f"worst setup slack  {worst} ps (slow corner, ideal clock, wires by fan-out)",
        f"total neg. slack   {tns} ps",
        f"layout estimate    {estimate}",
        f"failing endpoints  {len(violating)} in all (violators.rpt)",
        "macros             "
        + (", ".join(f"{name} x{count}" for name, count in sorted(macros.items())) or "none"),
        f"latches            {latches}",
    ]
    if failing:
        lines.append(f"failing endpoints  {len(failing)} of the {len(endpoints)} reported, worst first:")
        for end, slack, start in failing[:FAILING_SHOWN]:
            lines.append(f"  {slack:9.1f} ps  {start} -> {end}")
    summary = "\n".join(lines)
    print(summary)
    (args.run_dir / "summary.txt").write_text(summary + "\n")

    status = 0
    if latches:
        print(f"synth summary: {latches} latch cells in the netlist", file=sys.stderr)
        status = 1
    if args.require_slack and (float(worst) < 0 or violating):
        print(f"synth summary: the clock is missed by {-float(worst):.1f} ps at "
              f"{len(violating)} endpoints", file=sys.stderr)
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
