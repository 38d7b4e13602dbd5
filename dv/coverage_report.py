#!/usr/bin/env python3
import argparse
import json
import re
import subprocess
import sys
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
# Set by main from the tier: build/cov for CI's tier, build/cov-all for make regress
COVERAGE_ROOT = run_tests.coverage_root("ci")
EXCLUSIONS_FILE = ROOT / "dv" / "coverage_exclusions.txt"
REQUIRED_PERCENT = 90.0

# Design files count, the macro models beside them do not
RTL_PATTERN = re.compile(r"^rtl/(common/)?[^/]+\.s?v$")
COVER_TYPES = ("user", "covergroup")
# Arms of a point as Verilator names them in the o field
ARMS = ("block", "if", "else", "elsif", "cond_then", "cond_else", "case")
MIN_REASON_WORDS = 3


class CoverageError(Exception):
    pass


@dataclass
class Point:
    kind: str
    file: str
    line: int
    column: int
    arm: str
    span: list[int]
    name: str
    counts: dict = field(default_factory=dict)

    @property
    def hit(self):
        return any(self.counts.values())

    def where(self):
        return f"{self.file}:{self.line} {self.arm}"


@dataclass
class Exclusion:
    number: int
    kind: str
    target: str
    arm: str
    reason: str
    matched: int = 0


# DATA

def parse_span(text, line):
    lines = []
    for part in (text or "").split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines += range(int(low), int(high or low) + 1)
    return lines or [line]


def read_points(path):
    """Points of a merged data file, each with its count per instance."""
    points = {}
    for number, raw in enumerate(path.read_text(encoding="latin-1").splitlines(), 1):
        if raw.startswith("#") or not raw.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", raw)
        if not match:
            raise CoverageError(f"{path.name}:{number}: unparsed line")
        fields = {}
        for part in match.group(1).split("\x01")[1:]:
            key, _, value = part.partition("\x02")
            fields[key] = value
        kind = fields.get("t", "")
        if kind in COVER_TYPES:
            name = fields.get("h", "")
            key = (kind, name)
            arm = fields.get("bin", fields.get("o", ""))
        else:
            name = fields.get("h", "")
            arm = fields.get("o", "")
            key = (kind, fields.get("f"), fields.get("l"), fields.get("n"), arm)
        try:
            line = int(fields.get("l", "0"))
            column = int(fields.get("n", "0"))
        except ValueError:
            raise CoverageError(f"{path.name}:{number}: bad line or column") from None
        point = points.get(key)
        if point is None:
            point = points[key] = Point(kind, fields.get("f", ""), line, column, arm,
                                        parse_span(fields.get("S"), line), name)
        instance = fields.get("h", "") if kind not in COVER_TYPES else ""
        point.counts[instance] = point.counts.get(instance, 0) + int(match.group(2))
    return list(points.values())


# EXCLUSIONS

def read_exclusions(path):
    """Lines of FILE:LINE ARM REASON for design points and cover NAME REASON for cover points."""
    if not path.exists():
        raise CoverageError(f"missing exclusion file {run_tests.relative(path)}")
    exclusions = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if words[0] == "cover":
            if len(words) < 2:
                raise CoverageError(f"{path.name}:{number}: cover needs a point name")
            kind, target, arm, reason = "cover", words[1], "", " ".join(words[2:])
        else:
            if len(words) < 2 or not re.fullmatch(r"rtl/\S+:\d+", words[0]) or words[1] not in ARMS:
                raise CoverageError(f"{path.name}:{number}: expected FILE:LINE ARM REASON or "
                                    f"cover NAME REASON, arms are {', '.join(ARMS)}")
            kind, target, arm, reason = "design", words[0], words[1], " ".join(words[2:])
        if len(reason.split()) < MIN_REASON_WORDS:
            raise CoverageError(f"{path.name}:{number}: {target} is excluded without a reason")
        exclusions.append(Exclusion(number, kind, target, arm, reason))
    return exclusions


def excluded_by(point, exclusions):
    for exclusion in exclusions:
        if exclusion.kind == "cover" and point.kind in COVER_TYPES and point.name == exclusion.target:
            return exclusion
        if (exclusion.kind == "design" and point.kind in ("line", "branch")
                and f"{point.file}:{point.line}" == exclusion.target and point.arm == exclusion.arm):
            return exclusion
    return None


# FIGURES

def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def design_figures(points, excluded):
    """Lines and branches of the RTL, counted over instances and per instance."""
    line_state = defaultdict(lambda: [False, True])  # (file, line) -> hit, every point excluded
    branches = {"covered": 0, "total": 0}
    per_instance = {"line": [0, 0], "branch": [0, 0]}
    for point in points:
        is_excluded = id(point) in excluded
        if point.kind == "line":
            for line in point.span:
                state = line_state[(point.file, line)]
                state[0] = state[0] or point.hit
                state[1] = state[1] and is_excluded
        # Case items are line points in Verilator and count as branches as well
        if point.kind == "branch" or point.arm == "case":
            if not is_excluded:
                branches["total"] += 1
                branches["covered"] += point.hit
        if not is_excluded:
            counted = per_instance[point.kind]
            counted[0] += sum(1 for count in point.counts.values() if count)
            counted[1] += len(point.counts)
    lines_total = sum(1 for hit, all_excluded in line_state.values() if not all_excluded)
    lines_covered = sum(1 for hit, all_excluded in line_state.values() if hit and not all_excluded)
    return {
        "lines": (lines_covered, lines_total),
        "branches": (branches["covered"], branches["total"]),
        "line points per instance": tuple(per_instance["line"]),
        "branch points per instance": tuple(per_instance["branch"]),
    }


def file_table(points, excluded):
    rows = []
    for name in sorted({point.file for point in points}):
        figures = design_figures([point for point in points if point.file == name], excluded)
        rows.append((name, figures["lines"], figures["branches"]))
    return rows


# RUN STATE

def check_run(manifest_path, tests, tier):
    """Problems that keep the data of the last run from giving the figures of the whole tier."""
    if not manifest_path.exists():
        return ["no instrumented run of the suite"]
    manifest = json.loads(manifest_path.read_text())
    problems = []
    if manifest.get("tier", "all") != tier:
        problems.append(f"the last run was of the tier {manifest.get('tier', 'all')}, not {tier}")
    if not manifest.get("whole_suite"):
        problems.append(f"the last run was not the whole suite (filter {manifest.get('filter')!r}, "
                        f"seed {manifest.get('seed')})")
    if manifest.get("digest") != run_tests.source_digest():
        problems.append("sources changed since the last run")
    missing = [test.name for test in tests if test.name not in manifest.get("tests", {})]
    if missing:
        problems.append(f"{len(missing)} test(s) of the list were not run: {' '.join(missing[:5])}")
    return problems


def main():
    parser = argparse.ArgumentParser(
        description="Line, branch and cover point coverage of the whole suite, from the data of "
                    "the last instrumented run, which is repeated first when it is missing or stale.")
    parser.add_argument("--rerun", action="store_true", help="run the suite even when the data is current")
    parser.add_argument("--no-rerun", action="store_true",
                        help="fail when the data is missing or stale instead of running the suite")
    parser.add_argument("--exclusions", type=Path, default=EXCLUSIONS_FILE)
    parser.add_argument("-j", "--jobs", type=int, help="passed to the test runner")
    parser.add_argument("--tier", choices=run_tests.TIERS, default="ci",
                        help="the tier whose run is reported: 'ci' (CI's make test, in build/cov, the "
                             "default) or 'all' (make regress, in build/cov-all)")
    args = parser.parse_args()
    global COVERAGE_ROOT
    COVERAGE_ROOT = run_tests.coverage_root(args.tier)

    failures = []
    try:
        tests = [test for test in run_tests.read_tests(run_tests.TESTS_FILE) if args.tier in test.tiers]
    except (run_tests.ConfigError, OSError) as error:
        print(f"coverage: {error}")
        return 1
    manifest_path = COVERAGE_ROOT / run_tests.COVERAGE_MANIFEST

    # SUITE
    problems = ["a new run was asked for"] if args.rerun else check_run(manifest_path, tests, args.tier)
    if problems and args.no_rerun and not args.rerun:
        print("coverage: FAILED, " + "; ".join(problems))
        return 1
    if problems:
        print("coverage: running the suite, because " + "; ".join(problems), flush=True)
        command = [sys.executable, str(ROOT / "dv" / "run_tests.py"), "--coverage", "--tier", args.tier]
        if args.jobs:
            command += ["-j", str(args.jobs)]
        subprocess.run(command, cwd=ROOT)
        problems = check_run(manifest_path, tests, args.tier)
        if problems:
            print("coverage: FAILED, " + "; ".join(problems))
            return 1
    else:
        print(f"coverage: data of the last run of the tier {args.tier}, {len(tests)} tests "
              f"({run_tests.relative(manifest_path)})")

    manifest = json.loads(manifest_path.read_text())
    data_files = []
    for name, state in manifest["tests"].items():
        if state["passed"] and not state["data"]:
            failures.append(f"{name} passed but wrote no coverage data")
        elif not state["passed"] and not state["known_failure"]:
            failures.append(f"{name} failed ({state['reason']})")
        elif not state["passed"]:
            print(f"note: known failure {name} "
                  f"{'adds its data up to the stop' if state['data'] else 'wrote no data and adds nothing'}")
        if state["data"]:
            data_files.append(COVERAGE_ROOT / state["data"])

    # MERGE
    merged = COVERAGE_ROOT / "merged.dat"
    status = subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data_files)],
                            cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if status.returncode != 0 or not merged.exists():
        print(status.stdout)
        print("coverage: FAILED, the merge of the data files failed")
        return 1

    try:
        points = read_points(merged)
        exclusions = read_exclusions(args.exclusions)
    except (CoverageError, OSError) as error:
        print(f"coverage: FAILED, {error}")
        return 1

    design = [point for point in points if point.kind in ("line", "branch") and RTL_PATTERN.match(point.file)]
    cover = [point for point in points if point.kind in COVER_TYPES]
    if not design:
        print("coverage: FAILED, the data holds no point of the RTL")
        return 1

    excluded = {}
    for point in design + cover:
        exclusion = excluded_by(point, exclusions)
        if exclusion:
            exclusion.matched += 1
            excluded[id(point)] = exclusion
            if point.hit:
                failures.append(f"excluded point was hit: {point.where() if point.kind not in COVER_TYPES else point.name} "
                                f"({run_tests.relative(args.exclusions)}:{exclusion.number})")
    for exclusion in exclusions:
        if not exclusion.matched:
            failures.append(f"exclusion matches no point: {exclusion.target} {exclusion.arm} "
                            f"({run_tests.relative(args.exclusions)}:{exclusion.number})")

    # RTL alone, for the annotated sources and the LCOV file
    rtl_data = COVERAGE_ROOT / "rtl.dat"
    with merged.open(encoding="latin-1") as source, rtl_data.open("w", encoding="latin-1") as target:
        for raw in source:
            file_match = re.search("\x01f\x02([^\x01']*)", raw)
            if raw.startswith("#") or (file_match and RTL_PATTERN.match(file_match.group(1))):
                target.write(raw)
    subprocess.run(["verilator_coverage", "--annotate", str(COVERAGE_ROOT / "annotated"), "--write-info",
                    str(COVERAGE_ROOT / "coverage.info"), str(rtl_data)], cwd=ROOT,
                   stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)

    # REPORT
    print(f"\n{'file':<34}{'lines':>14}{'':>9}{'branches':>14}")
    for name, (lines_hit, lines_total), (branches_hit, branches_total) in file_table(design, excluded):
        print(f"{name:<34}{lines_hit:>7}/{lines_total:<6}{percent(lines_hit, lines_total):6.1f} %"
              f"{branches_hit:>7}/{branches_total:<6}{percent(branches_hit, branches_total):6.1f} %")
    figures = design_figures(design, excluded)
    print()
    for label, (hit, total) in figures.items():
        value = percent(hit, total)
        verdict = "" if value >= REQUIRED_PERCENT else f"  below {REQUIRED_PERCENT:.0f} %"
        print(f"RTL {label:<28}{hit:>6} of {total:<6}{value:6.1f} %{verdict}")
        if value < REQUIRED_PERCENT:
            failures.append(f"RTL {label} at {value:.1f} %, below {REQUIRED_PERCENT:.0f} %")

    print(f"\n{len(excluded)} point(s) excluded by {len(exclusions)} entries of "
          f"{run_tests.relative(args.exclusions)}")
    missed = [point for point in design if not point.hit and id(point) not in excluded]
    if missed:
        print("RTL points hit in no instance and not excluded:")
        for point in sorted(missed, key=lambda point: (point.file, point.line, point.column)):
            print(f"  {point.kind:<7}{point.where()}")

    cover_hit = sum(point.hit for point in cover if id(point) not in excluded)
    cover_total = sum(id(point) not in excluded for point in cover)
    print(f"\ncover points {cover_hit} of {cover_total} hit, "
          f"{sum(id(point) in excluded for point in cover)} excluded")
    for point in sorted(cover, key=lambda point: point.name):
        if not point.hit and id(point) not in excluded:
            print(f"  not hit {point.name} ({point.file}:{point.line})")
            failures.append(f"cover point {point.name} not hit")

    if failures:
        print("\ncoverage: FAILED")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print("\ncoverage: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
