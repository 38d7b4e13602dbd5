import difflib
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "unit", "kind", "operator", "old", "new", "tests", "waiver_or_proof"]
HEADER = [
    "# Deliberate one-line RTL bugs for mutation testing. run.py applies each row to a copy of the",
    "# repository under build/ and never to the product tree. Rows are only added by later draws, and",
    "# a row is removed only when its line is gone or its fault no longer builds. The last column",
    "# holds either a waiver with its reason or a proof that run.py runs again on every run.",
]
TOTAL = 62
MAX_WAIVERS = 2
PROOF_PREFIX = "Proof:"


# TABLE

def read_table(path=TABLE):
    rows = []
    if not path.exists():
        return rows
    for raw in path.read_text().splitlines():
        if not raw or raw.startswith("#") or raw.startswith("id\t"):
            continue
        fields = raw.split("\t")
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows, path=TABLE):
    lines = HEADER + ["\t".join(COLUMNS)]
    lines += ["\t".join(row[column] for column in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def test_names(row):
    return [name for name in row["tests"].split(",") if name and name != "-"]


def is_proof(row):
    return row["waiver_or_proof"].startswith(PROOF_PREFIX)


def is_waiver(row):
    return bool(row["waiver_or_proof"]) and not is_proof(row)


# LINE LOOKUP
# The line number of a row is the one it had in the commit that last wrote the row. Edits to the
# RTL since then move lines, so the file of that commit is aligned with the file of today, and the
# line is taken where the alignment carries it unchanged. A line that the alignment does not carry
# is gone, even where the same text is found elsewhere, because a repeated statement (two
# "if (packet_end) begin" lines in the formatter) would otherwise take the fault to another place.
# A row without such a commit (a draw not committed yet, or no history) keeps its number when the
# line still holds the text, and otherwise follows the text where exactly one line holds it.

def row_commit(row, root=ROOT):
    """The last commit that wrote the row with its present file and line number, or None."""
    pattern = "^" + "\t".join([row["id"], row["file"], row["line"]]) + "\t"
    try:
        status = subprocess.run(
            ["git", "-C", str(root), "log", "-1", "--format=%H", "-G", pattern, "--",
             str(TABLE.relative_to(ROOT))],
            capture_output=True, text=True, timeout=60)
    except (OSError, subprocess.TimeoutExpired):
        return None
    commit = status.stdout.strip()
    return commit if status.returncode == 0 and commit else None


def file_at(commit, name, root=ROOT):
    status = subprocess.run(["git", "-C", str(root), "show", f"{commit}:{name}"],
                            capture_output=True, text=True, errors="replace")
    return status.stdout.splitlines() if status.returncode == 0 else None


def locate(row, lines, root=ROOT):
    """Find the row's line in the present lines of its file.

    Returns (number, how) with how one of 'in place', 'moved', 'moved, by text', or (None, reason)
    when the line is gone."""
    number = int(row["line"])
    old = row["old"]

    commit = row_commit(row, root)
    before = file_at(commit, row["file"], root) if commit else None
    if before and 0 < number <= len(before) and before[number - 1].strip() == old:
        matcher = difflib.SequenceMatcher(None, before, lines, autojunk=False)
        for tag, first, last, start, _ in matcher.get_opcodes():
            if tag == "equal" and first <= number - 1 < last:
                present = start + number - first
                return present, "in place" if present == number else "moved"
        return None, f"changed or removed since {commit[:10]}"

    if 0 < number <= len(lines) and lines[number - 1].strip() == old:
        return number, "in place"
    matches = [index + 1 for index, line in enumerate(lines) if line.strip() == old]
    if len(matches) == 1:
        return matches[0], "moved, by text"
    if matches:
        return None, f"{len(matches)} lines hold the text"
    return None, "no line holds the text"
