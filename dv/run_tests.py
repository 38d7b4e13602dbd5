#!/usr/bin/env python3
import argparse
import os
import re
import shlex
import subprocess
import sys
import time
import zlib
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TESTS_FILE = ROOT / "dv" / "tests.txt"
KNOWN_FAILURES_FILE = ROOT / "dv" / "known_failures.txt"
PROJECT_WAIVERS = ROOT / "rtl" / "lint_waivers.vlt"
BUILD_ROOT = ROOT / "build"

VERILATOR_FLAGS = [
    "--binary",
    "--assert",
    "--timing",
    "-Wall",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "--timescale", "1ns/1ps",
    "--quiet",
]
# Coverage counters keep Verilator from splitting the finder arbiter, which it then reports as a loop.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "-Wno-UNOPTFLAT"]
FAILURE_PATTERN = r"%(Error|Fatal)"
PASS_LINE = "TEST PASSED"


class ConfigError(Exception):
    pass


@dataclass
class Test:
    name: str
    bench: "Bench"
    top: str
    plusargs: list[str]
    seed: int = 0


@dataclass
class Bench:
    directory: Path
    build_name: str
    tops: list[str] = field(default_factory=list)
    build_ok: bool = False
    build_log: Path | None = None


@dataclass
class Result:
    test: Test
    passed: bool
    reason: str
    seconds: float
    log: Path


# TEST LIST

def strip_comment(line):
    return line.split("#", 1)[0].strip()


def read_tests(path):
    tests = []
    benches = {}
    seen = set()
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = strip_comment(raw)
        if not line:
            continue
        words = line.split()
        if len(words) < 3:
            raise ConfigError(f"{path.name}:{number}: expected <test-name> <tb-dir> <top-module> [+plusargs]")
        name, directory_word, top, plusargs = words[0], words[1], words[2], words[3:]
        if name in seen:
            raise ConfigError(f"{path.name}:{number}: test {name} listed twice")
        seen.add(name)
        bad = [word for word in plusargs if not word.startswith("+")]
        if bad:
            raise ConfigError(f"{path.name}:{number}: not a plusarg: {' '.join(bad)}")
        directory = bench_directory(directory_word)
        if not directory.is_dir():
            raise ConfigError(f"{path.name}:{number}: no testbench folder {directory.relative_to(ROOT)}")
        bench = benches.get(directory)
        if bench is None:
            bench = benches[directory] = Bench(directory, directory.name)
        if top not in bench.tops:
            bench.tops.append(top)
        tests.append(Test(name, bench, top, plusargs))
    names = {}
    for bench in benches.values():
        if bench.build_name in names:
            raise ConfigError(f"testbench folders {names[bench.build_name]} and "
                              f"{bench.directory.relative_to(ROOT)} share the build folder name")
        names[bench.build_name] = bench.directory.relative_to(ROOT)
    return tests


def bench_directory(word):
    """A bare name is a unit under dv/unit, anything with a slash a path from the repository root."""
    if "/" in word:
        return (ROOT / word).resolve()
    return ROOT / "dv" / "unit" / word


def read_known_failures(path):
    known = {}
    if not path.exists():
        return known
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = strip_comment(raw)
        if not line:
            continue
        words = line.split(None, 1)
        if len(words) < 2:
            raise ConfigError(f"{path.name}:{number}: {words[0]} needs a reason")
        known[words[0]] = words[1]
    return known


# FILE LISTS

OPTION_PREFIXES = ("+incdir+", "+define+", "-I", "-D")


def read_file_list(path, stack=()):
    """Sources of a .f file as absolute paths, with nested -f lists expanded.

    Include folders and defines pass through as words, which every simulator here reads."""
    if path in stack:
        raise ConfigError(f"file list {relative(path)} includes itself")
    if not path.exists():
        raise ConfigError(f"missing file list {relative(path)}")
    entries = []
    for raw in path.read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if not line or line.startswith("#"):
            continue
        words = shlex.split(line)
        if words[0] in ("-f", "-F") and len(words) == 2:
            nested = ROOT / words[1] if words[0] == "-f" else path.parent / words[1]
            entries += read_file_list(nested.resolve(), stack + (path,))
            continue
        for word in words:
            if word.startswith(OPTION_PREFIXES):
                entries.append(word)
            elif word.startswith(("-", "+")):
                raise ConfigError(f"{relative(path)}: {word} is not a path, include folder or define")
            else:
                source = (ROOT / word).resolve()
                if not source.exists():
                    raise ConfigError(f"{relative(path)}: missing {word}")
                entries.append(source)
    return entries


def bench_sources(bench):
    """Waivers first, then files.f in its order, then the testbench's own sources."""
    listed = read_file_list(bench.directory / "files.f")
    own = sorted(bench.directory.glob("*.sv"))
    waivers = [PROJECT_WAIVERS] if PROJECT_WAIVERS.exists() else []
    waivers += sorted(bench.directory.glob("*.vlt"))
    waivers += [entry for entry in listed if is_waiver(entry)]
    others = [entry for entry in listed if not is_waiver(entry)]
    ordered = []
    for entry in waivers + others + own:
        if entry not in ordered:
            ordered.append(entry)
    return ordered


def is_waiver(entry):
    return isinstance(entry, Path) and entry.suffix == ".vlt"


def relative(path):
    if isinstance(path, str):
        return path
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


# BUILD

def build_bench(bench, build_root, coverage, jobs):
    start = time.monotonic()
    build_one(bench, build_root, coverage, jobs)
    state = "built" if bench.build_ok else "failed"
    print(f"{state} {relative(bench.directory)} in {time.monotonic() - start:.0f} s", flush=True)


def build_one(bench, build_root, coverage, jobs):
    output = build_root / bench.build_name
    output.mkdir(parents=True, exist_ok=True)
    bench.build_log = output / "build.log"
    try:
        sources = [relative(entry) for entry in bench_sources(bench)]
    except ConfigError as error:
        bench.build_log.write_text(f"{error}\n")
        return
    with bench.build_log.open("w") as log:
        for top in bench.tops:
            command = ["verilator", *VERILATOR_FLAGS, *(COVERAGE_FLAGS if coverage else []),
                       "-j", str(jobs), "--top-module", top, "--Mdir", relative(output), *sources]
            log.write("$ " + shlex.join(command) + "\n")
            log.flush()
            status = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
            if status.returncode != 0:
                return
    bench.build_ok = True


# RUN

def test_seed(name, base):
    seed = (zlib.crc32(name.encode()) ^ base) & 0x7FFFFFFF
    return seed or 1


def judge(returncode, output, failure_pattern):
    if returncode is None:
        return False, "timed out"
    failures = [line for line in output.splitlines() if re.search(failure_pattern, line)]
    if failures:
        return False, failures[0].strip()[:120]
    if returncode != 0:
        return False, f"exit code {returncode}"
    if not any(line.strip() == PASS_LINE for line in output.splitlines()):
        return False, f"no '{PASS_LINE}' line"
    return True, ""


def run_test(test, command, log_path, timeout, failure_pattern):
    start = time.monotonic()
    log_path.parent.mkdir(parents=True, exist_ok=True)
    try:
        status = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=timeout, text=True, errors="replace")
        returncode, output = status.returncode, status.stdout
    except subprocess.TimeoutExpired as expired:
        returncode = None
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
    log_path.write_text("$ " + shlex.join(command) + "\n" + output)
    passed, reason = judge(returncode, output, failure_pattern)
    return Result(test, passed, reason, time.monotonic() - start, log_path)


def verilator_command(test, build_root, coverage):
    binary = build_root / test.bench.build_name / f"V{test.top}"
    command = [str(binary), *test.plusargs, "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"]
    if coverage:
        command.append(f"+verilator+coverage+file+{relative(build_root / (test.name + '.dat'))}")
    return command


def write_file_list(bench, build_root):
    """Another simulator gets one flat list of the sources without the Verilator waivers."""
    output = build_root / bench.build_name
    output.mkdir(parents=True, exist_ok=True)
    bench.build_log = output / "files.log"
    try:
        sources = [relative(entry) for entry in bench_sources(bench) if not is_waiver(entry)]
    except ConfigError as error:
        bench.build_log.write_text(f"{error}\n")
        return
    (output / "files.f").write_text("\n".join(sources) + "\n")
    bench.build_ok = True


def alternate_command(test, template, build_root):
    """The command of another simulator, from a template with {files}, {top} and {seed}."""
    file_list = build_root / test.bench.build_name / "files.f"
    words = [word.format(files=relative(file_list), top=test.top, seed=test.seed)
             for word in shlex.split(template)]
    return words + test.plusargs


# REPORT

def report_line(result, known):
    name = result.test.name
    timing = f"seed {result.test.seed}, {result.seconds:.1f} s"
    if name in known:
        if result.passed:
            return f"UNEXPECTED PASS  {name}  ({timing}; listed as known failure: {known[name]})"
        return f"KNOWN FAILURE    {name}  ({known[name]}; {result.reason})"
    if result.passed:
        return f"PASS             {name}  ({timing})"
    return f"FAIL             {name}  ({result.reason}; {timing}; log {relative(result.log)})"


def main():
    parser = argparse.ArgumentParser(
        description="Build the testbenches of dv/tests.txt and run their tests in parallel.")
    parser.add_argument("--filter", metavar="REGEX", help="run only tests whose name matches")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="parallel builds and tests (default: number of CPUs)")
    parser.add_argument("--seed", type=int, default=0,
                        help="mixed into every test's seed, which is otherwise fixed by its name")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage into build/cov and write one .dat per test")
    parser.add_argument("--timeout", type=float, default=900, help="seconds before a test is stopped")
    parser.add_argument("--sim-command", metavar="TEMPLATE",
                        help="run each test with this command instead of a Verilator build; "
                             "{files}, {top} and {seed} are replaced and the plusargs appended")
    parser.add_argument("--build-dir", metavar="DIR",
                        help="build folder (default build/, build/cov with --coverage)")
    parser.add_argument("--failure-pattern", default=FAILURE_PATTERN, metavar="REGEX",
                        help="an output line matching this fails the test")
    args = parser.parse_args()

    try:
        tests = read_tests(TESTS_FILE)
        known = read_known_failures(KNOWN_FAILURES_FILE)
    except (ConfigError, OSError) as error:
        print(f"error: {error}")
        print("0 passed, 0 failed")
        return 1

    for name in known:
        if name not in {test.name for test in tests}:
            print(f"note: known failure {name} is not in {relative(TESTS_FILE)}")
    if args.filter:
        tests = [test for test in tests if re.search(args.filter, test.name)]
    for test in tests:
        test.seed = test_seed(test.name, args.seed)
    if not tests:
        print("no test selected")
        print("0 passed, 0 failed")
        return 1

    if args.build_dir:
        build_root = (ROOT / args.build_dir).resolve()
    elif args.sim_command:
        build_root = BUILD_ROOT / "alt"
    else:
        build_root = BUILD_ROOT / ("cov" if args.coverage else "")
    jobs = max(1, args.jobs)
    benches = list({id(test.bench): test.bench for test in tests}.values())

    if args.sim_command:
        for bench in benches:
            write_file_list(bench, build_root)
    else:
        print(f"building {len(benches)} testbench(es) in {relative(build_root)}", flush=True)
        per_build = max(1, jobs // len(benches))
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            list(pool.map(lambda b: build_bench(b, build_root, args.coverage, per_build), benches))
    for bench in benches:
        if not bench.build_ok:
            print(f"BUILD FAILED     {relative(bench.directory)}  (log {relative(bench.build_log)})")
            print("    " + "\n    ".join(build_errors(bench.build_log)))

    def run(test):
        log = build_root / test.bench.build_name / "logs" / f"{test.name}.log"
        if not test.bench.build_ok:
            return Result(test, False, "build failed", 0.0, test.bench.build_log)
        if args.sim_command:
            command = alternate_command(test, args.sim_command, build_root)
        else:
            command = verilator_command(test, build_root, args.coverage)
        return run_test(test, command, log, args.timeout, args.failure_pattern)

    passed = failed = 0
    known_failed = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for result in pool.map(run, tests):
            print(report_line(result, known), flush=True)
            if result.passed:
                passed += 1
            elif result.test.name in known:
                known_failed.append(result.test.name)
            else:
                failed += 1

    builds_failed = sum(not bench.build_ok for bench in benches)
    if known_failed:
        print(f"{len(known_failed)} known failure(s), not counted: {' '.join(known_failed)}")
    if builds_failed:
        print(f"{builds_failed} testbench build(s) failed")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or builds_failed or passed + len(known_failed) == 0 else 0


def build_errors(log, limit=8):
    if log is None or not log.exists():
        return ["(no log)"]
    lines = [line for line in log.read_text(errors="replace").splitlines()
             if re.search(r"%(Error|Warning)|error:|^error", line)]
    return lines[:limit] or log.read_text(errors="replace").splitlines()[-limit:]


if __name__ == "__main__":
    sys.exit(main())
