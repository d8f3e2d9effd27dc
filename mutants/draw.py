#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# draw.py
# Draws one-line RTL faults into the mutant table
# -----------------------------------------------------------------------------
"""Draw mutant lines across the units and add them to mutants/table.csv.

Candidate lines are shuffled once with shuf and a fixed random source, then
taken in that order until each class (control, datapath) has its share. Rows
already in the table are kept, and their lines are never drawn again. With
--since, only the lines that differ from that git revision are candidates.
"""

import argparse
import csv
import fnmatch
import hashlib
import io
import re
import subprocess
import sys
import tempfile
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status", "note"]

HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that mutants/run.py",
    "# applies to a copy of rtl/ to check that the named test catches it.",
    "# They are never applied to rtl/ itself.",
]

SKIPPED_UNITS = {"pkg", "macros"}

CONTROL_NAMES = (
    "valid", "ready", "en", "we", "re", "state", "stall", "flush", "busy", "sel",
    "ptr", "count", "cnt", "req", "ack", "grant", "done", "start", "halt", "trap",
    "irq", "redirect", "issue", "retire", "kill", "full", "empty", "hit", "miss",
    "push", "pop",
)

DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|localparam|parameter|typedef|"
    r"module|endmodule|import|package|endpackage|function|endfunction|task|endtask|"
    r"genvar|end|begin|else|default|always_ff|always_comb|always|initial|for|case|"
    r"endcase|unique|`|\)|\()"
)
VERIFICATION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|\$error|\$display)\b")
ASSIGNMENT = re.compile(r"^(\s*)(assign\s+)?([A-Za-z_][\w\.\[\]:+\-]*)\s*(<=|=)\s*(.+);\s*$")
OPERAND = r"!?~?(?:[A-Za-z_][\w\.]*(?:\[[^\]]*\])*|\([^()]*\))"


# -----------------------------------------------------------------------------
# Operators
# -----------------------------------------------------------------------------

def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def invert_condition(text):
    match = re.search(r"\bif\s*\(", text)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = matching_paren(text, open_index)
    if close_index < 0:
        return None
    condition = text[open_index + 1:close_index]
    return text[:open_index + 1] + "!(" + condition + ")" + text[close_index:]


def swap_equality(text):
    match = re.search(r"==|!=", text)
    if not match or text[match.start() - 1:match.start()] in "=!<>":
        return None
    new = "!=" if match.group() == "==" else "=="
    return text[:match.start()] + new + text[match.end():]


def swap_add_sub(text):
    match = re.search(r"(?<=\S) ([+-]) (?=\S)", text)
    if not match:
        return None
    new = " - " if match.group(1) == "+" else " + "
    return text[:match.start()] + new + text[match.end():]


def off_by_one(text):
    match = re.search(r"\b(\d+)'([dDhHbB])([0-9a-fA-F_]+)\b", text)
    if not match:
        return None
    base = {"d": 10, "h": 16, "b": 2}[match.group(2).lower()]
    value = int(match.group(3).replace("_", ""), base) + 1
    if value >= 2 ** int(match.group(1)):
        value = 0
    digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
    return text[:match.start()] + f"{match.group(1)}'{match.group(2)}{digits}" + text[match.end():]


def swap_and_or(text):
    match = re.search(r"&&|\|\||(?<=\s)[&|](?=\s)", text)
    if not match:
        return None
    new = {"&&": "||", "||": "&&", "&": "|", "|": "&"}[match.group()]
    return text[:match.start()] + new + text[match.end():]


def drop_term(text):
    match = re.search(r"\s*(&&|\|\|)\s*" + OPERAND, text)
    if not match:
        return None
    return text[:match.start()] + text[match.end():]


def stuck_at(text):
    match = ASSIGNMENT.match(text)
    if not match or match.group(5).strip() in ("'0", "'1"):
        return None
    value = "'1" if match.group(5).strip() == "'0" else "'0"
    prefix = text[:match.start(5)]
    return prefix + value + ";"


OPERATORS = [
    ("invert-condition", invert_condition),
    ("swap-equality", swap_equality),
    ("swap-add-sub", swap_add_sub),
    ("off-by-one", off_by_one),
    ("swap-and-or", swap_and_or),
    ("drop-term", drop_term),
    ("stuck-at", stuck_at),
]


# -----------------------------------------------------------------------------
# Candidates
# -----------------------------------------------------------------------------

def classify(text):
    """Control when the line holds a condition or drives a control signal.

    A condition is an if, a case, a ?: or a comparison. A control signal has
    one of CONTROL_NAMES as a whole word of its name. Every other line is
    datapath.
    """
    if re.search(r"\bif\s*\(|\bcase\s*\(|\?|==|!=|<(?!=)|>", text):
        return "control"
    match = ASSIGNMENT.match(text)
    if match:
        target = match.group(3).lower()
        words = re.split(r"[^a-z0-9]+", target)
        if any(name in words or target.startswith(name + "_") for name in CONTROL_NAMES):
            return "control"
    return "datapath"


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def candidate_lines(rtl_dir):
    for path in sorted(rtl_dir.glob("*/*.sv")):
        unit = path.parent.name
        if unit in SKIPPED_UNITS:
            continue
        in_assertions = False
        for number, raw in enumerate(path.read_text().splitlines(), start=1):
            if re.match(r"^\s*//\s*Assertions\b", raw):
                in_assertions = True
            if in_assertions or raw.lstrip().startswith("//"):
                continue
            text = strip_comment(raw)
            if not text.strip() or VERIFICATION.search(text):
                continue
            if re.search(r"\bbegin\s*:", text) or re.match(r"^\s*(assign\s+)?unused_", text):
                continue
            if DECLARATION.match(text) and not re.match(r"^\s*(end\s+)?else\s+if\b", text):
                continue
            applicable = [name for name, operator in OPERATORS if operator(text) not in (None, text)]
            if applicable:
                yield unit, path.relative_to(rtl_dir).as_posix(), number, text


def added_lines(rtl_dir, revision):
    """Line numbers of each file under rtl_dir that are new since revision.

    Every line of a file that the revision does not hold counts as added."""
    result = subprocess.run(
        ["git", "diff", "--no-color", "--no-renames", "-U0", revision, "--", "."],
        cwd=rtl_dir, capture_output=True, text=True, check=True)
    added = {}
    current = None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            name = line[4:]
            current = None if name == "/dev/null" else name.split("/", 1)[1]
            if current is not None:
                added.setdefault(current, set())
        elif line.startswith("@@") and current is not None:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            if not match:
                sys.exit("draw.py: hunk header not understood: " + line)
            start = int(match.group(1))
            count = 1 if match.group(2) is None else int(match.group(2))
            added[current].update(range(start, start + count))
    prefix = subprocess.run(["git", "rev-parse", "--show-prefix"], cwd=rtl_dir,
                            capture_output=True, text=True, check=True).stdout.strip()
    return {name[len(prefix):] if name.startswith(prefix) else name: numbers
            for name, numbers in added.items()}


def mutate(text, row_id):
    applicable = [(name, operator) for name, operator in OPERATORS
                  if operator(text) not in (None, text)]
    name, operator = applicable[row_id % len(applicable)]
    return name, operator(text)


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------

def read_table(path):
    if not path.exists():
        return [], list(HEADER)
    lines = path.read_text().splitlines()
    header = [line for line in lines if line.startswith("#")]
    body = [line for line in lines if not line.startswith("#")]
    rows = list(csv.DictReader(io.StringIO("\n".join(body) + "\n")))
    return rows, header


def write_table(path, rows, header):
    buffer = io.StringIO()
    writer = csv.DictWriter(buffer, fieldnames=COLUMNS, lineterminator="\n")
    writer.writeheader()
    for row in rows:
        writer.writerow({column: row.get(column, "") for column in COLUMNS})
    path.write_text("\n".join(header) + "\n" + buffer.getvalue())


def read_tests(path):
    patterns = []
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                pattern, test = line.split()
                patterns.append((pattern, test))
    return patterns


def test_for(file_name, patterns):
    for pattern, test in patterns:
        if fnmatch.fnmatch(file_name, pattern):
            return test
    return ""


def random_source(seed, size=1 << 20):
    """A fixed byte stream for shuf, made from the seed alone."""
    blocks = []
    for counter in range(size // 32):
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    handle = tempfile.NamedTemporaryFile(prefix="mutant-draw-", delete=False)
    handle.write(b"".join(blocks))
    handle.close()
    return handle.name


def shuffle(keys, seed):
    source = random_source(seed)
    try:
        result = subprocess.run(
            ["shuf", f"--random-source={source}"],
            input="\n".join(keys) + "\n", capture_output=True, text=True, check=True)
    finally:
        Path(source).unlink()
    return result.stdout.splitlines()


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default="rtl", type=Path)
    parser.add_argument("--table", default="mutants/table.csv", type=Path)
    parser.add_argument("--tests", default="mutants/tests.txt", type=Path)
    parser.add_argument("--count", default=30, type=int, help="rows to add, half of them control")
    parser.add_argument("--control", type=int, default=None,
                        help="control rows to add, overriding the even split of --count")
    parser.add_argument("--retired", default="mutants/retired.csv", type=Path,
                        help="rows that left the table, whose lines are never drawn again")
    parser.add_argument("--seed", default=1, type=int)
    parser.add_argument("--units", nargs="*", help="draw from these units only")
    parser.add_argument("--files", nargs="*",
                        help="draw from these files under rtl/ only, as glob patterns")
    parser.add_argument("--since",
                        help="draw only from lines added or changed since this git revision")
    args = parser.parse_args()

    rows, header = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    retired = []
    if args.retired.exists():
        retired, _ = read_table(args.retired)
        taken |= {(row["file"], row["line"]) for row in retired}

    added = added_lines(args.rtl, args.since) if args.since else None

    candidates = {}
    for unit, file_name, number, text in candidate_lines(args.rtl):
        if added is not None and number not in added.get(file_name, ()):
            continue
        if args.units and unit not in args.units:
            continue
        if args.files and not any(fnmatch.fnmatch(file_name, pattern) for pattern in args.files):
            continue
        if (file_name, str(number)) not in taken:
            candidates[f"{file_name}:{number}"] = (unit, file_name, number, text)
    if not candidates:
        sys.exit("draw.py: no candidate lines under " + str(args.rtl))

    control = args.count // 2 if args.control is None else args.control
    quota = {"control": control, "datapath": args.count - control}
    # Ids of retired rows are never given again
    next_id = max((int(row["id"]) for row in rows + retired), default=0) + 1
    patterns = read_tests(args.tests)
    added = 0
    for key in shuffle(sorted(candidates), args.seed + len(rows)):
        unit, file_name, number, text = candidates[key]
        kind = classify(text)
        if quota[kind] == 0:
            continue
        operator, new = mutate(text, next_id)
        rows.append({
            "id": str(next_id), "unit": unit, "file": file_name, "line": str(number),
            "class": kind, "old": text.strip(), "new": new.strip(),
            "test": test_for(file_name, patterns), "status": "drawn", "note": operator,
        })
        quota[kind] -= 1
        next_id += 1
        added += 1

    write_table(args.table, rows, header)
    print(f"draw.py: added {added} rows to {args.table} "
          f"({quota['control']} control and {quota['datapath']} datapath left unfilled)")
    return 0 if added else 1


if __name__ == "__main__":
    sys.exit(main())
