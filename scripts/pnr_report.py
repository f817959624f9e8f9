#!/usr/bin/env python3
# =============================================================================
# pnr_report.py
# Table of the unit layout runs
# =============================================================================

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACK_LINE = re.compile(r"^(\w+)\s+(setup|hold)\s+(-?\d+(?:\.\d+)?)$")
SCOPES = ("whole", "reduced", "submodule", "shell")


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Readers
# -----------------------------------------------------------------------------


def read_text(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def read_metric(path, key):
    metrics = json.loads(read_text(path))
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return metrics[key]


def read_run(path):
    fields = read_text(path).split()
    if len(fields) != 3:
        raise ReportError(f"{path} does not hold a commit, top and build")
    return fields


def read_setting(text, name, default):
    match = re.search(rf"^PNR_{name}\s*[:?]?=\s*(\S+)\s*$", text, re.M)
    return match[1] if match else default


def read_scope(path, name):
    text = read_text(path)
    unit = read_setting(text, "UNIT", name)
    scope = read_setting(text, "SCOPE", "whole")
    if scope not in SCOPES:
        raise ReportError(f"{path}: unknown scope '{scope}'")
    return unit, scope


def read_slack(path):
    lines = read_text(path).splitlines()
    if "Slack" not in lines or "End of slack" not in lines:
        raise ReportError(f"{path} has no slack section")
    section = lines[lines.index("Slack") + 1 : lines.index("End of slack")]
    slack = {}
    for line in section:
        match = SLACK_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}: cannot read '{line}'")
        slack[match[1], match[2]] = float(match[3])
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"{path} has no {check} slack at {corner}")
    return slack


def read_unrouted(path):
    match = re.search(r"^Unrouted nets (\d+)$", read_text(path), re.M)
    if not match:
        raise ReportError(f"{path} has no count of unrouted nets")
    return int(match[1])


def read_boundary(path):
    match = re.search(r"^Boundary (\d+(?:\.\d+)?) launch \S+ capture \S+$", read_text(path), re.M)
    return float(match[1]) if match else None


# The rise-to-rise latency of the BC corner, which the rising-edge flops see
def read_latency(path):
    text = read_text(path)
    corner = text.find("Corner BC")
    if corner < 0:
        raise ReportError(f"{path} has no BC corner")
    match = re.compile(r"^\s*(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+latency$", re.M).search(text, corner)
    if not match or "rise -> rise" not in text[corner : match.start()]:
        raise ReportError(f"{path} has no rise latency at BC")
    return float(match[1]), float(match[2])


# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------


def unit_row(out, settings, name):
    folder = out / name
    base = Path("asap7") / name / "base"
    logs = folder / "logs" / base
    reports = folder / "reports" / base

    unit, scope = read_scope(settings / f"{name}.mk", name)
    commit, top, build = read_run(folder / "run.txt")
    finish = logs / "6_report.json"
    metric = lambda key: read_metric(finish, "finish__design__" + key)
    cells = metric("instance__count__stdcell") - metric("instance__count__class:tap_cell")
    macros = metric("instance__count__macros")
    area = metric("instance__area")
    utilization = metric("instance__utilization")
    drc = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    slack = read_slack(reports / "6_corners.rpt")
    unrouted = read_unrouted(reports / "6_corners.rpt")
    boundary = read_boundary(reports / "6_corners.rpt")
    latency = read_latency(reports / "6_latency.rpt")

    row = [name, unit, scope, top, build, commit]
    row += [f"{cells:,}", str(macros), f"{area:,.0f}", f"{100 * utilization:.0f}%"]
    row += [f"{slack[corner, check]:.1f}" for corner in CORNERS for check in CHECKS]
    row += [str(unrouted), str(drc)]
    row += ["none" if boundary is None else f"{boundary:.1f}", f"{latency[0]:.1f}-{latency[1]:.1f}"]
    problems = []
    if unrouted or drc or min(slack.values()) < 0:
        problems.append("unrouted nets, DRC violations or negative slack")
    if boundary is None:
        problems.append("not timed with the boundary constraints")
    return row, problems


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=Path("build/pnr"))
    parser.add_argument("--settings", type=Path, default=Path("syn/pnr"))
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    header = ["Run", "Unit", "Scope", "Top", "Build", "Commit"]
    header += ["Cells", "Macros", "Area um2", "Util"]
    header += [f"{corner} {check}" for corner in CORNERS for check in CHECKS]
    header += ["Unrouted", "DRC", "Boundary", "BC tree"]

    # A run file that make pnr does not take would leave its logic unchecked
    rows = []
    failed = [
        f"{path.stem}: {path} is not among the runs"
        for path in sorted(args.settings.glob("*.mk"))
        if path.stem != "config" and path.stem not in args.runs
    ]
    for name in args.runs:
        try:
            row, problems = unit_row(args.out, args.settings, name)
        except (ReportError, ValueError) as error:
            failed.append(f"{name}: {error}")
            continue
        rows.append(row)
        failed += [f"{name}: {problem}" for problem in problems]

    widths = [max(len(line[column]) for line in [header] + rows) for column in range(len(header))]
    for line in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())

    for message in failed:
        print(f"error: {message}", file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
