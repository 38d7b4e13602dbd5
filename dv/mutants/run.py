#!/usr/bin/env python3
import argparse
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

from mutant_table import (MAX_WAIVERS, ROOT, TABLE, TOTAL, is_proof, is_waiver, locate, read_table,
                          test_names)

COPIED = ("rtl", "dv")
RESULT_LINE = re.compile(r"^(PASS|FAIL|KNOWN FAILURE|UNEXPECTED PASS)\s+(\S+)\s+\((.*)\)$")
BUILT_LINE = re.compile(r"^built (\S+) at \d+ s \(verilating (\d+) s, compiling (\d+) s[;)]")
PROOF_SCRIPT = ROOT / "dv" / "mutants" / "prove.py"

# A test may take this many times its baseline time, and never less than the floor, before the
# wall clock stops it. A stopped test is no kill.
TIMEOUT_SCALE = 5.0
TIMEOUT_FLOOR = 120.0

# Results that leave the target passing
GOOD = ("killed", "waived", "proved")


@dataclass
class Outcome:
    state: str
    test: str = "-"
    detail: str = ""
    seconds: float = 0.0


# COPIES

def make_copy(destination, source):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for folder in COPIED:
        shutil.copytree(source / folder, destination / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))


def apply_fault(copy, row):
    """Replace the row's line in the copy. Returns (line number or None, how it was found)."""
    path = copy / row["file"]
    if not path.exists():
        return None, "the file is gone"
    lines = path.read_text().splitlines(keepends=True)
    number, how = locate(row, [line.rstrip("\n") for line in lines])
    if number is None:
        return None, how
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return number, how


def load_runner(copy, name):
    """The test runner of a copy, loaded as a module whose paths point into that copy."""
    spec = importlib.util.spec_from_file_location(f"run_tests_{name}", copy / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    # Data classes look their module up by name while the module is executed
    sys.modules[spec.name] = module
    spec.loader.exec_module(module)
    return module


def build_environment(work):
    environment = dict(os.environ)
    if shutil.which("ccache"):
        # Every copy compiles the same runtime library and most of the same model files
        environment["OBJCACHE"] = "ccache"
        environment["CCACHE_DIR"] = str(work / "ccache")
        environment["CCACHE_BASEDIR"] = str(work)
        environment["CCACHE_NOHASHDIR"] = "1"
    return environment


# BASELINE
# Every named test must pass on the unchanged RTL, or a failure under a fault says nothing.

def run_baseline(copy, tests, jobs, environment):
    pattern = "^(" + "|".join(re.escape(name) for name in tests) + ")$"
    command = [sys.executable, "dv/run_tests.py", "--filter", pattern, "-j", str(jobs),
               "--build-dir", "build"]
    status = subprocess.run(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, errors="replace", env=environment)
    (copy / "run.log").write_text(status.stdout)
    results = {}
    builds = {}
    for line in status.stdout.splitlines():
        match = RESULT_LINE.match(line.strip())
        if match:
            kind, name, detail = match.groups()
            seconds = re.search(r"([0-9.]+) s\b", detail)
            results[name] = (kind, detail, float(seconds.group(1)) if seconds else 0.0)
        match = BUILT_LINE.match(line.strip())
        if match:
            builds[match.group(1)] = float(match.group(2)) + float(match.group(3))
    return results, builds


def expected_seconds(row, benches, baseline, builds):
    """Build and test time of a row on the unchanged RTL, which orders the mutants."""
    names = test_names(row)
    seconds = sum(builds.get(bench, 0.0) for bench in {benches.get(name) for name in names})
    return seconds + sum(baseline.get(name, ("", "", 0.0))[2] for name in names)


def relative_to(path, root):
    try:
        return str(path.relative_to(root))
    except ValueError:
        return str(path)


# ONE MUTANT

def run_mutant(row, work, baseline, build_jobs, load_lock):
    start = time.monotonic()
    outcome = test_mutant(row, work, baseline, build_jobs, load_lock)
    if outcome.state == "SURVIVED" and is_proof(row):
        tested = outcome.detail
        outcome = prove(row, work)
        outcome.detail = f"{tested}; {outcome.detail}"
    elif outcome.state == "SURVIVED" and is_waiver(row):
        outcome.state = "waived"
    outcome.seconds = time.monotonic() - start
    if outcome.state in GOOD:
        shutil.rmtree(work / row["id"] / "build", ignore_errors=True)
    return outcome


def test_mutant(row, work, baseline, build_jobs, load_lock):
    copy = work / row["id"]
    make_copy(copy, work / "baseline")
    number, how = apply_fault(copy, row)
    if number is None:
        return Outcome("line gone", detail=f"{row['file']}: {how}")
    moved = "" if how == "in place" else f"line {row['line']} {how} to {number}; "

    names = test_names(row)
    if not names:
        return Outcome("no test", detail=moved + "the row names no test")
    broken = [name for name in names if baseline.get(name, ("FAIL",))[0] != "PASS"]
    if broken:
        return Outcome("no baseline", detail=moved + f"{', '.join(broken)} fails without the fault")

    # The copy's own runner builds each testbench once, for the tops of the named tests only,
    # and runs the tests against that build.
    with load_lock:
        runner = load_runner(copy, row["id"])
    known = {test.name: test for test in runner.read_tests(runner.TESTS_FILE)}
    tests = [known[name] for name in names if name in known]
    missing = [name for name in names if name not in known]
    if missing:
        return Outcome("no test", detail=moved + f"{', '.join(missing)} not in dv/tests.txt")
    build_root = copy / "build"
    benches = {}
    for test in tests:
        test.seed = runner.test_seed(test.name, 0)
        benches.setdefault(id(test.bench), (test.bench, []))[1].append(test.top)
    for bench, tops in benches.values():
        bench.tops = list(dict.fromkeys(tops))
        runner.build_one(bench, build_root, False, build_jobs)
        if not bench.build_ok:
            errors = "; ".join(runner.build_errors(bench.build_log, limit=2))
            return Outcome("not built", detail=moved + errors[:200])

    # Fastest test first, and stop at the first kill
    timed_out = []
    for test in sorted(tests, key=lambda item: baseline[item.name][2]):
        limit = max(TIMEOUT_FLOOR, TIMEOUT_SCALE * baseline[test.name][2])
        log = build_root / test.bench.build_name / "logs" / f"{test.name}.log"
        command = runner.verilator_command(test, build_root, False)
        result = runner.run_test(test, command, log, limit, runner.FAILURE_PATTERN)
        if result.reason == "timed out":
            timed_out.append(f"{test.name} after {limit:.0f} s")
        elif not result.passed:
            return Outcome("killed", test.name, moved + result.reason)
    if timed_out:
        return Outcome("timed out", detail=moved + "stopped by the wall clock: " + ", ".join(timed_out))
    return Outcome("SURVIVED", detail=moved + f"passed {', '.join(names)}")


def prove(row, work):
    """Run the equivalence proof of a row against its mutated copy."""
    copy = work / row["id"]
    command = [sys.executable, str(PROOF_SCRIPT), "--id", row["id"], "--original", str(work / "baseline"),
               "--mutant", str(copy), "--work-dir", str(copy / "proof")]
    status = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            errors="replace")
    (copy / "proof.log").write_text(status.stdout)
    last = status.stdout.strip().splitlines()[-1:] or ["no output"]
    if status.returncode == 0:
        return Outcome("proved", "proof", last[0])
    return Outcome("not proved", "proof", f"{last[0]} (log {relative(copy / 'proof.log')})")


def relative(path):
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


# REPORT

def print_table(rows, outcomes):
    print()
    print(f"{'id':<5} {'unit':<18} {'result':<12} {'test':<24} detail")
    for row in rows:
        outcome = outcomes[row["id"]]
        print(f"{row['id']:<5} {row['unit']:<18} {outcome.state:<12} {outcome.test:<24} "
              f"{outcome.detail} ({outcome.seconds:.0f} s)")


def main():
    parser = argparse.ArgumentParser(description="Apply each fault of the mutant table to a copy and run its tests.")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--work-dir", type=Path, default=ROOT / "build" / "mutants",
                        help="folder for the copies (default build/mutants)")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="mutants run at once (default: number of CPUs)")
    parser.add_argument("--build-jobs", type=int, default=1, help="compile jobs of each mutant's build")
    parser.add_argument("--ids", help="comma-separated mutant ids to run")
    parser.add_argument("--units", help="comma-separated units whose mutants run")
    args = parser.parse_args()

    started = time.monotonic()
    # The table is committed before any run, so that a result always belongs to a recorded draw
    status = subprocess.run(["git", "-C", str(ROOT), "status", "--porcelain", "--", str(args.table.resolve())],
                            capture_output=True, text=True)
    if status.returncode != 0 or status.stdout.strip():
        print(f"mutants: FAIL, {relative(args.table.resolve())} is not committed "
              f"({status.stdout.strip() or status.stderr.strip()})")
        return 1
    table = read_table(args.table)
    rows = table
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
    os.environ.update(environment)
    jobs = max(1, args.jobs)

    # BASELINE
    tests = sorted({name for row in rows for name in test_names(row)})
    baseline_copy = work / "baseline"
    make_copy(baseline_copy, ROOT)
    print(f"baseline: {len(tests)} test(s) on the unchanged RTL", flush=True)
    baseline, builds = run_baseline(baseline_copy, tests, jobs, environment) if tests else ({}, {})
    for name in tests:
        kind, detail, _ = baseline.get(name, ("FAIL", "no result", 0.0))
        if kind != "PASS":
            print(f"baseline {kind} {name} ({detail})", flush=True)

    # MUTANTS
    print(f"mutants: {len(rows)} on {jobs} job(s)", flush=True)
    outcomes = {}
    lock = threading.Lock()
    # Proofs and the rows of the slowest testbenches start first, so that none of them is left to
    # run alone at the end.
    runner = load_runner(baseline_copy, "baseline")
    benches = {test.name: relative_to(test.bench.directory, baseline_copy)
               for test in runner.read_tests(runner.TESTS_FILE)}
    order = sorted(rows, key=lambda row: (not is_proof(row), -expected_seconds(row, benches, baseline, builds)))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {row["id"]: pool.submit(run_mutant, row, work, baseline, args.build_jobs, lock)
                   for row in order}
        for row in rows:
            try:
                outcome = futures[row["id"]].result()
            except Exception as error:  # a crash of the runner is a failed check, never a skip
                outcome = Outcome("error", detail=f"{type(error).__name__}: {error}")
            outcomes[row["id"]] = outcome
            print(f"{outcome.state:<11} {row['id']}  {row['unit']:<17} {outcome.test}  "
                  f"({outcome.detail}; {outcome.seconds:.0f} s)", flush=True)

    # SUMMARY
    print_table(rows, outcomes)
    count = {}
    for outcome in outcomes.values():
        count[outcome.state] = count.get(outcome.state, 0) + 1
    parts = [f"{value} {state}" for state, value in sorted(count.items())]
    print(f"\n{len(rows)} mutants: {', '.join(parts)} in {time.monotonic() - started:.0f} s")

    failed = False
    bad = [row["id"] for row in rows if outcomes[row["id"]].state not in GOOD]
    if bad:
        failed = True
        print(f"FAILED: {', '.join(bad)} neither killed, proved nor waived")
    waivers = [row["id"] for row in table if is_waiver(row)]
    if len(waivers) > MAX_WAIVERS:
        failed = True
        print(f"FAILED: {len(waivers)} waivers in the table ({', '.join(waivers)}), at most {MAX_WAIVERS}")
    if len(table) != TOTAL:
        failed = True
        print(f"FAILED: the table holds {len(table)} rows, not {TOTAL}; draw.py --add draws the missing ones")
    gone = [row["id"] for row in rows if outcomes[row["id"]].state in ("line gone", "not built")]
    if gone:
        print(f"rows to remove, then draw again with draw.py --add: {', '.join(gone)}")
    print("mutants: FAIL" if failed else "mutants: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
