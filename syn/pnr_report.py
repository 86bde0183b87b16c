#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
SIGNOFF_KEYS = (
    "cells",
    "macros",
    "core_area_um2",
    "utilization_pct",
    "routed",
    "setup_slow_ns",
    "hold_slow_ns",
    "setup_fast_ns",
    "hold_fast_ns",
)
SLACK_KEYS = ("setup_slow_ns", "setup_fast_ns", "hold_slow_ns", "hold_fast_ns")
COLUMNS = (
    ("unit", "unit"),
    ("cells", "cells"),
    ("macros", "macros"),
    ("core_side_um", "core side um"),
    ("core_area_um2", "core um^2"),
    ("utilization_pct", "util %"),
    ("routed", "routed"),
    ("drc", "DRC"),
    ("setup_slow_ns", "setup slow"),
    ("setup_fast_ns", "setup fast"),
    ("hold_slow_ns", "hold slow"),
    ("hold_fast_ns", "hold fast"),
    ("runtime", "run time"),
    ("verdict", "verdict"),
)


def read_text(path):
    try:
        return path.read_text().strip()
    except OSError:
        return None


def drc_count(reports, logs):
    """Router violations from the detailed router's final report, checked against its log."""
    report = reports / "5_route_drc.rpt"
    log = read_text(logs / "5_2_route.log")
    if log is None:
        return None, "no detailed routing log"
    counts = re.findall(r"Number of violations = (\d+)", log)
    if not counts:
        return None, "no violation count in the detailed routing log"
    logged = int(counts[-1])
    text = read_text(report)
    if text is None:
        if logged == 0:
            return 0, None
        return None, "no router DRC report"
    listed = len(re.findall(r"^\s*violation type", text, re.MULTILINE))
    if listed != logged:
        return max(listed, logged), "router DRC report and log disagree"
    return listed, None


def unit_row(root, unit):
    design = f"sby_{unit}"
    work = root / unit
    results = work / "results" / PLATFORM / design / "base"
    reports = work / "reports" / PLATFORM / design / "base"
    logs = work / "logs" / PLATFORM / design / "base"
    row = {key: "-" for key, _ in COLUMNS}
    row["unit"] = unit
    problems = []

    status = read_text(work / "status.txt")
    if status is None:
        return row, ["not laid out"]
    if status == "running":
        row["verdict"] = "RUNNING"
        return row, ["still running"]
    if status != "done":
        row["verdict"] = "FAIL"
        return row, [status]

    runtime = read_text(work / "runtime_s.txt")
    if runtime and runtime.isdigit():
        minutes = int(runtime) // 60
        row["runtime"] = f"{minutes // 60}h{minutes % 60:02d}"
    else:
        problems.append("no run time")
    side = read_text(work / "core_side_um.txt")
    if side:
        row["core_side_um"] = side

    figures = {}
    text = read_text(work / "signoff.txt")
    for line in (text or "").splitlines():
        fields = line.split()
        if len(fields) != 2 or fields[0] not in SIGNOFF_KEYS:
            problems.append(f"unparsed sign-off line '{line}'")
            continue
        figures[fields[0]] = fields[1]
    for key in SIGNOFF_KEYS:
        if key not in figures:
            problems.append(f"no {key}")
    row.update(figures)

    if figures.get("routed", "yes") != "yes":
        problems.append("unrouted nets")
    for key in SLACK_KEYS:
        if key not in figures:
            continue
        try:
            slack = float(figures[key])
        except ValueError:
            problems.append(f"{key} is '{figures[key]}'")
            continue
        if slack < 0:
            problems.append(f"negative {key.removesuffix('_ns').replace('_', ' ')} slack")

    drc, problem = drc_count(reports, logs)
    if problem:
        problems.append(problem)
    if drc is not None:
        row["drc"] = str(drc)
        if drc:
            problems.append(f"{drc} router DRC violations")
    return row, problems


def main():
    parser = argparse.ArgumentParser(description="Tabulate the unit layouts of syn/pnr.sh.")
    parser.add_argument("--root", required=True, type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    failures = []
    for unit in args.units:
        row, problems = unit_row(args.root, unit)
        if row["verdict"] == "-":
            row["verdict"] = "FAIL" if problems else "pass"
        rows.append(row)
        failures.extend(f"{unit}: {problem}" for problem in problems)

    widths = [max(len(title), *(len(str(row[key])) for row in rows)) for key, title in COLUMNS]
    print("  ".join(title.ljust(width) for (_, title), width in zip(COLUMNS, widths)))
    for row in rows:
        print("  ".join(str(row[key]).ljust(width) for (key, _), width in zip(COLUMNS, widths)))
    print("Slacks in ns at 12.5 ns, slow and fast corners, from the routed layout with extracted RC.")
    for failure in failures:
        print(f"pnr: FAIL, {failure}")
    if failures:
        return 1
    print(f"pnr: PASS, all {len(rows)} units routed with no DRC violation and no negative slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
