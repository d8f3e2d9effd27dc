#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# synth_summary.py
# Figures and critical paths from a synthesis log
# -----------------------------------------------------------------------------

import argparse
import pathlib
import re
import sys

RESULT_NOTE = re.compile(
    r"\[FLOW-040\] (?P<cells>\d+) cells, (?P<registers>\d+) of them registers, "
    r"area (?P<area>[\d.]+); the clock of (?P<period>[\d.]+) ps is "
    r"(?P<verdict>met with|missed by) (?P<margin>[\d.]+) ps"
)
OUT_OF_REACH_NOTE = re.compile(r"\[FLOW-042\]")
PATH_HEADER = re.compile(
    r"^Path from (?P<start>\S+) to (?P<end>\S+): starts at [-\d.]+, "
    r"arrives at (?P<arrival>[-\d.]+), is needed at (?P<required>[-\d.]+), "
    r"slack (?P<slack>[-\d.]+)$"
)
PATH_ROW = re.compile(r"^\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+\d+\s+(?P<cell>\S+) \(")
MACRO_ROW = re.compile(r"^\s+(?P<count>\d+)\s+(?P<area>[\d.]+)\s+(?P<cell>fake(ram|regfile)\S+)$")
IDEAL_SLACK = re.compile(r"^worst slack (?P<slack>[-\d.]+)$")

PATH_COUNT = 3


class SummaryError(Exception):
    pass


# -----------------------------------------------------------------------------
# Log parsing
# -----------------------------------------------------------------------------


def read_paths(lines):
    paths = []
    current = None
    for line in lines:
        header = PATH_HEADER.match(line)
        if header:
            current = {
                "start": header["start"],
                "end": header["end"],
                "slack": float(header["slack"]),
                "rows": 0,
            }
            paths.append(current)
            continue
        if current is None:
            continue
        if PATH_ROW.match(line):
            current["rows"] += 1
        elif line.strip() == "" or not line.startswith(" "):
            current = None

    # The first row is the launching flop or the cell that drives the port
    for path in paths:
        if path["rows"] < 1:
            raise SummaryError(f"path to {path['end']} has no cells")
        path["depth"] = path["rows"] - 1
    return paths


def summarize(log_path):
    text = log_path.read_text(errors="replace")
    lines = text.splitlines()

    result = RESULT_NOTE.search(text)
    if not result:
        raise SummaryError("no result note (cells, area, slack) in the log")
    margin = float(result["margin"])
    slack = margin if result["verdict"] == "met with" else -margin

    ideal = [IDEAL_SLACK.match(line) for line in lines]
    ideal = [match for match in ideal if match]
    if not ideal:
        raise SummaryError("no ideal-clock worst slack in the log")

    paths = read_paths(lines)
    if not paths:
        raise SummaryError("no critical path in the log")
    paths.sort(key=lambda path: path["slack"])

    macro_count = 0
    macro_area = 0.0
    for line in lines:
        row = MACRO_ROW.match(line)
        if row:
            macro_count += int(row["count"])
            macro_area += float(row["area"])

    return {
        "cells": int(result["cells"]),
        "registers": int(result["registers"]),
        "area": float(result["area"]),
        "macros": macro_count,
        "macro_area": macro_area,
        "period": float(result["period"]),
        "slack": slack,
        "out_of_reach": bool(OUT_OF_REACH_NOTE.search(text)),
        "ideal_slack": float(ideal[0]["slack"]),
        "paths": paths[:PATH_COUNT],
    }


# -----------------------------------------------------------------------------
# Summary file
# -----------------------------------------------------------------------------


def write_summary(name, summary, out_path):
    verdict = "met" if summary["slack"] >= 0 and not summary["out_of_reach"] else "MISSED"
    lines = [
        f"name            {name}",
        f"cells           {summary['cells']}",
        f"registers       {summary['registers']}",
        f"macros          {summary['macros']}",
        f"area_um2        {summary['area']:.1f}",
        f"macro_area_um2  {summary['macro_area']:.1f}",
        f"period_ps       {summary['period']:.0f}",
        f"slack_ps        {summary['slack']:.0f}",
        f"ideal_slack_ps  {summary['ideal_slack']:.0f}",
        f"clock           {verdict}",
    ]
    for index, path in enumerate(summary["paths"], start=1):
        lines.append(
            f"path{index}           slack {path['slack']:.0f} depth {path['depth']} "
            f"from {path['start']} to {path['end']}"
        )
    out_path.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


def read_summary(path):
    fields = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        fields[key] = value.strip()
    for key in ("name", "cells", "area_um2", "macro_area_um2", "slack_ps", "clock"):
        if key not in fields:
            raise SummaryError(f"{path} lacks {key}")
    return fields


def write_table(folder):
    summaries = sorted(folder.glob("*/summary.txt"))
    if not summaries:
        raise SummaryError(f"no summary.txt below {folder}")

    rows = [("Run", "Cells", "Area (um2)", "Macro area (um2)", "Slack (ps)", "Clock")]
    for path in summaries:
        fields = read_summary(path)
        rows.append(
            (
                fields["name"],
                fields["cells"],
                fields["area_um2"],
                fields["macro_area_um2"],
                fields["slack_ps"],
                fields["clock"],
            )
        )

    widths = [max(len(row[column]) for row in rows) for column in range(len(rows[0]))]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    print("  ".join(cell.ljust(width) for cell, width in zip(rows[0], widths)))
    print(rule)
    for row in rows[1:]:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)))
    print(rule)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--name")
    parser.add_argument("--log", type=pathlib.Path)
    parser.add_argument("--out", type=pathlib.Path)
    parser.add_argument("--table", type=pathlib.Path)
    arguments = parser.parse_args()

    try:
        if arguments.table:
            write_table(arguments.table)
            return 0
        if not (arguments.name and arguments.log and arguments.out):
            parser.error("--name, --log and --out are needed without --table")
        summary = summarize(arguments.log)
        write_summary(arguments.name, summary, arguments.out)
    except (OSError, SummaryError) as error:
        print(f"synth_summary.py: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
