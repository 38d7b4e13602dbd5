#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"
REQUIRED = ("sby", "yosys", "yosys-abc", "yosys-smtbmc", "yices-smt2", "bitwuzla")

# TIERS
# make regress runs the tier all: every job as its .sby file says. CI runs the tier ci, where the
# jobs below run with other options, each a bounded check from reset of the same properties with
# the same harness, so that the step fits the time of a CI run on two cores. formal/README.rst
# ("Tiers") lists them with their times. Every other job runs in CI as in make regress.
TIERS = ("ci", "all")
CI_TIER = {
    "dedup_slots": {"mode": "bmc", "depth": "5", "engines": "smtbmc yices"},
    "dedup_claims": {"depth": "5", "engines": "smtbmc yices"},
    "dedup_final": {"mode": "bmc", "depth": "5", "engines": "smtbmc yices"},
    "dedup_survivors": {"depth": "5", "engines": "smtbmc yices"},
}


# SOURCES
# The RTL's own assertions use implications, which the Yosys front end does not take. Every RTL
# file is read here without its ASSERTIONS sections. A section ends where its enclosing block or
# the module ends, because a few units keep per-layer assertions inside a generate loop.

def strip_assertions(text):
    kept = []
    depth = None
    for line in text.splitlines(keepends=True):
        code = re.sub(r'"[^"]*"', '""', line).split("//", 1)[0]
        if line.strip().startswith("// ASSERTIONS"):
            depth = 0
            continue
        if depth is not None:
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            if depth < 0 or code.strip().startswith("endmodule"):
                depth = None
        if depth is None:
            kept.append(line)
    return "".join(kept)


def file_list(path):
    names = []
    for raw in path.read_text().splitlines():
        line = raw.split("//", 1)[0].split("#", 1)[0].strip()
        if line:
            names.append(line)
    return names


def stage(build):
    """One folder with the jobs, the harnesses and the stripped RTL side by side.

    The jobs read the RTL through rtl.f, which lists the shipped files and the macro models in the
    order of the project file lists, so a job does not name the files of the units it reaches."""
    if build.exists():
        shutil.rmtree(build)
    source = build / "src"
    source.mkdir(parents=True)
    names = file_list(ROOT / "rtl" / "tt_default.f") + file_list(ROOT / "rtl" / "common" / "macros" / "models.f")
    listed = []
    for name in names:
        path = ROOT / name
        staged = source / path.name
        staged.write_text(strip_assertions(path.read_text()))
        listed.append(str(staged))
    (source / "rtl.f").write_text("\n".join(listed) + "\n")
    for path in list(FORMAL.glob("*.sv")) + list(FORMAL.glob("*.sby")):
        shutil.copy(path, source / path.name)
    return source


# Seconds of wall time of each job alone on a quiet machine (formal/README.rst), which order the
# jobs, longest first. A job that is not listed starts last.
EXPECTED_SECONDS = {
    ("all", "dedup_slots"): 800, ("all", "dedup_survivors"): 320, ("all", "dedup_claims"): 300,
    ("all", "dedup_final"): 280, ("all", "cfg_lock"): 270, ("all", "event_seq_retire"): 225,
    ("all", "event_seq_order"): 160, ("all", "dedup_alloc_ports3"): 108, ("all", "meb_slots"): 63,
    ("all", "fifo_depth3"): 48, ("all", "dedup_alloc_ports2"): 48, ("all", "xchg_in_cover"): 32,
    ("all", "xchg_in_default"): 27, ("all", "fifo_depth4"): 16, ("all", "xchg_in_small"): 12,
}


# JOBS

def job_name(job, task):
    return job.stem + (f"_{task}" if task else "")


def resolve(text, task, tasks, options):
    """The text of one task of a job without task tags, with the given options and engines.

    A line tagged 'name:' is kept for its task only and loses the tag. The options replace the
    lines of [options] with the same key, and 'engines' replaces the whole [engines] section."""
    section = None
    out = []
    seen = set()
    for line in text.splitlines():
        header = re.fullmatch(r"\[(\w+)\]\s*", line)
        if header:
            if section == "options":
                for key, value in options.items():
                    if key != "engines" and key not in seen:
                        out.append(f"{key} {value}")
            section = header.group(1)
            if section == "tasks":
                continue
            out.append(line)
            if section == "engines" and "engines" in options:
                out.append(options["engines"])
            continue
        if section == "tasks":
            continue
        tag = re.match(r"^(\w+(?:\s+\w+)*):\s+(.*)$", line)
        if tag and all(word in tasks for word in tag.group(1).split()):
            if task not in tag.group(1).split():
                continue
            line = tag.group(2)
        if section == "engines" and "engines" in options and line.strip():
            continue
        if section == "options" and line.strip():
            key = line.split()[0]
            if key in options:
                if key in seen:
                    continue
                seen.add(key)
                line = f"{key} {options[key]}"
        out.append(line)
    if section == "options":
        out += [f"{key} {value}" for key, value in options.items() if key != "engines" and key not in seen]
    return "\n".join(out) + "\n"


def tasks_of(job):
    text = job.read_text()
    match = re.search(r"^\[tasks\]\n(.*?)(?=^\[|\Z)", text, re.MULTILINE | re.DOTALL)
    if not match:
        return [None]
    return [line.split()[0] for line in match.group(1).splitlines() if line.strip()
            and not line.strip().startswith("#")]


def run_job(source, build, job, task, timeout, tier):
    name = job_name(job, task)
    command = ["sby", "-f", "-d", str(build / name), job.name] + ([task] if task else [])
    if tier == "ci" and name in CI_TIER:
        # The job of the tier ci is written beside the original as a job of its own without tasks
        tasks = [item for item in tasks_of(job) if item]
        ci_job = source / f"{name}__ci.sby"
        ci_job.write_text(resolve(job.read_text(), task, tasks, CI_TIER[name]))
        command = ["sby", "-f", "-d", str(build / name), ci_job.name]
    start = time.monotonic()
    try:
        status = subprocess.run(command, cwd=source, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=timeout)
        output = status.stdout
    except subprocess.TimeoutExpired:
        return name, "TIMEOUT", time.monotonic() - start
    (build / f"{name}.log").write_text(output)
    done = re.findall(r"DONE \((\w+), rc=\d+\)", output)
    result = done[-1] if done else "ERROR"
    return name, result, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description="Run every SymbiYosys job of formal/.")
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "proofs")
    parser.add_argument("--filter", help="run only jobs whose name matches")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=1800, help="seconds before a job is stopped")
    parser.add_argument("--tier", choices=TIERS, default="all",
                        help="'all' runs every job as written (make regress, the default), 'ci' runs "
                             f"{', '.join(CI_TIER)} as the bounded checks of CI_TIER")
    args = parser.parse_args()

    missing = [tool for tool in REQUIRED if not shutil.which(tool)]
    if missing:
        print(f"error: {' '.join(missing)} not on PATH")
        return 1

    build = args.build_dir.resolve()
    source = stage(build)
    jobs = [(job, task) for job in sorted(source.glob("*.sby")) for task in tasks_of(job)]
    if args.filter:
        jobs = [(job, task) for job, task in jobs if re.search(args.filter, f"{job.stem}_{task}")]
    if not jobs:
        print("no formal job found")
        return 1
    unknown = sorted(set(CI_TIER) - {job_name(job, task) for job, task in
                                     ((job, task) for job in source.glob("*.sby") for task in tasks_of(job))})
    if unknown:
        print(f"error: CI_TIER names jobs that do not exist: {' '.join(unknown)}")
        return 1
    if args.tier == "ci":
        changed = [job_name(job, task) for job, task in jobs if job_name(job, task) in CI_TIER]
        print(f"tier ci: {len(changed)} of {len(jobs)} jobs with the options of CI_TIER "
              f"({', '.join(f'{name} ' + ' '.join(f'{key} {value}' for key, value in CI_TIER[name].items()) for name in changed) or 'none'}); "
              f"make regress runs them as written", flush=True)
    # The longest jobs start first, so that none is left to run alone at the end
    jobs.sort(key=lambda item: -EXPECTED_SECONDS.get((args.tier, job_name(*item)),
                                                     EXPECTED_SECONDS.get(("all", job_name(*item)), 0)))

    failed = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_job, source, build, job, task, args.timeout, args.tier) for job, task in jobs]
        for future in futures:
            name, result, seconds = future.result()
            print(f"{result:<8} {name}  ({seconds:.0f} s, log {build / name}.log)", flush=True)
            failed += result != "PASS"
    print(f"{len(jobs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
