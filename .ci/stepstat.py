#!/usr/bin/env python3
import argparse
import os
import resource
import subprocess
import sys
import threading
import time
from pathlib import Path

PAGE_KB = os.sysconf("SC_PAGE_SIZE") // 1024


def children_map():
    """Parent pid to child pids of every process now on the machine."""
    children = {}
    for entry in os.scandir("/proc"):
        if not entry.name.isdigit():
            continue
        try:
            text = Path(entry.path, "stat").read_text()
        except OSError:
            continue
        # The command name may hold spaces and parentheses, so split after its last ')'
        fields = text[text.rindex(")") + 2:].split()
        children.setdefault(int(fields[1]), []).append(int(entry.name))
    return children


def tree_rss_kb(root):
    """Summed and largest resident set of a process and its descendants, in kB."""
    children = children_map()
    total = largest = 0
    stack = [root]
    while stack:
        pid = stack.pop()
        stack += children.get(pid, [])
        try:
            pages = int(Path(f"/proc/{pid}/statm").read_text().split()[1])
        except (OSError, ValueError, IndexError):
            continue
        total += pages * PAGE_KB
        largest = max(largest, pages * PAGE_KB)
    return total, largest


def main():
    parser = argparse.ArgumentParser(description="Run a command and report its wall time, CPU time and peak memory.")
    parser.add_argument("--output", type=Path, help="write the report line here as well")
    parser.add_argument("--label", default="", help="word put in front of the report line")
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        parser.error("no command given")

    start = time.monotonic()
    process = subprocess.Popen(command)
    peak = [0, 0]
    done = threading.Event()

    def sample():
        while not done.is_set():
            total, largest = tree_rss_kb(process.pid)
            peak[0] = max(peak[0], total)
            peak[1] = max(peak[1], largest)
            done.wait(0.5)

    sampler = threading.Thread(target=sample, daemon=True)
    sampler.start()
    try:
        status = process.wait()
    except KeyboardInterrupt:
        process.terminate()
        status = process.wait()
    done.set()
    sampler.join()
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    # ru_maxrss of the waited-for descendants covers processes shorter than the sampling interval
    largest = max(peak[1], usage.ru_maxrss)
    line = (f"{args.label + ' ' if args.label else ''}wall {time.monotonic() - start:.0f} s, "
            f"cpu {usage.ru_utime + usage.ru_stime:.0f} s, peak {peak[0] / 1024:.0f} MB "
            f"(largest process {largest / 1024:.0f} MB)")
    print(line, file=sys.stderr, flush=True)
    if args.output:
        args.output.parent.mkdir(parents=True, exist_ok=True)
        with args.output.open("a") as handle:
            handle.write(line + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
