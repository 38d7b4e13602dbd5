#!/usr/bin/env python3
import argparse
import ast
import importlib.util
import json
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
HERE = ROOT / "dv" / "mutants"
# The commit of the last release, against which the tier ci decides what changed
REFERENCE_FILE = HERE / "reference.txt"
# The test that killed each row in the last run of the whole table (make regress)
KILLS_FILE = HERE / "kills.tsv"
PROOFS_FILE = HERE / "proofs.tsv"
# A proof depends on its job, its harnesses, the proof script, the files the job reads and the
# function of the formal flow that strips the assertions from them
PROOF_FILES = ("dv/mutants/prove.py",)
STRIP_SOURCE = ("formal/run.py", "strip_assertions")
RTL_LISTS = ("rtl/tt_default.f", "rtl/common/macros/models.f")
TIERS = ("ci", "all")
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


def build_environment(runner):
    """The build environment of every copy: the test step's own ccache under build/ccache.

    The copies build with the flags of the test step (coverage counters included) into the same
    relative folder, build/cov, so a mutant compiles only the files that its fault changed and
    finds every other object of its testbench in the cache that the test step filled."""
    environment = dict(os.environ)
    for name in ("CCACHE_DIR", "CCACHE_BASEDIR"):
        environment.pop(name, None)
    return runner.ccache_environment(environment, runner.CCACHE_DIR, ROOT)


# REFERENCE AND RECORDS

def read_reference(path=REFERENCE_FILE):
    """The commit of the last release, or None."""
    if not path.exists():
        return None
    for raw in path.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line:
            return line.split()[0]
    return None


def unchanged_since(commit, paths):
    """True when every path is the same in the work tree as in the commit, None when git cannot tell."""
    if not commit:
        return None
    known = subprocess.run(["git", "-C", str(ROOT), "cat-file", "-e", f"{commit}^{{commit}}"],
                           capture_output=True)
    if known.returncode != 0:
        return None
    status = subprocess.run(["git", "-C", str(ROOT), "diff", "--quiet", commit, "--", *sorted(set(paths))],
                            capture_output=True)
    if status.returncode not in (0, 1):
        return None
    # Files that the commit did not have count as changed, even while git does not track them
    added = subprocess.run(["git", "-C", str(ROOT), "ls-files", "--others", "--exclude-standard", "--",
                            *sorted(set(paths))], capture_output=True, text=True)
    return status.returncode == 0 and not added.stdout.strip()


def function_source(text, name):
    """The source text of one top-level function of a Python file, or None."""
    try:
        tree = ast.parse(text)
    except SyntaxError:
        return None
    for node in tree.body:
        if isinstance(node, ast.FunctionDef) and node.name == name:
            return ast.get_source_segment(text, node)
    return None


def strip_unchanged(commit):
    """True when the assertion stripping of the formal flow reads as it did in the commit."""
    path, name = STRIP_SOURCE
    before = subprocess.run(["git", "-C", str(ROOT), "show", f"{commit}:{path}"], capture_output=True,
                            text=True)
    if before.returncode != 0:
        return False
    old = function_source(before.stdout, name)
    return old is not None and old == function_source((ROOT / path).read_text(), name)


def proof_unchanged(row, commit):
    """True when the row's proof would read exactly what it read in the commit."""
    return unchanged_since(commit, proof_inputs(row)) is True and strip_unchanged(commit)


def rtl_path(name):
    """The RTL file of a base name, from the project's file lists."""
    for listing in RTL_LISTS:
        for raw in (ROOT / listing).read_text().splitlines():
            line = raw.split("//", 1)[0].split("#", 1)[0].strip()
            if line and Path(line).name == name:
                return line
    return None


def proof_inputs(row):
    """Every file whose content the row's proof depends on, relative to the root."""
    job = HERE / f"{row['id']}.eqy"
    files = [str(job.relative_to(ROOT)), *PROOF_FILES]
    files += [str(path.relative_to(ROOT)) for path in HERE.glob(f"{row['id']}_*.sv")]
    if job.exists():
        for name in sorted(set(re.findall(r"\bgold/(\S+?\.s?v)\b", job.read_text()))):
            path = rtl_path(name)
            files.append(path if path else f"rtl/{name}")
    return files


def bench_inputs(runner, tests):
    """Every source of the testbenches of the given tests, relative to the root."""
    files = set()
    for test in tests:
        for entry in runner.bench_sources(test.bench):
            if isinstance(entry, Path):
                files.add(relative_to(entry, runner.ROOT))
    return sorted(files)


def read_pairs(path):
    """{row id: second word} of a record file, comments and short lines left out."""
    pairs = {}
    if path.exists():
        for raw in path.read_text().splitlines():
            words = raw.split("#", 1)[0].split()
            if len(words) >= 2:
                pairs[words[0]] = words[1]
    return pairs


def read_kills(path=KILLS_FILE):
    return read_pairs(path)


def read_proofs(path=PROOFS_FILE):
    """The commit on which each proof row was last proved, by row id."""
    return read_pairs(path)


def write_proofs(path, proofs):
    lines = ["# The commit on which the proof of each row of dv/mutants/mutants.tsv last passed, written by",
             "# dv/mutants/run.py --record-kills when the row's eqy job and every file it reads were",
             "# committed. The tier ci carries a proof over without a run while all of these are unchanged",
             "# since its commit; a row without a line uses dv/mutants/reference.txt."]
    lines += [f"{key}\t{proofs[key]}" for key in sorted(proofs)]
    path.write_text("\n".join(lines) + "\n")


def write_kills(path, rows, outcomes, previous, commit, tier):
    lines = ["# The test that killed each row of dv/mutants/mutants.tsv, written by dv/mutants/run.py",
             "# (make regress records it with --record-kills). The tier ci runs this test first and the",
             "# row's other tests only when it does not kill. Rows without a line run every named test,",
             "# fastest first.",
             f"# recorded on commit {commit or 'unknown'}, tier {tier}"]
    for row in rows:
        outcome = outcomes.get(row["id"])
        if outcome and outcome.state == "killed":
            lines.append(f"{row['id']}\t{outcome.test}")
        elif row["id"] in previous and not outcome:
            lines.append(f"{row['id']}\t{previous[row['id']]}")
    path.write_text("\n".join(lines) + "\n")


# BASELINE
# Every named test must pass on the unchanged RTL, or a failure under a fault says nothing.

# The copies build into the folder of the test step of their tier (build/cov for CI, build/cov-all
# for make regress), so that their compile commands are those that filled the cache.
BUILD_DIR = "build/cov"


def run_baseline(copy, tests, jobs, environment):
    pattern = "^(" + "|".join(re.escape(name) for name in tests) + ")$"
    command = [sys.executable, "dv/run_tests.py", "--filter", pattern, "-j", str(jobs),
               "--coverage", "--build-dir", BUILD_DIR]
    status = subprocess.run(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, errors="replace", env=environment)
    with (copy / "run.log").open("a") as log:
        log.write(status.stdout)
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


def manifest_baseline(runner):
    """Results of the last instrumented run of either tier when it ran on the present sources.

    The test step of CI has just run its tier on the same RTL with the same build flags, so its
    results serve as the baseline of the tests it ran, and only the others are run here."""
    digest = None
    results = {}
    for tier in reversed(runner.TIERS):
        path = runner.coverage_root(tier) / runner.COVERAGE_MANIFEST
        try:
            manifest = json.loads(path.read_text())
        except (OSError, ValueError):
            continue
        digest = digest or runner.source_digest()
        if manifest.get("digest") != digest or manifest.get("seed", 0) != 0:
            continue
        for name, state in manifest.get("tests", {}).items():
            if "seconds" not in state or name in results:
                continue
            kind = "PASS" if state["passed"] else ("KNOWN FAILURE" if state["known_failure"] else "FAIL")
            results[name] = (kind, f"{relative(path)}: {state['reason']}", float(state["seconds"]))
    return results


class Baseline:
    """Every named test on the unchanged RTL, taken from the test step's run or run here once."""

    def __init__(self, copy, jobs, environment, known):
        self.copy = copy
        self.jobs = jobs
        self.environment = environment
        self.results = dict(known)
        self.builds = {}
        self.lock = threading.Lock()

    def ensure(self, names):
        with self.lock:
            missing = sorted(set(names) - set(self.results))
            if not missing:
                return []
            results, builds = run_baseline(self.copy, missing, self.jobs, self.environment)
            for name in missing:
                self.results[name] = results.get(name, ("FAIL", "no result", 0.0))
            self.builds.update(builds)
            return missing

    def get(self, name, default=None):
        return self.results.get(name, default)

    def __getitem__(self, name):
        return self.results[name]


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

@dataclass
class Plan:
    """How one row runs: its recorded killing test first, or every test fastest first, and then
    its proof, unless the tier ci carries the proof over unchanged."""
    first: str | None = None
    carried: str = ""


def run_mutant(row, work, baseline, build_jobs, load_lock, plan):
    start = time.monotonic()
    if plan.carried:
        return Outcome("proved", "proof", plan.carried, time.monotonic() - start)
    outcome = test_mutant(row, work, baseline, build_jobs, load_lock, plan)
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


def test_mutant(row, work, baseline, build_jobs, load_lock, plan):
    copy = work / row["id"]
    make_copy(copy, work / "baseline")
    number, how = apply_fault(copy, row)
    if number is None:
        return Outcome("line gone", detail=f"{row['file']}: {how}")
    moved = "" if how == "in place" else f"line {row['line']} {how} to {number}; "

    names = test_names(row)
    if not names:
        return Outcome("no test", detail=moved + "the row names no test")

    # The copy's own runner builds each testbench once, for the tops of the named tests only, with
    # the flags and into the folder of the test step, and runs the tests against that build.
    with load_lock:
        runner = load_runner(copy, row["id"])
    known = {test.name: test for test in runner.read_tests(runner.TESTS_FILE)}
    missing = [name for name in names if name not in known]
    if missing:
        return Outcome("no test", detail=moved + f"{', '.join(missing)} not in dv/tests.txt")
    build_root = copy / BUILD_DIR

    # The recorded killing test goes alone first. The other tests run only when it does not kill,
    # fastest first, and each group stops at the first kill.
    groups = [names]
    if plan.first in names:
        groups = [[plan.first], [name for name in names if name != plan.first]]
    built = {}
    timed_out = []
    for group in groups:
        if not group:
            continue
        baseline.ensure(group)
        broken = [name for name in group if baseline.get(name, ("FAIL",))[0] != "PASS"]
        if broken:
            return Outcome("no baseline", detail=moved + f"{', '.join(broken)} fails without the fault")
        tests = [known[name] for name in group]
        benches = {}
        for test in tests:
            test.seed = runner.test_seed(test.name, 0)
            benches.setdefault(id(test.bench), (test.bench, []))[1].append(test.top)
        for bench, tops in benches.values():
            have = built.setdefault(bench.directory, [])
            if all(top in have for top in tops):
                continue
            bench.tops = list(dict.fromkeys(have + tops))
            runner.build_one(bench, build_root, True, build_jobs)
            if not bench.build_ok:
                errors = "; ".join(runner.build_errors(bench.build_log, limit=2))
                return Outcome("not built", detail=moved + errors[:200])
            have[:] = bench.tops
        for test in sorted(tests, key=lambda item: baseline[item.name][2]):
            limit = max(TIMEOUT_FLOOR, TIMEOUT_SCALE * baseline[test.name][2])
            log = build_root / test.bench.build_name / "logs" / f"{test.name}.log"
            command = runner.verilator_command(test, build_root, True)
            result = runner.run_test(test, command, log, limit, runner.FAILURE_PATTERN)
            if result.reason == "timed out":
                timed_out.append(f"{test.name} after {limit:.0f} s")
            elif not result.passed:
                note = "" if plan.first in (None, test.name) else f"{plan.first} did not kill; "
                return Outcome("killed", test.name, moved + note + result.reason)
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
    parser.add_argument("--tier", choices=TIERS, default="all",
                        help="'all' (make regress, the default) runs every named test fastest first and "
                             "every proof; 'ci' runs the recorded killing test first and carries a proof "
                             "over when its files are unchanged since the reference commit")
    parser.add_argument("--rows", choices=("all", "changed"), default="all",
                        help="'changed' runs only the rows whose testbench sources differ from the "
                             "reference commit (all rows when it cannot be read)")
    parser.add_argument("--reference", help=f"reference commit (default: {relative(REFERENCE_FILE)})")
    parser.add_argument("--record-kills", action="store_true",
                        help=f"write the killing tests of this run into {relative(KILLS_FILE)}")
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
    reference = args.reference or read_reference()
    root_runner = load_runner(ROOT, "root")
    root_tests = {test.name: test for test in root_runner.read_tests(root_runner.TESTS_FILE)}
    if args.rows == "changed":
        changed = []
        for row in rows:
            inputs = bench_inputs(root_runner, [root_tests[name] for name in test_names(row) if name in root_tests])
            if unchanged_since(reference, inputs + [row["file"]]) is not True:
                changed.append(row)
        print(f"rows: {len(changed)} of {len(rows)} have testbench sources that differ from "
              f"{(reference or 'no reference')[:10]}; the others keep the result of the last run of the table")
        rows = changed
    if not rows:
        print("no mutant selected")
        print("mutants: PASS" if args.rows == "changed" else "mutants: FAIL")
        return 0 if args.rows == "changed" else 1
    work = args.work_dir.resolve()
    work.mkdir(parents=True, exist_ok=True)
    global BUILD_DIR
    BUILD_DIR = str(root_runner.coverage_root(args.tier).relative_to(ROOT))
    environment = build_environment(root_runner)
    os.environ.update(environment)
    jobs = max(1, args.jobs)

    # PLANS
    kills = read_kills()
    proofs = read_proofs()
    plans = {}
    for row in rows:
        plan = plans[row["id"]] = Plan()
        if args.tier != "ci":
            continue
        if is_proof(row):
            proved_on = proofs.get(row["id"], reference)
            if proved_on and proof_unchanged(row, proved_on):
                plan.carried = (f"proved on {proved_on[:10]}, and its eqy job and every file it reads are "
                                f"unchanged since")
        elif not is_waiver(row):
            plan.first = kills.get(row["id"])
    carried = sum(bool(plan.carried) for plan in plans.values())
    first = sum(bool(plan.first) for plan in plans.values())
    print(f"tier {args.tier}: {len(rows)} row(s); {first} against the killing test of "
          f"{relative(KILLS_FILE)} first, {carried} proof(s) carried over ({relative(PROOFS_FILE)}, else "
          f"{(reference or 'no reference')[:10]}), "
          f"{len(rows) - first - carried} against all their tests", flush=True)

    # BASELINE
    baseline_copy = work / "baseline"
    make_copy(baseline_copy, ROOT)
    needed = sorted({name for row in rows if not plans[row["id"]].carried
                     for name in ([plans[row["id"]].first] if plans[row["id"]].first else test_names(row))})
    baseline = Baseline(baseline_copy, jobs, environment, manifest_baseline(root_runner))
    taken = [name for name in needed if name in baseline.results]
    print(f"baseline: {len(needed)} test(s) on the unchanged RTL, {len(taken)} of them from the "
          f"instrumented run of the test step", flush=True)
    baseline.ensure(needed)
    for name in needed:
        kind, detail, _ = baseline.get(name, ("FAIL", "no result", 0.0))
        if kind != "PASS":
            print(f"baseline {kind} {name} ({detail})", flush=True)

    # MUTANTS
    print(f"mutants: {len(rows)} on {jobs} job(s)", flush=True)
    outcomes = {}
    lock = threading.Lock()
    # Proofs and the rows of the slowest testbenches start first, so that none of them is left to
    # run alone at the end.
    benches = {name: relative_to(test.bench.directory, ROOT) for name, test in root_tests.items()}

    def cost(row):
        plan = plans[row["id"]]
        if plan.carried:
            return (2, 0.0)
        if plan.first:
            return (1, -expected_seconds(dict(row, tests=plan.first), benches, baseline.results, baseline.builds))
        return (0 if is_proof(row) else 1, -expected_seconds(row, benches, baseline.results, baseline.builds))

    order = sorted(rows, key=cost)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {row["id"]: pool.submit(run_mutant, row, work, baseline, args.build_jobs, lock,
                                          plans[row["id"]])
                   for row in order}
        for row in rows:
            try:
                outcome = futures[row["id"]].result()
            except Exception as error:  # a crash of the runner is a failed check, never a skip
                outcome = Outcome("error", detail=f"{type(error).__name__}: {error}")
            outcomes[row["id"]] = outcome
            print(f"{outcome.state:<11} {row['id']}  {row['unit']:<17} {outcome.test}  "
                  f"({outcome.detail}; {outcome.seconds:.0f} s)", flush=True)

    # Every run leaves its killing tests in the work folder; --record-kills (make regress) keeps them
    head = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short", "HEAD"],
                          capture_output=True, text=True).stdout.strip()
    write_kills(work / KILLS_FILE.name, table, outcomes, kills, head, args.tier)
    if args.record_kills:
        write_kills(KILLS_FILE, table, outcomes, kills, head, args.tier)
        print(f"killing tests recorded in {relative(KILLS_FILE)}")
        full_head = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "HEAD"],
                                   capture_output=True, text=True).stdout.strip()
        for row in table:
            outcome = outcomes.get(row["id"])
            # A proof carried over did not run here, so its line keeps the commit where it ran
            if (outcome and outcome.state == "proved" and not plans[row["id"]].carried
                    and proof_unchanged(row, full_head)):
                proofs[row["id"]] = full_head
        write_proofs(PROOFS_FILE, proofs)
        print(f"proof commits recorded in {relative(PROOFS_FILE)}")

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
