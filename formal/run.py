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


# JOBS

def tasks_of(job):
    text = job.read_text()
    match = re.search(r"^\[tasks\]\n(.*?)(?=^\[|\Z)", text, re.MULTILINE | re.DOTALL)
    if not match:
        return [None]
    return [line.split()[0] for line in match.group(1).splitlines() if line.strip()
            and not line.strip().startswith("#")]


def run_job(source, build, job, task, timeout):
    name = job.stem + (f"_{task}" if task else "")
    command = ["sby", "-f", "-d", str(build / name), job.name] + ([task] if task else [])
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

    failed = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_job, source, build, job, task, args.timeout) for job, task in jobs]
        for future in futures:
            name, result, seconds = future.result()
            print(f"{result:<8} {name}  ({seconds:.0f} s, log {build / name}.log)", flush=True)
            failed += result != "PASS"
    print(f"{len(jobs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
