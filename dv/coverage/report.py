#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# report.py
# Line, branch and cover point report of merged runs
# -----------------------------------------------------------------------------

import argparse
import fnmatch
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
RECORD = re.compile(r"^C '(.*)' (\d+)$")


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Coverage files
# -----------------------------------------------------------------------------

def read_points(path):
    """Return a list of (fields, count) of one Verilator coverage file."""
    if not os.path.isfile(path):
        raise ReportError("coverage file missing: %s" % path)
    points = []
    with open(path, errors="replace") as source:
        for number, line in enumerate(source, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = RECORD.match(line)
            if not match:
                raise ReportError("%s:%d: line not parsed: %s" % (path, number, line[:80]))
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            if "t" not in fields or "f" not in fields or "l" not in fields:
                raise ReportError("%s:%d: point without type, file or line" % (path, number))
            points.append((fields, int(match.group(2))))
    if not points:
        raise ReportError("coverage file holds no points: %s" % path)
    return points


def relative(path):
    full = os.path.normpath(os.path.join(ROOT, path))
    return os.path.relpath(full, ROOT)


def line_set(fields):
    text = fields.get("S", fields["l"])
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------

def read_exclusions(path):
    """Each line holds a file pattern, an optional :first-last range and a reason."""
    if not os.path.isfile(path):
        raise ReportError("exclusions file missing: %s" % path)
    exclusions = []
    with open(path) as source:
        for number, line in enumerate(source, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            target, _, reason = text.partition(" ")
            if not reason.strip():
                raise ReportError("%s:%d: exclusion without a reason" % (path, number))
            pattern, _, span = target.partition(":")
            if span:
                match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
                if not match:
                    raise ReportError("%s:%d: bad line range %s" % (path, number, span))
                first = int(match.group(1))
                last = int(match.group(2) or first)
            else:
                first, last = None, None
            exclusions.append({"pattern": pattern, "first": first, "last": last,
                               "reason": reason.strip(), "used": False, "where": number})
    return exclusions


def excluded(exclusions, path, lines):
    for entry in exclusions:
        if not fnmatch.fnmatch(path, entry["pattern"]):
            continue
        if entry["first"] is None or all(entry["first"] <= n <= entry["last"] for n in lines):
            entry["used"] = True
            return True
    return False


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

def unit_of(path):
    parts = path.split(os.sep)
    return parts[1] if len(parts) > 2 else "."


def summarize(points, exclusions):
    """Merge points of every instance by source position."""
    branches = {}
    lines = {}
    groups = {}
    for fields, count in points:
        kind = fields["t"]
        if kind in ("line", "branch"):
            path = relative(fields["f"])
            if not path.startswith("rtl" + os.sep):
                continue
            covered = line_set(fields)
            if excluded(exclusions, path, covered):
                continue
            if kind == "branch":
                key = (path, fields["l"], fields.get("n", ""), fields.get("o", ""))
                branches[key] = branches.get(key, 0) + count
            for number in covered:
                key = (path, number)
                lines[key] = lines.get(key, 0) + count
        elif kind == "covergroup":
            name = fields.get("h", "")
            groups[name] = groups.get(name, 0) + count
    return lines, branches, groups


def table(lines, branches):
    units = {}
    for (path, _), count in lines.items():
        entry = units.setdefault(unit_of(path), [0, 0, 0, 0])
        entry[1] += 1
        entry[0] += count > 0
    for (path, *_), count in branches.items():
        entry = units.setdefault(unit_of(path), [0, 0, 0, 0])
        entry[3] += 1
        entry[2] += count > 0
    return units


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged", help="merged coverage file")
    parser.add_argument("--runs", nargs="*", default=[], help="coverage file of every run")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--line-target", type=float, required=True)
    parser.add_argument("--branch-target", type=float, required=True)
    parser.add_argument("--min-cover-points", type=int, default=1)
    parser.add_argument("--holes", help="file for every unhit line, branch and cover point")
    args = parser.parse_args()

    try:
        for path in args.runs:
            read_points(path)
        points = read_points(args.merged)
        exclusions = read_exclusions(args.exclusions)
        lines, branches, groups = summarize(points, exclusions)
    except (ReportError, OSError, ValueError) as error:
        print("COVERAGE ERROR: %s" % error)
        return 1

    failed = []
    units = table(lines, branches)
    if not units:
        print("COVERAGE ERROR: no line or branch point of rtl/ in %s" % args.merged)
        return 1

    print("%-8s %16s %8s %16s %8s" % ("unit", "lines", "%", "branches", "%"))
    for unit in sorted(units):
        line_hit, line_total, branch_hit, branch_total = units[unit]
        print("%-8s %7d / %6d %7.1f%% %7d / %6d %7.1f%%" % (
            unit, line_hit, line_total, percent(line_hit, line_total),
            branch_hit, branch_total, percent(branch_hit, branch_total)))
    line_hit = sum(entry[0] for entry in units.values())
    line_total = sum(entry[1] for entry in units.values())
    branch_hit = sum(entry[2] for entry in units.values())
    branch_total = sum(entry[3] for entry in units.values())
    line_figure = percent(line_hit, line_total)
    branch_figure = percent(branch_hit, branch_total)
    print("%-8s %7d / %6d %7.1f%% %7d / %6d %7.1f%%" % (
        "core", line_hit, line_total, line_figure, branch_hit, branch_total, branch_figure))

    if line_figure < args.line_target:
        failed.append("lines %.1f%% below %.1f%%" % (line_figure, args.line_target))
    if branch_figure < args.branch_target:
        failed.append("branches %.1f%% below %.1f%%" % (branch_figure, args.branch_target))

    missed = sorted(name for name, count in groups.items() if count == 0)
    print("cover points: %d of %d hit" % (len(groups) - len(missed), len(groups)))
    for name in missed:
        print("  missed %s" % name)
    if len(groups) < args.min_cover_points:
        failed.append("%d cover points found, %d expected" % (len(groups), args.min_cover_points))
    if missed:
        failed.append("%d cover points missed" % len(missed))

    for entry in exclusions:
        if not entry["used"]:
            print("exclusion on line %d matches no point: %s" % (entry["where"], entry["pattern"]))

    if args.holes:
        with open(args.holes, "w") as out:
            for (path, number), count in sorted(lines.items()):
                if count == 0:
                    out.write("line   %s:%d\n" % (path, number))
            for (path, number, column, kind), count in sorted(branches.items()):
                if count == 0:
                    out.write("branch %s:%s:%s %s\n" % (path, number, column, kind))
            for name in missed:
                out.write("cover  %s\n" % name)

    if failed:
        print("COVERAGE FAILED: " + ", ".join(failed))
        return 1
    print("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
