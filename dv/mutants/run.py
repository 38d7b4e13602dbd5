#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "unit", "kind", "operator", "old", "new", "tests", "waiver"]
COPIED = ("rtl", "dv")
MAX_WAIVERS = 2
RESULT_LINE = re.compile(r"^(PASS|FAIL|KNOWN FAILURE|UNEXPECTED PASS)\s+(\S+)\s+\((.*)\)$")


@dataclass
class Outcome:
    state: str
    detail: str = ""
    seconds: float = 0.0


# TABLE

def read_table(path):
    rows = []
    for raw in path.read_text().splitlines():
        if not raw or raw.startswith("#") or raw.startswith("id\t"):
            continue
        fields = raw.split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def test_names(row):
    return [name for name in row["tests"].split(",") if name and name != "-"]


# COPIES

def make_copy(destination, source=ROOT):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for folder in COPIED:
        shutil.copytree(source / folder, destination / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))


def apply_fault(copy, row):
    """Replace the row's line in the copy. Returns the line number used, or None when it is gone."""
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
    if number not in matches:
        # The file was edited since the draw; accept the line only where it is unambiguous
        if len(matches) != 1:
            return None
        number = matches[0]
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return number


# RUNS

def build_environment(work):
    environment = dict(os.environ)
    if shutil.which("ccache"):
        # Every copy compiles the same runtime library and most of the same model files
        environment["OBJCACHE"] = "ccache"
        environment["CCACHE_DIR"] = str(work / "ccache")
        environment["CCACHE_BASEDIR"] = str(work)
        environment["CCACHE_NOHASHDIR"] = "1"
    return environment


def run_tests(copy, tests, timeout, environment, jobs=1):
    """Run tests of dv/tests.txt in a copy. Returns (bench built, {test: (result, reason, seconds)})."""
    pattern = "^(" + "|".join(re.escape(name) for name in tests) + ")$"
    command = [sys.executable, "dv/run_tests.py", "--filter", pattern, "-j", str(jobs),
               "--timeout", str(timeout), "--build-dir", "build"]
    status = subprocess.run(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, errors="replace", env=environment)
    with (copy / "run.log").open("a") as log:
        log.write(status.stdout)
    built = "BUILD FAILED" not in status.stdout
    results = {}
    for line in status.stdout.splitlines():
        match = RESULT_LINE.match(line.strip())
        if match:
            kind, name, detail = match.groups()
            seconds = re.search(r"([0-9.]+) s", detail)
            results[name] = (kind, detail, float(seconds.group(1)) if seconds else 0.0)
    return built, results


def judge(built, results, tests):
    if not built:
        return Outcome("not built", "build failed")
    for name in tests:
        if name not in results:
            return Outcome("not run", f"{name} gave no result")
        kind, detail, _ = results[name]
        if kind == "FAIL" and not detail.startswith("timed out"):
            return Outcome("killed", f"{name}: {detail.split(';')[0]}")
    timed_out = [name for name in tests if results[name][1].startswith("timed out")]
    if timed_out:
        return Outcome("SURVIVED", f"timed out in {', '.join(timed_out)}")
    return Outcome("SURVIVED", f"passed {', '.join(tests)}")


def run_mutant(row, work, baseline, environment):
    start = time.monotonic()
    copy = work / row["id"]
    # Every mutant starts from the baseline snapshot, so edits to the tree during a run do not mix in
    make_copy(copy, work / "baseline")
    if apply_fault(copy, row) is None:
        return Outcome("line gone", f"{row['file']} no longer holds the line", time.monotonic() - start)
    tests = test_names(row)
    broken = [name for name in tests if baseline.get(name, ("FAIL",))[0] != "PASS"]
    if broken:
        return Outcome("no baseline", f"{', '.join(broken)} fails without the fault")
    # Fastest test first, and stop at the first kill. The bench is built once, because Verilator
    # skips an unchanged model on the later calls.
    results = {}
    outcome = Outcome("not run")
    for name in sorted(tests, key=lambda test: baseline[test][2]):
        # A hung mutant is stopped well after the baseline time, which is no kill
        timeout = max(120.0, 5 * baseline[name][2])
        built, found = run_tests(copy, [name], timeout, environment)
        results.update(found)
        outcome = judge(built, results, list(results) if built else tests)
        if outcome.state in ("killed", "not built", "not run"):
            break
    outcome.seconds = time.monotonic() - start
    if outcome.state == "killed":
        shutil.rmtree(copy / "build", ignore_errors=True)
    return outcome


def main():
    parser = argparse.ArgumentParser(description="Apply each fault of the mutant table to a copy and run its tests.")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--work-dir", type=Path, default=ROOT / "build" / "mutants",
                        help="folder for the copies (default build/mutants)")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--ids", help="comma-separated mutant ids to run")
    parser.add_argument("--units", help="comma-separated units whose mutants run")
    args = parser.parse_args()

    started = time.monotonic()
    rows = read_table(args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids.split(",")]
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units.split(",")]
    if not rows:
        print("no mutant selected")
        return 1
    work = args.work_dir.resolve()
    work.mkdir(parents=True, exist_ok=True)
    environment = build_environment(work)

    # BASELINE
    # Every test must pass on the unchanged RTL, or a failure under a fault says nothing.
    tests = sorted({name for row in rows for name in test_names(row)})
    baseline_copy = work / "baseline"
    make_copy(baseline_copy)
    print(f"baseline: {len(tests)} test(s) on the unchanged RTL", flush=True)
    _, baseline = run_tests(baseline_copy, tests, 1800, environment, args.jobs)
    for name in tests:
        kind, detail, _ = baseline.get(name, ("FAIL", "no result", 0.0))
        if kind != "PASS":
            print(f"baseline FAIL {name} ({detail})", flush=True)

    # MUTANTS
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [(row, pool.submit(run_mutant, row, work, baseline, environment)) for row in rows]
        outcomes = []
        for row, future in futures:
            outcome = future.result()
            outcomes.append((row, outcome))
            state = outcome.state
            if state == "SURVIVED" and row["waiver"]:
                state = "waived"
            print(f"{state:<11} {row['id']}  {row['unit']:<17} {row['file']}:{row['line']}  "
                  f"{row['operator']}  ({outcome.detail}; {outcome.seconds:.0f} s)", flush=True)

    # SUMMARY
    count = {}
    for row, outcome in outcomes:
        state = "waived" if outcome.state == "SURVIVED" and row["waiver"] else outcome.state
        count[state] = count.get(state, 0) + 1
    waivers = sum(bool(row["waiver"]) for row in read_table(args.table))
    parts = [f"{count.get(state, 0)} {state}" for state in ("killed", "SURVIVED", "waived")]
    parts += [f"{value} {state}" for state, value in sorted(count.items())
              if state not in ("killed", "SURVIVED", "waived")]
    print(f"{len(outcomes)} mutants: {', '.join(parts)} in {time.monotonic() - started:.0f} s")
    failed = count.get("SURVIVED", 0) or waivers > MAX_WAIVERS
    failed = failed or any(state not in ("killed", "waived") for state in count)
    if waivers > MAX_WAIVERS:
        print(f"{waivers} waivers in the table, at most {MAX_WAIVERS} allowed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
