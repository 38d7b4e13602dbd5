#!/usr/bin/env python3
import argparse
import hashlib
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

from mutant_table import ROOT, TABLE, TOTAL, locate, read_table, write_table

TESTS_FILE = ROOT / "dv" / "tests.txt"

# Testbench folder of each unit, and for the common cells the one test that exercises the cell
UNIT_BENCH = {
    "cfg": "cfg",
    "event_seq": "event_seq",
    "link_input": "link_input",
    "zsel": "zsel",
    "finder": "finder",
    "finder_lane": "finder",
    "dedup": "dedup",
    "fit": "fit",
    "fit_tables": "fit",
    "decision": "decision",
    "decision_popcount": "decision",
    "outfmt": "outfmt",
    "meb": "meb",
    "meb_seg_ring": "meb",
    "fifo": "common",
    "ram_sp": "common",
    "reset_sync": "common",
    "axis_slice": "common",
    "ram_1r1w": "outfmt",
}
COMMON_TEST = {
    "fifo": "common_fifo",
    "ram_sp": "common_ram",
    "reset_sync": "common_reset_sync",
    "axis_slice": "common_axis_slice",
}

CONTROL_WORDS = {
    "state", "valid", "ready", "count", "cnt", "ptr", "busy", "done", "pending", "lock", "locked",
    "users", "idle", "age", "timer", "open", "close", "closed", "empty", "avail", "alloc",
    "free", "start", "started", "finish", "release", "acquire", "commit", "swap", "copy", "grant",
    "req", "ack", "enable", "enabled", "seen", "load", "push", "pop", "active", "head", "tail",
    "phase", "first", "last", "expired", "step", "advance", "issue", "wait", "stall", "hold", "take",
    "accept", "drop", "run", "launch", "used", "overflow", "flag", "flags", "sel", "select", "mode",
    "turn", "finished", "give", "back", "claim", "settled", "final", "live",
}
# Exchange logic: a line names a signal, field or constant with one of these words, or one of the
# phrases, or lies in a section whose heading names a part of the exchange
EXCHANGE_WORDS = {
    "xin", "xout", "xchg", "xcfg", "xform", "xstatus", "xside", "xidx", "imp", "import", "imports",
    "imported", "local", "fwd", "withhold", "edge", "edges", "deadline", "ceded", "source", "position",
    "scheduled", "overdue", "late",
}
EXCHANGE_PHRASES = ("commit_at", "commit_due", "last_evnum")
# The budget flag of the contribution word shares the word late with the late commit
NOT_EXCHANGE = {"late", "late_o"}
EXCHANGE_SECTION = re.compile(r"\b(IMPORTS?|EDGE|DEADLINE|COLLECTOR|RECEIVER|SCHEDULED|LATE COMMIT|EXCHANGE)\b")
SECTION_HEADING = re.compile(r"^\s*// ([A-Z][A-Z0-9 ,:/'()-]*)$")
EXCHANGE_RULE = (
    "A line carries exchange logic when its code, without comments, names a signal, field or "
    "constant one of whose words (split at underscores and dots, trailing digits dropped) is one of "
    + ", ".join(sorted(EXCHANGE_WORDS)) + ", or that contains " + ", ".join(EXCHANGE_PHRASES)
    + ", or when the line lies in a section whose heading in capitals names IMPORT, EDGE, DEADLINE, "
    "COLLECTOR, RECEIVER, SCHEDULED, LATE COMMIT or EXCHANGE. The names late and late_o alone are "
    "the budget flag of the contribution word and do not count. The rule reads the RTL only.")

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|input|output|inout|"
    r"module|endmodule|function|endfunction|task|import|tt_\w+_t\b|tt_\w+_e\b|\w+_t\s+\w|\w+_e\s+\w)")


# CANDIDATE LINES

def rtl_files():
    files = sorted((ROOT / "rtl").glob("tt_*.sv")) + sorted((ROOT / "rtl" / "common").glob("*.sv"))
    return [path for path in files if path.name not in ("tt_pkg.sv", "tt_top.sv")]


def unit_name(path):
    return path.stem[3:] if path.stem.startswith("tt_") else path.stem


def code_part(line):
    return line.split("//", 1)[0].rstrip()


def balanced(text):
    return text.count("(") == text.count(")") and text.count("[") == text.count("]") \
        and text.count("{") == text.count("}")


def candidate_lines(path):
    """Yield (number, text, kind, in_reset) for single-line logic statements before the assertions."""
    previous = ";"
    in_comment = False
    reset_indent = None
    in_reset = False
    in_function = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        stripped = raw.strip()
        if stripped.startswith("// ASSERTIONS"):
            return
        if in_comment:
            if "*/" in stripped:
                in_comment = False
            continue
        if stripped.startswith("/*") and "*/" not in stripped:
            in_comment = True
            continue
        code = code_part(raw)
        text = code.strip()
        if not text or text.startswith("`"):
            continue
        indent = len(code) - len(code.lstrip())
        if re.match(r"(end\s+else\s+)?if \(!rst_ni\)", text):
            reset_indent = indent
            in_reset = True
        elif in_reset and indent == reset_indent and text.startswith("end"):
            in_reset = False
        if re.match(r"function\b", text):
            in_function = True
        if text.startswith("endfunction"):
            in_function = False
        complete_before = previous.endswith((";", "begin", "end", "else", ")", "endcase", "endgenerate"))
        previous = text
        if not complete_before or in_function or DECLARATION.match(text) or not balanced(text):
            continue
        if re.match(r"(for|while|repeat|case|unique|priority|always|initial|assert|cover|assume)\b", text):
            continue
        if "$" in text or "rst_ni" in text:
            continue
        kind = None
        if re.match(r"(end\s+else\s+)?if \(.*\)\s*begin$", text) or re.match(r"if \(.*\)$", text):
            kind = "control"
        elif re.match(r"assign\s+\S.*=.*;$", text) or re.match(r"[\w.\[\]:'+\- ]+\s(<=|=)\s.*;$", text):
            target = re.split(r"\s(?:<=|=)\s", text.replace("assign ", "", 1), maxsplit=1)[0]
            words = set(re.split(r"[^a-z]+", target.lower()))
            kind = "control" if words & CONTROL_WORDS else "datapath"
        elif re.match(r"[\w']+(\s*,\s*[\w']+)*\s*:\s*\S.*;$", text) and "?" not in text:
            kind = "control"
        if kind is None:
            continue
        yield number, raw, kind, in_reset


# EXCHANGE LINES

def name_terms(code):
    """The exchange words and phrases that the names of a line of code contain."""
    found = set()
    for name in re.findall(r"[A-Za-z_]\w*", code):
        low = name.lower()
        if low in NOT_EXCHANGE:
            continue
        for word in low.split("_"):
            if word.rstrip("0123456789") in EXCHANGE_WORDS:
                found.add(word.rstrip("0123456789"))
        for phrase in EXCHANGE_PHRASES:
            if re.search(rf"(^|_){phrase}(_|$)", low):
                found.add(phrase)
    return found


def exchange_lines(path):
    """{number: reason} of the lines of a file that carry exchange logic."""
    lines = {}
    section = ""
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        heading = SECTION_HEADING.match(raw)
        if heading:
            section = heading.group(1)
            continue
        terms = name_terms(code_part(raw))
        if terms:
            lines[number] = ", ".join(sorted(terms))
        elif EXCHANGE_SECTION.search(section) and code_part(raw).strip():
            lines[number] = f"section {section}"
    return lines


def list_exchange(paths):
    for path in paths:
        marked = exchange_lines(path)
        candidates = [(number, raw, kind) for number, raw, kind, in_reset in candidate_lines(path)
                      if applicable(raw, in_reset)]
        chosen = [(number, raw, kind) for number, raw, kind in candidates if number in marked]
        print(f"{path.relative_to(ROOT)}: {len(chosen)} of {len(candidates)} candidate lines")
        for number, raw, kind in chosen:
            print(f"  {number:5d}  {kind:<8}  {raw.strip()}    [{marked[number]}]")


# FAULT OPERATORS
# Each returns the changed line or None. Spaces around binary operators come from the formatter,
# which keeps shifts and nonblocking assignments apart from the relational operators.

def expression_span(line):
    """Start of the part of a statement that an operator may change (the condition or the value)."""
    match = re.search(r"\bif \(", line)
    if match:
        return match.end() - 1
    match = re.search(r"\s(<=|=)\s", line)
    if match:
        return match.end()
    return line.find(":") + 1


def replace_first(line, old, new):
    start = expression_span(line)
    position = line.find(old, start)
    if position < 0:
        return None
    return line[:position] + new + line[position + len(old):]


def op_relational(line):
    for old, new in ((" <= ", " < "), (" >= ", " > "), (" < ", " <= "), (" > ", " >= ")):
        result = replace_first(line, old, new)
        if result:
            return result
    return None


def op_equality(line):
    start = expression_span(line)
    positions = [(line.find(token, start), token) for token in (" == ", " != ")]
    positions = [(position, token) for position, token in positions if position >= 0]
    if not positions:
        return None
    position, token = min(positions)
    new = " != " if token == " == " else " == "
    return line[:position] + new + line[position + 4:]


def op_logical(line):
    start = expression_span(line)
    positions = [(line.find(token, start), token) for token in (" && ", " || ")]
    positions = [(position, token) for position, token in positions if position >= 0]
    if not positions:
        return None
    position, token = min(positions)
    new = " || " if token == " && " else " && "
    return line[:position] + new + line[position + 4:]


def op_increment(line):
    for old, new in ((" + 1'b1", " - 1'b1"), (" - 1'b1", " + 1'b1"), (" + 1;", " - 1;"), (" - 1;", " + 1;")):
        result = replace_first(line, old, new)
        if result:
            return result
    return None


def op_drop_increment(line):
    for old in (" + 1'b1", " - 1'b1"):
        result = replace_first(line, old, "")
        if result:
            return result
    return None


def op_bit_index(line):
    start = expression_span(line)
    match = re.compile(r"\[(\d+)\]").search(line, start)
    if match:
        value = int(match.group(1))
        new = value - 1 if value > 0 else value + 1
        return line[:match.start()] + f"[{new}]" + line[match.end():]
    match = re.compile(r"\[(\d+):(\d+)\]").search(line, start)
    if match:
        high, low = int(match.group(1)), int(match.group(2))
        shift = -1 if low > 0 else 1
        return line[:match.start()] + f"[{high + shift}:{low + shift}]" + line[match.end():]
    return None


def op_constant(line):
    start = expression_span(line)
    match = re.compile(r"(\d+)'([bdh])([0-9a-fA-F_]+)").search(line, start)
    if match:
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
        value = (value ^ 1) if width == 1 else (value + 1) % (1 << width)
        text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        return line[:match.start()] + f"{width}'{base}{text}" + line[match.end():]
    match = re.compile(r"'([01])\b").search(line, start)
    if match and line[match.start() - 1] in " ({,":
        return line[:match.start()] + ("'1" if match.group(1) == "0" else "'0") + line[match.end():]
    return None


def op_invert_condition(line):
    match = re.search(r"\bif \((.*)\)(\s*begin)?$", line)
    if not match or not balanced(match.group(1)):
        return None
    return line[:match.start()] + f"if (!({match.group(1)}))" + (match.group(2) or "")


def op_swap_mux(line):
    start = expression_span(line)
    body = line[start:]
    if body.count(" ? ") != 1 or body.count(" : ") != 1 or not body.endswith(";"):
        return None
    condition, rest = body.split(" ? ")
    first, second = rest[:-1].split(" : ")
    if not (balanced(first) and balanced(second)):
        return None
    return line[:start] + f"{condition} ? {second} : {first};"


def op_reset_value(line):
    for old, new in ((" <= '0;", " <= '1;"), (" <= 1'b0;", " <= 1'b1;"), (" <= 1'b1;", " <= 1'b0;")):
        if line.endswith(old):
            return line[:-len(old)] + new
    return None


def op_invert_value(line):
    match = re.search(r"\s(<=|=)\s([A-Za-z_][\w.]*(\[[\w:]+\])?);$", line)
    if not match or re.fullmatch(r"[A-Z][A-Z0-9_]*", match.group(2)):
        return None
    return line[:match.start(2)] + f"~{match.group(2)};"


OPERATORS = {
    "relational": op_relational,
    "equality": op_equality,
    "logical": op_logical,
    "increment": op_increment,
    "drop_increment": op_drop_increment,
    "bit_index": op_bit_index,
    "constant": op_constant,
    "invert_condition": op_invert_condition,
    "swap_mux": op_swap_mux,
    "reset_value": op_reset_value,
    "invert_value": op_invert_value,
}


def applicable(line, in_reset):
    if in_reset:
        result = op_reset_value(line)
        return {"reset_value": result} if result else {}
    found = {}
    for name, operator in OPERATORS.items():
        if name == "reset_value":
            continue
        result = operator(line)
        if result and result != line:
            found[name] = result
    return found


# RANDOM DRAW

def random_source(seed, path):
    """A fixed byte stream for shuf, made from the seed's SHA-256 in counter mode."""
    with path.open("wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffle(items, source):
    if not items:
        return []
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


# TESTS

def tests_by_bench():
    benches = {}
    for raw in TESTS_FILE.read_text().splitlines():
        words = raw.split("#", 1)[0].split()
        if len(words) >= 3:
            benches.setdefault(Path(words[1]).name, []).append(words[0])
    return benches


def expected_tests(unit, benches):
    if unit in COMMON_TEST:
        return [COMMON_TEST[unit]]
    if unit in UNIT_BENCH:
        return benches.get(UNIT_BENCH[unit], [])
    # A file split out of a unit is tested by the unit's testbench
    prefixes = [name for name in benches if unit == name or unit.startswith(name + "_")]
    return benches[max(prefixes, key=len)] if prefixes else []


# BUILD CHECK

def lint_ok(path, number, new_line, module, scratch):
    """Lint the module with the fault applied, in a scratch copy of rtl/."""
    copy = scratch / "rtl"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy)
    target = copy / path.relative_to(ROOT / "rtl")
    lines = target.read_text().splitlines(keepends=True)
    lines[number - 1] = new_line + "\n"
    target.write_text("".join(lines))
    command = ["verilator", "--lint-only", "--quiet", "-Wall", "--top-module", module]
    if (copy / "lint_waivers.vlt").exists():
        command.append("rtl/lint_waivers.vlt")
    command += ["-f", "rtl/tt_default.f", "-f", "rtl/common/macros/models.f"]
    status = subprocess.run(command, cwd=scratch, capture_output=True, text=True)
    return status.returncode == 0


# TABLE

def used_ids(rows):
    """Ids of the table and of every row it ever held, so that a removed row's id is not reused."""
    numbers = {int(row["id"][1:]) for row in rows}
    status = subprocess.run(["git", "-C", str(ROOT), "log", "-p", "--format=", "--",
                             str(TABLE.relative_to(ROOT))], capture_output=True, text=True)
    numbers |= {int(number) for number in re.findall(r"^[+-]m(\d+)\t", status.stdout, re.MULTILINE)}
    return numbers


def drop_gone(rows):
    """Rows whose line is still there, with their present line numbers."""
    kept, present = [], {}
    for row in rows:
        path = ROOT / row["file"]
        number, how = locate(row, path.read_text().splitlines()) if path.exists() else (None, "file gone")
        if number is None:
            print(f"removed {row['id']} ({row['file']}:{row['line']}): {how}")
            continue
        kept.append(row)
        present[row["id"]] = number
    return kept, present


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL faults into dv/mutants/mutants.tsv.",
                                     epilog="Exchange logic (--exchange, --list-exchange): " + EXCHANGE_RULE)
    parser.add_argument("--seed", help="name that fixes the draw")
    parser.add_argument("--add", action="store_true",
                        help="remove the rows whose line is gone and draw only the missing rows")
    parser.add_argument("--total", type=int, default=TOTAL, help="rows the table holds, half of them control")
    parser.add_argument("--no-lint", action="store_true", help="skip the build check of each fault")
    parser.add_argument("--table", type=Path, default=TABLE, help="table to write")
    parser.add_argument("--files", default="",
                        help="comma-separated RTL file names that a later draw for new units takes its lines from")
    parser.add_argument("--exchange", action="store_true",
                        help="take only the lines that carry exchange logic, by the rule below")
    parser.add_argument("--list-exchange", action="store_true",
                        help="print the candidate lines of each file that carry exchange logic, and draw nothing")
    args = parser.parse_args()
    table = args.table.resolve()
    only = {name.strip() for name in args.files.split(",") if name.strip()}
    paths = [path for path in rtl_files() if not only or path.name in only]
    if args.list_exchange:
        list_exchange(paths)
        return 0
    if not args.seed:
        parser.error("--seed is required for a draw")

    rows = read_table(table)
    if rows and not args.add:
        print(f"{table} exists; use --add to draw the missing rows", file=sys.stderr)
        return 1
    next_id = 1 + max(used_ids(rows), default=0)
    rows, present = drop_gone(rows)
    taken = {(row["file"], str(present[row["id"]])) for row in rows}
    have = {kind: sum(row["kind"] == kind for row in rows) for kind in ("control", "datapath")}
    wanted = {"control": max(0, args.total // 2 - have["control"]),
              "datapath": max(0, args.total - args.total // 2 - have["datapath"])}
    count = sum(wanted.values())
    if not count:
        write_table(rows, table)
        print(f"{table} holds {len(rows)} rows, none to draw")
        return 0
    benches = tests_by_bench()

    with tempfile.TemporaryDirectory() as scratch_name:
        scratch = Path(scratch_name)
        source = scratch / "random"
        random_source(args.seed, source)

        # Candidate lines, shuffled per file and kind
        pools = {}
        for path in paths:
            relative = str(path.relative_to(ROOT))
            marked = exchange_lines(path) if args.exchange else None
            for number, raw, kind, in_reset in candidate_lines(path):
                if (relative, str(number)) in taken:
                    continue
                if marked is not None and number not in marked:
                    continue
                faults = applicable(raw, in_reset)
                if faults:
                    pools.setdefault((path, kind), []).append((number, raw, faults))
        order = {}
        for key, entries in pools.items():
            by_number = {str(number): (number, raw, faults) for number, raw, faults in entries}
            order[key] = [by_number[number] for number in shuffle(sorted(by_number), source)]

        # Round robin over the files in shuffled order, alternating the kind
        files = [Path(name) for name in shuffle(sorted({str(path) for path, _ in pools}), source)]
        drawn = []
        kind_turn = 0
        while sum(wanted.values()) and any(order.values()):
            progress = False
            for path in files:
                if not sum(wanted.values()):
                    break
                kinds = ["control", "datapath"] if kind_turn % 2 == 0 else ["datapath", "control"]
                for kind in kinds:
                    if not wanted[kind] or not order.get((path, kind)):
                        continue
                    number, raw, faults = order[(path, kind)].pop(0)
                    operator = shuffle(sorted(faults), source)[0]
                    new = faults[operator]
                    module = path.stem
                    if not args.no_lint and not lint_ok(path, number, new, module, scratch):
                        print(f"skipped {path.relative_to(ROOT)}:{number} ({operator}): does not lint")
                        continue
                    drawn.append((path, number, kind, operator, raw, new))
                    wanted[kind] -= 1
                    kind_turn += 1
                    progress = True
                    break
            if not progress:
                break

    for path, number, kind, operator, raw, new in drawn:
        unit = unit_name(path)
        tests = expected_tests(unit, benches)
        rows.append({
            "id": f"m{next_id:02d}",
            "file": str(path.relative_to(ROOT)),
            "line": str(number),
            "unit": unit,
            "kind": kind,
            "operator": operator,
            "old": raw.strip(),
            "new": new.strip(),
            "tests": ",".join(tests) if tests else "-",
            "waiver_or_proof": "",
        })
        next_id += 1
    write_table(rows, table)
    control = sum(kind == "control" for _, _, kind, *_ in drawn)
    print(f"drew {len(drawn)} faults ({control} control, {len(drawn) - control} datapath) "
          f"with seed {args.seed} into {table}")
    return 0 if len(drawn) == count else 1


if __name__ == "__main__":
    sys.exit(main())
