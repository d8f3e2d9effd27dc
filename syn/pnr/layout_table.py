#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# layout_table.py
# Layout figures of each unit as a table
# -----------------------------------------------------------------------------

"""Read the reports that make pnr leaves for each run and print one table row
per run: cells, macros, areas, worst setup and hold slack at each corner,
router DRC count, unrouted nets and the equivalence verdict. A missing report,
a missing figure or a line that is not understood fails the script."""

import argparse
import json
import pathlib
import re
import sys

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return metrics[key]


def read_corners(path):
    """Slack per corner and check, and the routing counts of corner_report.tcl."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    slacks = {}
    counts = {}
    section = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        header = re.fullmatch(r"corner (\w+) (setup|hold)", text)
        row = re.fullmatch(r"(\S+)\s+(-?\d+(?:\.\d+)?)", text)
        count = re.fullmatch(r"(signal|unrouted) nets (\d+)", text)
        if header:
            section = (header.group(1), header.group(2))
        elif count:
            counts[count.group(1)] = int(count.group(2))
        elif row and section is not None:
            value = float(row.group(2))
            slacks[section] = min(value, slacks.get(section, value))
        elif text == "" or re.fullmatch(r"Group\s+Slack", text) or re.fullmatch(r"-+", text):
            continue
        else:
            raise ReportError(f"{path}:{number}: line not understood: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"no {check} slack of corner {corner} in {path}")
    for kind in ("signal", "unrouted"):
        if kind not in counts:
            raise ReportError(f"no {kind} net count in {path}")
    return slacks, counts


def count_drc(path):
    """Violations listed in the router's DRC report, empty when clean."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def read_run(run_dir, name):
    flow = run_dir / "flow"
    logs = flow / "logs" / PLATFORM / name / VARIANT
    reports = flow / "reports" / PLATFORM / name / VARIANT

    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    finish = read_json(finish_path)
    route = read_json(route_path)

    drc_metric = int(metric(route, "detailedroute__route__drc_errors", route_path))
    drc_listed = count_drc(reports / "5_route_drc.rpt")
    if drc_metric != drc_listed:
        raise ReportError(f"{name}: {drc_metric} DRC errors counted but {drc_listed} listed")

    slacks, counts = read_corners(reports / "6_corners.rpt")

    verdict_path = run_dir / "eq" / "verdict"
    if not verdict_path.is_file():
        raise ReportError(f"missing verdict {verdict_path}")
    verdict_text = verdict_path.read_text().strip()
    if not re.fullmatch(r"\d+", verdict_text):
        raise ReportError(f"{verdict_path}: verdict not understood: {verdict_text}")
    verdict = int(verdict_text)

    return {
        "name": name,
        "cells": int(metric(finish, "finish__design__instance__count__stdcell", finish_path)),
        "macros": int(metric(finish, "finish__design__instance__count__macros", finish_path)),
        "cell_area": float(metric(finish, "finish__design__instance__area", finish_path)),
        "die_area": float(metric(finish, "finish__design__die__area", finish_path)),
        "slacks": slacks,
        "drc": drc_metric,
        "unrouted": counts["unrouted"],
        "equivalent": "proved" if verdict == 0 else f"failed (exit {verdict})",
        "met": (
            drc_metric == 0
            and counts["unrouted"] == 0
            and verdict == 0
            and all(value >= 0 for value in slacks.values())
        ),
    }


def table(rows):
    headers = ["Run", "Cells", "Macros", "Cell area", "Die area"]
    headers += [f"{check.capitalize()} {corner}" for corner in CORNERS for check in CHECKS]
    headers += ["DRC", "Unrouted", "Equivalence"]
    lines = []
    for row in rows:
        cells = [row["name"], str(row["cells"]), str(row["macros"])]
        cells += [f"{row['cell_area']:.1f}", f"{row['die_area']:.1f}"]
        cells += [f"{row['slacks'][(corner, check)]:.1f}" for corner in CORNERS for check in CHECKS]
        cells += [str(row["drc"]), str(row["unrouted"]), row["equivalent"]]
        lines.append(cells)
    widths = [max(len(headers[k]), *(len(line[k]) for line in lines)) for k in range(len(headers))]
    rule = "  ".join("=" * width for width in widths)
    out = [rule, "  ".join(h.ljust(w) for h, w in zip(headers, widths)).rstrip(), rule]
    for line in lines:
        out.append("  ".join(c.ljust(w) for c, w in zip(line, widths)).rstrip())
    out.append(rule)
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, help="folder of the runs")
    parser.add_argument("--run", action="append", required=True, help="run name, in order")
    args = parser.parse_args()

    rows = []
    failed = False
    for name in args.run:
        try:
            rows.append(read_run(pathlib.Path(args.dir) / name, name))
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            print(f"layout_table.py: {error}", file=sys.stderr)
            failed = True
    if rows:
        print(table(rows))
    missed = [row["name"] for row in rows if not row["met"]]
    if missed:
        print("targets missed by: " + ", ".join(missed))
    return 1 if failed or missed else 0


if __name__ == "__main__":
    sys.exit(main())
