#!/usr/bin/env python3
import argparse
import io
import os
import re
import shutil
import subprocess
import sys
import tarfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

WORK_ROOT = ROOT / "build" / "port_trace"
TRACE_FOLDER = "build/traces"
VERSIONS = ("reference", "work")

# DEFAULT TESTS
DEFAULT_TESTS = (
    # reconfiguration and commits at the event boundary
    "top_reconfig_pinned",
    "top_commit_at_marker",
    "top_commit_at_pretrigger",
    "top_commit_at_locked",
    "top_dr7_unprocessed_commit",
    # busy and a full buffer
    "top_busy_thresholds",
    "top_dr2_buffer_full",
    # not-processed events
    "top_busy_ignored",
    # resets in traffic
    "top_reset_mid_traffic",
    "top_reset_first_cycle",
    "top_xreset_traffic",
    # exchange ports
    "top_xboth_traffic",
    "top_xsend_deadline",
    # DAQ and merger backpressure
    "top_random_bp",
    "top_free_behind_readouts",
    "top_dr10_merger_stall",
    # late events
    "top_late_budget",
    # 128 segments per link
    "top_case_occupancy_128",
    # four layers and four buffer slots
    "top_l4_random_bp",
    "top_l4_free_behind_readouts",
)


def git(*words):
    return subprocess.run(["git", "-C", str(ROOT), *words], check=True, capture_output=True,
                          text=True).stdout.strip()


def resolve_reference(name):
    """The commit of REF, or of the merge base with main, or None when git knows no such commit."""
    try:
        if name is None:
            name = git("merge-base", "HEAD", "main")
        return git("rev-parse", "--verify", "--quiet", f"{name}^{{commit}}")
    except subprocess.CalledProcessError:
        return None


# COPIES
# Each version is a tree of its own under build/, holding its RTL and a copy of the work tree's
# dv/, because the runner finds its sources relative to its own folder.

def prepare_tree(tree, version, reference, rtl, names):
    for folder in ("rtl", "dv"):
        shutil.rmtree(tree / folder, ignore_errors=True)
    tree.mkdir(parents=True, exist_ok=True)
    if version == "reference":
        archive = subprocess.run(["git", "-C", str(ROOT), "archive", "--format=tar", reference, "rtl"],
                                 check=True, capture_output=True).stdout
        with tarfile.open(fileobj=io.BytesIO(archive)) as contents:
            # Python releases before 3.11.4 have no extraction filters
            extra = {"filter": "data"} if hasattr(tarfile, "data_filter") else {}
            contents.extractall(tree, **extra)
    else:
        shutil.copytree(rtl, tree / "rtl")
    shutil.copytree(ROOT / "dv", tree / "dv", ignore=shutil.ignore_patterns("__pycache__"))
    add_trace_plusargs(tree / "dv" / "tests.txt", names)
    traces = tree / TRACE_FOLDER
    shutil.rmtree(traces, ignore_errors=True)
    traces.mkdir(parents=True)


def add_trace_plusargs(path, names):
    """Give each chosen line of the test list the trace plusarg, ahead of its tags."""
    lines = []
    for raw in path.read_text().splitlines():
        words = run_tests.strip_comment(raw).split()
        if words and words[0] in names:
            plusargs = [word for word in words[3:] if not word.startswith("@")]
            tags = [word for word in words[3:] if word.startswith("@")]
            raw = " ".join([*words[:3], *plusargs, f"+port_trace={trace_path(words[0])}", *tags])
        lines.append(raw)
    path.write_text("\n".join(lines) + "\n")


def trace_path(name):
    return f"{TRACE_FOLDER}/{name}.trace"


# RUNS

REPORT = re.compile(r"^(PASS|FAIL|KNOWN FAILURE|UNEXPECTED PASS)\s+(\S+)\s+\((.*)\)$")
SECONDS = re.compile(r"seed \d+, ([0-9.]+) s\b")


def run_version(tree, names, jobs, timeout):
    """Runs the tests with the runner of the tree, and returns its results and log."""
    pattern = "^(" + "|".join(re.escape(name) for name in names) + ")$"
    command = [sys.executable, str(tree / "dv" / "run_tests.py"), "--filter", pattern, "-j", str(jobs),
               "--timeout", str(timeout), "--build-dir", "build"]
    environment = dict(os.environ)
    # One compiler cache for both versions, as for the test step
    environment.setdefault("CCACHE_DIR", str(run_tests.CCACHE_DIR))
    log = tree / "run.log"
    with log.open("w") as output:
        status = subprocess.run(command, cwd=tree, stdout=output, stderr=subprocess.STDOUT, env=environment)
    results = {}
    for line in log.read_text(errors="replace").splitlines():
        match = REPORT.match(line)
        if not match:
            continue
        verdict, name, detail = match.groups()
        passed = verdict in ("PASS", "UNEXPECTED PASS")
        seconds = SECONDS.search(detail)
        reason = "" if passed else detail.split(";")[0]
        if verdict == "KNOWN FAILURE":
            reason = f"known failure, {reason}"
        results[name] = (passed, reason, float(seconds.group(1)) if seconds else None)
    return status.returncode, results, log


# COMPARISON

def read_trace(path):
    """Header fields and the lines of a trace as (cycle, values), or None without one."""
    if not path.exists():
        return None
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("cycle "):
        return None
    changes = []
    for line in lines[1:]:
        words = line.split()
        if words:
            changes.append((int(words[0]), words[1:]))
    return lines[0].split()[1:], changes


# A data port holds the initial value of its register until its first valid. The simulator draws
# that value from the register's name, and a register that moved to another unit gets another
# name, so these ports are compared only from the first cycle in which their valid is high.
VALID_OF = {
    "contrib_data_o": "contrib_valid_o",
    "merger_tdata_o": "merger_tvalid_o",
    "merger_tlast_o": "merger_tvalid_o",
    "daq_tdata_o": "daq_tvalid_o",
    "daq_tlast_o": "daq_tvalid_o",
    **{f"xout_{side}_{name}_o": f"xout_{side}_valid_o" for side in ("lo", "hi")
       for name in ("data", "half", "parity")},
}


def first_difference(fields, reference, work, strict):
    """The first cycle in which the two traces differ, as text, or None when they are equal."""
    changes = {"reference": dict(reference), "work": dict(work)}
    held = {"reference": None, "work": None}
    index = {name: n for n, name in enumerate(fields)}
    waiting = set() if strict else {index[name] for name in VALID_OF if name in index}
    for cycle in sorted(changes["reference"].keys() | changes["work"].keys()):
        for version in VERSIONS:
            held[version] = changes[version].get(cycle, held[version])
        # Valid ports are always compared, so the reference tells when a data port opens
        waiting = {n for n in waiting if held["reference"][index[VALID_OF[fields[n]]]].strip("0") == ""}
        ports = [n for n, (a, b) in enumerate(zip(held["reference"], held["work"]))
                 if a != b and n not in waiting]
        if ports:
            return describe(cycle, fields, ports, held["reference"], held["work"])
    return None


def describe(cycle, fields, ports, ref_values, work_values):
    text = f"cycle {cycle}: {fields[ports[0]]} reference {ref_values[ports[0]]}, work {work_values[ports[0]]}"
    if len(ports) > 1:
        text += f", and {len(ports) - 1} more port(s)"
    return text


def main():
    parser = argparse.ArgumentParser(
        description="Run top-level tests with the port trace against the RTL of a reference commit and "
                    "against the work tree's RTL, with the work tree's testbench in both, and compare "
                    "the traces.")
    parser.add_argument("tests", nargs="*", metavar="TEST",
                        help="tests of dv/tests.txt (default: the list DEFAULT_TESTS of this script)")
    parser.add_argument("--ref", metavar="REF", help="reference commit (default: the merge base with main)")
    parser.add_argument("--rtl", metavar="DIR", default=str(ROOT / "rtl"),
                        help="RTL to compare with the reference (default: rtl/ of the work tree)")
    parser.add_argument("--strict", action="store_true",
                        help="compare the data ports also before their first valid")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="parallel builds and tests (default 2)")
    # A changed output often leaves the testbench waiting for words that never come, and the tests
    # of the default list take half a minute at most, so the runner's 900 s would only add wait.
    parser.add_argument("--timeout", type=float, default=300,
                        help="seconds before a test is stopped (default 300)")
    args = parser.parse_args()

    started = time.monotonic()
    names = list(dict.fromkeys(args.tests or DEFAULT_TESTS))
    try:
        listed = {test.name: test for test in run_tests.read_tests(run_tests.TESTS_FILE)}
    except run_tests.ConfigError as error:
        print(f"error: {error}")
        return 1
    reference = resolve_reference(args.ref)
    if reference is None:
        print(f"error: {args.ref or 'the merge base with main'} is not a commit")
        return 1
    top_bench = ROOT / "dv" / "tb"
    unknown = [name for name in names if name not in listed]
    untraced = [name for name in names if name in listed and top_bench not in
                (listed[name].bench.directory, *listed[name].bench.directory.parents)]
    if unknown or untraced:
        if unknown:
            print(f"error: not in {run_tests.relative(run_tests.TESTS_FILE)}: {' '.join(unknown)}")
        if untraced:
            print(f"error: not a test of the top-level testbench, so no trace: {' '.join(untraced)}")
        return 1
    rtl = Path(args.rtl).resolve()
    if not (rtl / "tt_top.sv").exists():
        print(f"error: no tt_top.sv in {rtl}")
        return 1
    if WORK_ROOT in (rtl, *rtl.parents):
        print(f"error: {run_tests.relative(rtl)} is inside {run_tests.relative(WORK_ROOT)}, which each run lays anew")
        return 1

    print(f"reference {reference[:7]} against {run_tests.relative(rtl)}, {len(names)} test(s)", flush=True)
    results = {}
    for version in VERSIONS:
        tree = WORK_ROOT / version
        prepare_tree(tree, version, reference, rtl, names)
        start = time.monotonic()
        status, results[version], log = run_version(tree, names, args.jobs, args.timeout)
        print(f"{version}: runner exit code {status} in {time.monotonic() - start:.0f} s "
              f"(log {run_tests.relative(log)})", flush=True)

    failed = 0
    width = max(len(name) for name in names)
    for name in names:
        equal, line = compare_test(name, results, args.strict)
        failed += not equal
        print(f"{name:<{width}}  {line}")
    elapsed = time.monotonic() - started
    print(f"{len(names) - failed} equal, {failed} not equal or not run, in {elapsed:.0f} s")
    return 1 if failed else 0


def compare_test(name, results, strict):
    """Whether one test passed the check, and its report: equal, or the first difference and whatever
    kept it from running."""
    problems = []
    traces = {}
    times = []
    for version in VERSIONS:
        passed, reason, seconds = results[version].get(name, (False, "no result", None))
        times.append("-" if seconds is None else f"{seconds:.0f} s")
        if not passed:
            problems.append(f"{version} run failed: {reason}")
        traces[version] = read_trace(WORK_ROOT / version / trace_path(name))
        if traces[version] is None:
            problems.append(f"no {version} trace")
        elif not traces[version][1]:
            problems.append(f"{version} trace has no line")
            traces[version] = None
    if traces["reference"] and traces["work"]:
        fields, reference = traces["reference"]
        if fields != traces["work"][0]:
            verdict = "the header lines differ"
        else:
            difference = first_difference(fields, reference, traces["work"][1], strict)
            verdict = f"differs at {difference}" if difference else "equal"
    else:
        verdict = "not compared"
    timing = f"reference {times[0]}, work {times[1]}"
    if verdict == "equal" and not problems:
        return True, f"equal ({len(reference)} lines, last change in cycle {reference[-1][0]}; {timing})"
    return False, f"{'; '.join([verdict, *problems])} ({timing})"


if __name__ == "__main__":
    sys.exit(main())
