#!/usr/bin/env python3
import argparse
import hashlib
import json
import os
import re
import select
import shlex
import shutil
import subprocess
import sys
import threading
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
    "--cc",
    "--exe",
    "--main",
    "--assert",
    "--timing",
    "-Wall",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "--timescale", "1ns/1ps",
    "--quiet",
]
# Files are split at 100000 statements and functions at 300. Every file loads the model's precompiled
# header (150 MB at the eight-layer build), which took 0.5 s of CPU time per file against 0.8 s for
# the code of a file of 20000 statements at -O1, so larger files save about a third of a build.
SPLIT_FLAGS = ["--output-split", "100000", "--output-split-cfuncs", "300"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
# The model's evaluation code and the runtime library are compiled at CXX_OPT (OPT_FAST and
# OPT_GLOBAL of Verilator's make file). Constructors and initial values run once and are compiled at
# CXX_OPT_COLD (OPT_SLOW), which is also Verilator's default for them.
CXX_OPT = "-O1"
CXX_OPT_COLD = "-O0"
# Verilator cannot split a coroutine, so the initial block of a testbench, with every task it calls
# inlined, becomes one function of several MB. At -O1 that one file took most of a top-level build,
# so a model file above this size that holds a coroutine is compiled like the slow files.
COROUTINE_FILE_BYTES = 1_000_000
FAILURE_PATTERN = r"%(Error|Fatal)"
# A testbench whose file list defines SELECTED_TESTS_DEFINE gets TB_TEST_<name> defined for the
# +test= value of each of its lines in dv/tests.txt (every tier), and compiles only those tests.
SELECTED_TESTS_DEFINE = "+define+TB_SELECTED_TESTS"
DEFAULT_TEST = "smoke"
PASS_LINE = "TEST PASSED"

# TIERS
# A test line may end in tags that start with '@'. '@regress' keeps a test out of CI's tier: CI
# runs the 'ci' tier, and make regress runs 'all', every line of dv/tests.txt.
TIERS = ("ci", "all")
TAGS = ("@regress",)

# CCACHE
# Every testbench compiles the same runtime library, and a mutant copy compiles the same model
# files as the unchanged testbench, so builds go through ccache when it is installed, into one
# cache under build/ that the mutant runner shares. Objects are found again across folders, as the
# compile commands name their files relative to the build folder.
CCACHE_DIR = BUILD_ROOT / "ccache"
CCACHE_MAXSIZE = "20G"


class ConfigError(Exception):
    pass


@dataclass
class Test:
    name: str
    bench: "Bench"
    top: str
    plusargs: list[str]
    seed: int = 0
    tags: list[str] = field(default_factory=list)

    @property
    def tiers(self):
        return ("all",) if "@regress" in self.tags else TIERS


@dataclass
class Bench:
    directory: Path
    build_name: str
    tops: list[str] = field(default_factory=list)
    # Values of +test= of every line of the testbench, for builds that compile only those tests
    selected: set = field(default_factory=set)
    build_ok: bool = False
    build_done: bool = False
    build_log: Path | None = None
    prune: bool = False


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
            raise ConfigError(f"{path.name}:{number}: expected <test-name> <tb-dir> <top-module> [+plusargs] [@tags]")
        name, directory_word, top, plusargs = words[0], words[1], words[2], words[3:]
        tags = [word for word in plusargs if word.startswith("@")]
        plusargs = [word for word in plusargs if not word.startswith("@")]
        unknown = [tag for tag in tags if tag not in TAGS]
        if unknown:
            raise ConfigError(f"{path.name}:{number}: unknown tag {' '.join(unknown)} (known: {' '.join(TAGS)})")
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
        chosen = [word.split("=", 1)[1] for word in plusargs if word.startswith("+test=")]
        bench.selected.add(chosen[-1] if chosen else DEFAULT_TEST)
        tests.append(Test(name, bench, top, plusargs, tags=tags))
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
    for entry in waivers + others + selected_tests(bench, others) + own:
        if entry not in ordered:
            ordered.append(entry)
    return ordered


def selected_tests(bench, listed):
    """The defines of the tests that a testbench compiles, when its file list asks for them."""
    if SELECTED_TESTS_DEFINE not in listed:
        return []
    return [f"+define+TB_TEST_{name}" for name in sorted(bench.selected)]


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
# Every testbench is verilated and compiled by one make run that shares the job slots of the test
# run, so that C++ files of all testbenches compile side by side and tests start as soon as their
# own testbench is ready.

class JobSlots:
    """A make jobserver of our own. Tests and the build make take slots from the same pipe."""

    def __init__(self, slots):
        self.read_fd, self.write_fd = os.pipe()
        os.set_inheritable(self.read_fd, True)
        os.set_inheritable(self.write_fd, True)
        self.slots = slots
        os.write(self.write_fd, b"+" * slots)

    def take(self):
        # make sets the shared read end non-blocking, so wait for a byte before reading it
        while True:
            select.select([self.read_fd], [], [])
            try:
                token = os.read(self.read_fd, 1)
            except BlockingIOError:
                continue
            if token:
                return token

    def give(self, token=b"+"):
        os.write(self.write_fd, token)

    def make_environment(self):
        environment = ccache_environment(os.environ)
        environment.pop("MFLAGS", None)
        environment.pop("MAKELEVEL", None)
        environment["MAKEFLAGS"] = f"-j{self.slots} --jobserver-auth={self.read_fd},{self.write_fd}"
        return environment


def make_escape(word):
    return word.replace("$", "$$")


def bench_commands(bench, build_root, coverage, cxx_opt):
    """Verilator and compile commands of one testbench, as (top, verilate, compile) per top module."""
    output = relative(build_root / bench.build_name)
    sources = [relative(entry) for entry in bench_sources(bench)]
    commands = []
    for top in bench.tops:
        verilate = ["verilator", *VERILATOR_FLAGS, *SPLIT_FLAGS, *(COVERAGE_FLAGS if coverage else []),
                    "--top-module", top, "--Mdir", output, *sources]
        compile_words = ["-C", output, "-f", f"V{top}.mk", "-f", coroutine_rules_name(top),
                         f"OPT_FAST={cxx_opt}", f"OPT_SLOW={CXX_OPT_COLD}", f"OPT_GLOBAL={cxx_opt}",
                         f"V{top}"]
        commands.append((top, verilate, compile_words))
    return commands


def coroutine_rules_name(top):
    return f"V{top}__coroutines.mk"


def write_coroutine_rules(output, top):
    """Make rules that compile the oversized coroutine files of one model like its slow files."""
    objects = []
    for path in sorted(output.glob(f"V{top}_*.cpp")):
        if path.name.endswith("__Slow.cpp") or path.stat().st_size <= COROUTINE_FILE_BYTES:
            continue
        if re.search(r"^VlCoroutine ", path.read_text(errors="replace"), re.MULTILINE):
            objects.append(path.stem + ".o")
    # These objects take the cold level and the precompiled header made at that level. private keeps
    # the fast header, which every object depends on, at the fast level.
    rules = [f"{name}: override private OPT_FAST = $(OPT_SLOW)\n"
             f"{name}: override private VK_PCH_I_FAST = $(VK_PCH_I_SLOW)\n"
             f"{name}: $(VK_PCH_H).slow.gch\n" for name in objects]
    (output / coroutine_rules_name(top)).write_text("".join(rules))
    return objects


# Each Verilator run and each compile make is timed, when /usr/bin/time is there, into the build's
# time file: wall, user and system seconds and the largest resident set in kB of the process and
# the descendants it waited for, one line per command.
TIME_COMMAND = Path("/usr/bin/time")
TIME_FILE = "time.txt"


def timed(output):
    if not TIME_COMMAND.exists():
        return ""
    return f"{TIME_COMMAND} -a -o {relative(output / TIME_FILE)} -f '%e %U %S %M' "


def bench_recipe(bench, build_root, commands):
    output = build_root / bench.build_name
    log = relative(output / "build.log")
    lines = [f"@date +%s.%N > {relative(output / 'started')}"]
    for top, verilate, compile_words in commands:
        rules = [sys.executable, relative(Path(__file__).resolve()), "--coroutine-rules", relative(output), top]
        lines += [f"{timed(output)}{make_escape(shlex.join(verilate))} >> {log} 2>&1",
                  f"{make_escape(shlex.join(rules))} >> {log} 2>&1",
                  f"@date +%s.%N >> {relative(output / 'verilated')}",
                  f"+{timed(output)}$(MAKE) --no-print-directory {make_escape(shlex.join(compile_words))} "
                  f">> {log} 2>&1"]
    if bench.prune:
        # Only the linked model is run, so the C++ files, objects and precompiled headers go once
        # it is linked. A build of the suite keeps a few GB less on the disk.
        lines.append(f"@find {relative(output)} -maxdepth 1 -type f \\( -name '*.o' -o -name '*.a' "
                     f"-o -name '*.gch' -o -name '*.cpp' -o -name '*.d' \\) -delete")
    # The runner polls for this stamp, so it appears only once its time is in it
    built = relative(output / "built")
    lines.append(f"@date +%s.%N > {built}.part && mv {built}.part {built}")
    return lines


def bench_rule(bench, build_root, coverage, cxx_opt):
    """Make target and rule of one testbench, or None when its sources cannot be listed."""
    output = build_root / bench.build_name
    output.mkdir(parents=True, exist_ok=True)
    for stamp in ("built", "started", "verilated", TIME_FILE):
        (output / stamp).unlink(missing_ok=True)
    bench.build_log = output / "build.log"
    try:
        commands = bench_commands(bench, build_root, coverage, cxx_opt)
    except ConfigError as error:
        bench.build_log.write_text(f"{error}\n")
        bench.build_done = True
        return None
    bench.build_log.write_text("".join(f"$ {shlex.join(verilate)}\n$ make {shlex.join(words)}\n"
                                       for _, verilate, words in commands))
    target = f"bench-{bench.build_name}"
    recipe = bench_recipe(bench, build_root, commands)
    return target, f"{target}:\n" + "".join(f"\t{line}\n" for line in recipe)


def write_build_makefile(benches, build_root, coverage, cxx_opt, path):
    """One make file for the given testbenches, the largest first so their long builds start early."""
    rules = []
    targets = []
    for bench in sorted(benches, key=bench_weight, reverse=True):
        rule = bench_rule(bench, build_root, coverage, cxx_opt)
        if rule is None:
            continue
        targets.append(rule[0])
        rules.append(rule[1])
    path.write_text(f".PHONY: all {' '.join(targets)}\nall: {' '.join(targets)}\n\n" + "\n".join(rules))
    return path


def bench_weight(bench):
    """Size of a testbench's sources, which orders the builds."""
    try:
        return sum(entry.stat().st_size for entry in bench_sources(bench) if isinstance(entry, Path))
    except (ConfigError, OSError):
        return 0


def build_times(bench, build_root):
    """Seconds spent verilating and compiling one testbench, from the stamps of its build."""
    output = build_root / bench.build_name
    try:
        started = float((output / "started").read_text().split()[0])
        verilated = float((output / "verilated").read_text().split()[-1])
        built = float((output / "built").read_text().split()[0])
    except (OSError, ValueError, IndexError):
        return None
    return verilated - started, built - verilated


def build_usage(bench, build_root):
    """CPU seconds and the largest resident set in MB of a build's timed commands, or None."""
    try:
        rows = [line.split() for line in (build_root / bench.build_name / TIME_FILE).read_text().splitlines()]
        cpu = sum(float(row[1]) + float(row[2]) for row in rows if len(row) == 4)
        peak = max(int(row[3]) for row in rows if len(row) == 4) / 1024
    except (OSError, ValueError):
        return None
    return cpu, peak


def ccache_environment(environment, directory=CCACHE_DIR, base=ROOT):
    """The environment of a build that compiles through ccache, when it is installed."""
    if not shutil.which("ccache"):
        return environment
    environment = dict(environment)
    environment["OBJCACHE"] = "ccache"
    environment.setdefault("CCACHE_DIR", str(directory))
    environment.setdefault("CCACHE_BASEDIR", str(base))
    environment.setdefault("CCACHE_MAXSIZE", CCACHE_MAXSIZE)
    environment["CCACHE_NOHASHDIR"] = "1"
    # The models include their precompiled header with -include, which ccache takes with these
    environment["CCACHE_SLOPPINESS"] = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
    return environment


def build_one(bench, build_root, coverage, jobs, cxx_opt=CXX_OPT):
    """Build one testbench alone with the suite's recipe, for runners that build their own copies."""
    bench.build_ok = False
    bench.build_done = False
    makefile = write_build_makefile([bench], build_root, coverage, cxx_opt,
                                    build_root / bench.build_name / "bench.mk")
    if bench.build_done:
        return
    environment = ccache_environment(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        environment.pop(name, None)
    status = subprocess.run(["make", "--no-print-directory", f"-j{jobs}", "-f", relative(makefile), "all"],
                            cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            errors="replace", env=environment)
    if status.stdout:
        with bench.build_log.open("a") as log:
            log.write(status.stdout)
    output = build_root / bench.build_name
    bench.build_ok = status.returncode == 0 and all((output / f"V{top}").exists() for top in bench.tops)
    bench.build_done = True


class Builder:
    """Runs the build make in the background and reports each testbench as it is done."""

    def __init__(self, benches, build_root, coverage, cxx_opt, slots):
        self.benches = benches
        self.build_root = build_root
        self.makefile = write_build_makefile(benches, build_root, coverage, cxx_opt,
                                             build_root / "benches.mk")
        self.slots = slots
        self.process = None
        self.token = None
        self.reported = []

    def start(self):
        # The build make holds one slot of its own, which the pipe does not count
        token = self.slots.take()
        self.token = token
        self.process = subprocess.Popen(
            ["make", "--no-print-directory", "-k", "-f", relative(self.makefile), "all"],
            cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True, errors="replace",
            env=self.slots.make_environment(), pass_fds=(self.slots.read_fd, self.slots.write_fd))
        self.output = []
        threading.Thread(target=self._drain, daemon=True).start()

    def _drain(self):
        for line in self.process.stdout:
            self.output.append(line)

    def poll(self):
        """Testbenches whose build ended since the last call."""
        finished = self.process.poll() is not None
        done = []
        for bench in self.benches:
            if bench in self.reported:
                continue
            if not bench.build_done:
                if (self.build_root / bench.build_name / "built").exists():
                    bench.build_ok = all((self.build_root / bench.build_name / f"V{top}").exists()
                                         for top in bench.tops)
                    bench.build_done = True
                elif finished:
                    bench.build_done = True
                else:
                    continue
            self.reported.append(bench)
            done.append(bench)
        if finished and self.token is not None:
            self.slots.give(self.token)
            self.token = None
        return done, finished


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
    parser.add_argument("--tier", choices=TIERS, default="all",
                        help="'ci' leaves out the lines tagged @regress, 'all' runs every line (default)")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage into build/cov (build/cov-all for the "
                             "tier all) and write one .dat per test")
    parser.add_argument("--prune", action="store_true",
                        help="delete each model's C++ files and objects once it is linked "
                             "(saves disk, but the next build compiles everything again)")
    parser.add_argument("--cxx-opt", default=CXX_OPT, metavar="FLAG",
                        help=f"C++ optimization of the models' evaluation code (default {CXX_OPT})")
    parser.add_argument("--timeout", type=float, default=900, help="seconds before a test is stopped")
    parser.add_argument("--sim-command", metavar="TEMPLATE",
                        help="run each test with this command instead of a Verilator build; "
                             "{files}, {top} and {seed} are replaced and the plusargs appended")
    parser.add_argument("--build-dir", metavar="DIR",
                        help="build folder (default build/, build/cov with --coverage)")
    parser.add_argument("--failure-pattern", default=FAILURE_PATTERN, metavar="REGEX",
                        help="an output line matching this fails the test")
    parser.add_argument("--coroutine-rules", nargs=2, metavar=("DIR", "TOP"),
                        help="write the make rules of the oversized coroutine files of a verilated model and stop")
    args = parser.parse_args()

    if args.coroutine_rules:
        output, top = args.coroutine_rules
        objects = write_coroutine_rules(ROOT / output, top)
        print(f"coroutine files compiled at {CXX_OPT_COLD}: {' '.join(objects) or 'none'}")
        return 0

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
    listed = len(tests)
    tests = [test for test in tests if args.tier in test.tiers]
    if args.tier != "all":
        print(f"tier {args.tier}: {len(tests)} of the {listed} tests of {relative(TESTS_FILE)}, "
              f"the {listed - len(tests)} tagged @regress run in the tier all (make regress)")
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
        build_root = coverage_root(args.tier) if args.coverage else BUILD_ROOT
    build_root.mkdir(parents=True, exist_ok=True)
    cache_before = ccache_counts()
    jobs = max(1, args.jobs)
    benches = list({id(test.bench): test.bench for test in tests}.values())
    for bench in benches:
        bench.prune = args.prune
    started = time.monotonic()
    if args.coverage:
        (build_root / COVERAGE_MANIFEST).unlink(missing_ok=True)

    def run(test):
        log = build_root / test.bench.build_name / "logs" / f"{test.name}.log"
        if not test.bench.build_ok:
            return Result(test, False, "build failed", 0.0, test.bench.build_log)
        if args.sim_command:
            command = alternate_command(test, args.sim_command, build_root)
        else:
            data = build_root / f"{test.name}.dat"
            data.unlink(missing_ok=True)
            command = verilator_command(test, build_root, args.coverage)
        return run_test(test, command, log, args.timeout, args.failure_pattern)

    slots = JobSlots(jobs)

    def run_in_slot(test):
        token = slots.take()
        try:
            return run(test)
        finally:
            slots.give(token)

    results = []
    passed = failed = 0
    known_failed = []

    def report(result):
        nonlocal passed, failed
        results.append(result)
        print(report_line(result, known), flush=True)
        if result.passed:
            passed += 1
        elif result.test.name in known:
            known_failed.append(result.test.name)
        else:
            failed += 1

    def announce(bench):
        if not bench.build_ok:
            print(f"BUILD FAILED     {relative(bench.directory)}  (log {relative(bench.build_log)})")
            print("    " + "\n    ".join(build_errors(bench.build_log)), flush=True)
        elif not args.sim_command:
            times = build_times(bench, build_root)
            usage = build_usage(bench, build_root)
            split = f" (verilating {times[0]:.0f} s, compiling {times[1]:.0f} s" if times else ""
            if times and usage:
                split += f"; CPU {usage[0]:.0f} s, peak {usage[1]:.0f} MB"
            split += ")" if times else ""
            print(f"built {relative(bench.directory)} at {time.monotonic() - started:.0f} s"
                  f"{split}", flush=True)

    # Tests of each testbench are queued as soon as it is built, in the order of dv/tests.txt
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = []
        if args.sim_command:
            for bench in benches:
                write_file_list(bench, build_root)
                bench.build_done = True
                announce(bench)
            futures = [pool.submit(run_in_slot, test) for test in tests]
        else:
            print(f"building {len(benches)} testbench(es) in {relative(build_root)} "
                  f"with {jobs} job slot(s)", flush=True)
            builder = Builder(benches, build_root, args.coverage, args.cxx_opt, slots)
            builder.start()
            finished = False
            while not finished:
                done, finished = builder.poll()
                for bench in done:
                    announce(bench)
                    for test in tests:
                        if test.bench is bench:
                            futures.append(pool.submit(run_in_slot, test))
                report_done(futures, report, wait=False)
                if not finished:
                    time.sleep(0.5)
            if builder.process.returncode and all(bench.build_ok for bench in benches):
                print("build make failed:\n" + "".join(builder.output[-20:]), flush=True)
                for bench in benches:
                    bench.build_ok = False
        report_done(futures, report, wait=True)

    builds_failed = sum(not bench.build_ok for bench in benches)
    if known_failed:
        print(f"{len(known_failed)} known failure(s), not counted: {' '.join(known_failed)}")
    if builds_failed:
        print(f"{builds_failed} testbench build(s) failed")
    cache_after = ccache_counts()
    if cache_before is not None and cache_after is not None and not args.sim_command:
        hits = cache_after[0] - cache_before[0]
        misses = cache_after[1] - cache_before[1]
        print(f"ccache: {hits} of {hits + misses} compiles found in {relative(CCACHE_DIR)} "
              f"(counted over every build that shared the cache meanwhile)")
    print(f"{passed} passed, {failed} failed in {time.monotonic() - started:.0f} s")
    status = 1 if failed or builds_failed or passed + len(known_failed) == 0 else 0
    if args.coverage and not args.sim_command:
        write_coverage_manifest(build_root, args, results, known, status)
    return status


def coverage_root(tier):
    """Build folder of an instrumented run of a tier: CI's tier in build/cov, the whole list beside it."""
    return BUILD_ROOT / ("cov" if tier == "ci" else f"cov-{tier}")


def ccache_counts():
    """Hits and misses of the shared cache so far, or None without ccache."""
    if not shutil.which("ccache"):
        return None
    status = subprocess.run(["ccache", "--print-stats"], capture_output=True, text=True,
                            env=ccache_environment(os.environ))
    if status.returncode != 0:
        return None
    counts = {}
    for line in status.stdout.splitlines():
        key, _, value = line.partition("\t")
        if value.strip().isdigit():
            counts[key] = int(value)
    hits = counts.get("direct_cache_hit", 0) + counts.get("preprocessed_cache_hit", 0)
    return hits, counts.get("cache_miss", 0)


def report_done(futures, report, wait):
    """Reports finished tests and drops them from the list, until none is left when asked to wait."""
    while futures:
        finished = [future for future in futures if future.done()]
        for future in finished:
            report(future.result())
            futures.remove(future)
        if not wait:
            return
        if futures and not finished:
            time.sleep(0.2)


# COVERAGE MANIFEST
# make coverage reports from the data of the last instrumented run when this file shows that it
# covered the whole suite on the sources as they are now.
COVERAGE_MANIFEST = "run.json"
DIGEST_FOLDERS = ("rtl", "dv", "formal")
DIGEST_SKIP = ("__pycache__",)


def source_digest():
    digest = hashlib.sha256()
    for folder in DIGEST_FOLDERS:
        for path in sorted((ROOT / folder).rglob("*")):
            if not path.is_file() or any(part in DIGEST_SKIP for part in path.parts):
                continue
            digest.update(relative(path).encode() + b"\0" + path.read_bytes() + b"\0")
    return digest.hexdigest()


def write_coverage_manifest(build_root, args, results, known, status):
    manifest = {
        "digest": source_digest(),
        "tier": args.tier,
        "whole_suite": not args.filter and args.seed == 0,
        "filter": args.filter,
        "seed": args.seed,
        "status": status,
        "tests": {
            result.test.name: {
                "passed": result.passed,
                "known_failure": result.test.name in known,
                "reason": result.reason,
                "seconds": round(result.seconds, 1),
                "data": f"{result.test.name}.dat" if (build_root / f"{result.test.name}.dat").exists() else None,
            }
            for result in results
        },
    }
    (build_root / COVERAGE_MANIFEST).write_text(json.dumps(manifest, indent=1) + "\n")


def build_errors(log, limit=8):
    if log is None or not log.exists():
        return ["(no log)"]
    lines = [line for line in log.read_text(errors="replace").splitlines()
             if re.search(r"%(Error|Warning)|error:|^error", line)]
    return lines[:limit] or log.read_text(errors="replace").splitlines()[-limit:]


if __name__ == "__main__":
    sys.exit(main())
