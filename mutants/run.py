#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# run.py
# Applies mutant rows to RTL copies and runs their tests
# -----------------------------------------------------------------------------
"""Run rows of mutants/table.csv.

Each row is applied to its own copy of the RTL folder under
build/mutants/<id>/, checked to build, and run against its test through
`make sim TEST=... RTL_DIR=...`. A row is killed only when the test ran and
failed. A build error, a wall-clock time-out or a missing result is never a
kill. The test is first run once on the unchanged RTL, and rows whose test
fails there are not judged. With --results, a test that passed in that
folder after the last change of any source is taken as its own baseline.
"""

import argparse
import csv
import io
import os
import re
import shutil
import concurrent.futures
import subprocess
import sys
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status", "note"]
SETTLED = {"equivalent", "waived"}
MAX_WAIVED = 2


def read_table(path):
    lines = path.read_text().splitlines()
    header = [line for line in lines if line.startswith("#")]
    body = [line for line in lines if not line.startswith("#")]
    return list(csv.DictReader(io.StringIO("\n".join(body) + "\n"))), header


def write_table(path, rows, header):
    buffer = io.StringIO()
    writer = csv.DictWriter(buffer, fieldnames=COLUMNS, lineterminator="\n")
    writer.writeheader()
    for row in rows:
        writer.writerow({column: row.get(column, "") for column in COLUMNS})
    path.write_text("\n".join(header) + "\n" + buffer.getvalue())


def read_units(path):
    units = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            units.append(line)
    return units


def make(args, variables, timeout, log):
    command = ["make", "--no-print-directory", "-C", str(args.root)] + variables
    with open(log, "w") as handle:
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def run_test(args, test, rtl_dir, work_dir):
    """Return PASS, FAIL, NOBUILD, timeout or error for one test run."""
    results = work_dir / "results"
    shutil.rmtree(results, ignore_errors=True)
    code = make(args, ["sim", f"TEST={test}", f"RTL_DIR={rtl_dir}",
                       f"BUILD_DIR={work_dir / 'build'}", f"RESULTS_DIR={results}"],
                args.timeout, work_dir / "test.log")
    if code is None:
        return "timeout"
    result_file = results / f"{test}.result"
    if not result_file.exists():
        return "error"
    return result_file.read_text().strip()


def newest_source(root, skip):
    """Latest change of any file under root, outside the folders named in skip."""
    newest = 0.0
    for folder, names, files in os.walk(root):
        names[:] = [name for name in names if name not in skip]
        for name in files:
            newest = max(newest, os.stat(os.path.join(folder, name)).st_mtime)
    return newest


def earlier_pass(results, test, newest):
    """True when the test passed in the results folder after every source change."""
    if results is None:
        return False
    result_file = results / f"{test}.result"
    try:
        return (result_file.stat().st_mtime > newest
                and result_file.read_text().strip() == "PASS")
    except OSError:
        return False


def module_name(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    return match.group(1) if match else ""


def apply_row(args, row, work_dir):
    """Copy the RTL folder and change the row's line. Returns the copy or a status."""
    rtl_copy = work_dir / "rtl"
    shutil.rmtree(work_dir, ignore_errors=True)
    shutil.copytree(args.rtl, rtl_copy)
    target = rtl_copy / row["file"]
    if not target.exists():
        return "line-gone"
    lines = target.read_text().splitlines(keepends=True)
    texts = [line.split("//", 1)[0].strip() for line in lines]
    index = int(row["line"]) - 1
    if index >= len(lines) or texts[index] != row["old"]:
        # A line that other edits moved keeps its row when its text stands
        # exactly once in the file
        matches = [number for number, text in enumerate(texts) if text == row["old"]]
        if len(matches) != 1:
            return "line-gone"
        index = matches[0]
        row["line"] = str(index + 1)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return rtl_copy


def judge(args, row, baselines):
    work_dir = (args.root / args.work / row["id"]).resolve()
    if not row["test"]:
        return "error", "no test named"

    test = row["test"]
    if baselines[test] != "PASS":
        return "baseline-fail", f"{test} gives {baselines[test]} on the unchanged RTL"

    rtl_copy = apply_row(args, row, work_dir)
    if isinstance(rtl_copy, str):
        return rtl_copy, "line differs from the table"

    mutated = rtl_copy / row["file"]
    code = make(args, ["mutant-build", f"RTL_DIR={rtl_copy}", f"MUTANT_FILE={mutated}",
                       f"MUTANT_TOP={module_name(mutated)}"],
                args.timeout, work_dir / "build.log")
    if code != 0:
        return "no-build", "see build.log"

    verdict = run_test(args, test, rtl_copy, work_dir)
    return {"FAIL": "killed", "PASS": "survived", "NOBUILD": "no-build"}.get(
        verdict, verdict), f"{test} gives {verdict}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    scope = parser.add_mutually_exclusive_group(required=True)
    scope.add_argument("--all", action="store_true", help="every row")
    scope.add_argument("--ci", type=Path, help="file listing the units whose rows run")
    scope.add_argument("--id", nargs="+", help="these rows")
    parser.add_argument("--table", default="mutants/table.csv", type=Path)
    parser.add_argument("--rtl", default="rtl", type=Path)
    parser.add_argument("--root", default=".", type=Path, help="folder of the Makefile")
    parser.add_argument("--work", default="build/mutants", type=Path)
    parser.add_argument("--timeout", default=600, type=int, help="seconds for one make call")
    parser.add_argument("--update", action="store_true", help="write statuses into the table")
    parser.add_argument("--jobs", default=1, type=int, help="rows run at once")
    parser.add_argument("--results", type=Path,
                        help="results folder of the test step, read for the baselines")
    args = parser.parse_args()

    if args.ci:
        units = read_units(args.ci)
        if not units:
            print(f"No units listed in {args.ci}: no mutants run")
            return 0

    if not args.table.exists():
        print(f"run.py: {args.table} does not exist")
        return 1
    rows, header = read_table(args.table)

    if args.all:
        selected = rows
    elif args.ci:
        selected = [row for row in rows if row["unit"] in units]
        missing = sorted(set(units) - {row["unit"] for row in rows})
        if missing:
            print(f"run.py: no rows for listed units: {' '.join(missing)}")
            return 1
    else:
        selected = [row for row in rows if row["id"] in args.id]
        if len(selected) != len(args.id):
            print("run.py: some requested rows are not in the table")
            return 1
    if not selected:
        print("run.py: no rows selected")
        return 1

    waived = sum(1 for row in rows if row["status"] == "waived")
    counts = {}
    baselines = {}
    pending = [row for row in selected if row["status"] not in SETTLED]

    # Baselines first, one per test, so that rows never race on them
    tests = sorted({row["test"] for row in pending if row["test"]})
    newest = newest_source(args.root, {".git", "build", "__pycache__", args.work.parts[0]})
    reused = [test for test in tests if earlier_pass(args.results, test, newest)]
    for test in reused:
        baselines[test] = "PASS"
        print(f"baseline {test}: PASS in {args.results}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        base_dirs = {test: (args.root / args.work / f"baseline-{test}").resolve()
                     for test in tests if test not in reused}
        for path in base_dirs.values():
            path.mkdir(parents=True, exist_ok=True)
        futures = {test: pool.submit(run_test, args, test, args.rtl.resolve(), path)
                   for test, path in base_dirs.items()}
        for test, future in futures.items():
            baselines[test] = future.result()
            print(f"baseline {test}: {baselines[test]} on the unchanged RTL", flush=True)

        verdicts = {row["id"]: pool.submit(judge, args, row, baselines) for row in pending}
        for row in selected:
            if row["status"] in SETTLED:
                status, detail = row["status"], row["note"]
            else:
                status, detail = verdicts[row["id"]].result()
                row["status"] = status
            counts[status] = counts.get(status, 0) + 1
            print(f"{row['id']:>4}  {status:<13} {row['file']}:{row['line']}  {detail}",
                  flush=True)

    if args.update:
        write_table(args.table, rows, header)

    print("mutants: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    if waived > MAX_WAIVED:
        print(f"run.py: {waived} rows are waived, more than {MAX_WAIVED}")
        return 1
    bad = [status for status in counts if status not in SETTLED | {"killed"}]
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
