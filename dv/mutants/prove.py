#!/usr/bin/env python3
import argparse
import importlib.util
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = ROOT / "dv" / "mutants"
FILE_LISTS = ("rtl/tt_default.f", "rtl/common/macros/models.f")
# The RAM wrappers and the macros behind them are compared at their pins
BLACKBOX = re.compile(r"^(tt_ram_\w+|fake\w+)$")
PASS_LINE = re.compile(r"DONE \(PASS, rc=0\)")


def strip_assertions(text):
    """The formal flow's reader of the RTL, which drops the ASSERTIONS sections."""
    spec = importlib.util.spec_from_file_location("formal_run", ROOT / "formal" / "run.py")
    module = importlib.util.module_from_spec(spec)
    sys.modules[spec.name] = module
    spec.loader.exec_module(module)
    return module.strip_assertions(text)


def file_list(tree, name):
    names = []
    for raw in (tree / name).read_text().splitlines():
        line = raw.split("//", 1)[0].split("#", 1)[0].strip()
        if line:
            names.append(line)
    return names


def blackbox(text):
    """The module header alone."""
    header = text[:text.index(");") + 2]
    return "(* blackbox *)\n" + header + "\nendmodule\n"


def stage(tree, folder):
    """The RTL of one tree, without assertions and with the RAMs as black boxes."""
    folder.mkdir(parents=True)
    for name in (name for listing in FILE_LISTS for name in file_list(tree, listing)):
        path = tree / name
        text = path.read_text()
        if BLACKBOX.match(path.stem):
            text = blackbox(text)
        else:
            text = strip_assertions(text)
        (folder / path.name).write_text(text)


def main():
    parser = argparse.ArgumentParser(
        description="Prove a mutant equivalent to the unchanged RTL with the job dv/mutants/ID.eqy.")
    parser.add_argument("--id", required=True, help="mutant id, which names the job")
    parser.add_argument("--original", type=Path, default=ROOT, help="tree with the unchanged RTL")
    parser.add_argument("--mutant", type=Path, required=True, help="tree with the fault applied")
    parser.add_argument("--work-dir", type=Path, required=True)
    parser.add_argument("--timeout", type=float, default=1800, help="seconds before the proof is stopped")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    args = parser.parse_args()

    job = HERE / f"{args.id}.eqy"
    if not job.exists():
        print(f"not proved: no job {job.relative_to(ROOT)}")
        return 1
    if not shutil.which("eqy"):
        print("not proved: eqy is not installed")
        return 1

    work = args.work_dir.resolve()
    if work.exists():
        shutil.rmtree(work)
    stage(args.original.resolve(), work / "gold")
    stage(args.mutant.resolve(), work / "gate")
    shutil.copy(job, work / job.name)
    for harness in HERE.glob(f"{args.id}_*.sv"):
        shutil.copy(harness, work / harness.name)

    command = ["eqy", "-f", "-j", str(args.jobs), job.name]
    try:
        status = subprocess.run(command, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace", timeout=args.timeout)
        output, returncode = status.stdout, status.returncode
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        if isinstance(output, bytes):
            output = output.decode(errors="replace")
        returncode = None
    (work / "eqy.log").write_text(output)

    lines = [line for line in output.splitlines() if "Warning: Wire" not in line]
    print("\n".join(lines[-12:]))
    if returncode is None:
        print(f"not proved: stopped after {args.timeout:.0f} s")
        return 1
    if returncode != 0 or not any(PASS_LINE.search(line) for line in lines):
        print(f"not proved: eqy ended with exit code {returncode}")
        return 1
    print(f"proved: {args.id} is equivalent to the unchanged RTL at every compared point")
    return 0


if __name__ == "__main__":
    sys.exit(main())
