#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
SLACKS = [(f"{check}_{corner}", f"finish__timing__{check}__ws__corner:{corner}")
          for corner in CORNERS for check in ("setup", "hold")]
# The power controller has clock gates and no flops, so its latency report is
# empty. Every other unit must show a latency.
FLOPLESS = {"power_ctrl"}
COLUMNS = ["unit", "cells", "macros", "core_um", "DRC", *(key for key, _ in SLACKS),
           "latency_slow", "latency_fast", "run_time", "RTL", "verdict"]


def read(path):
    try:
        return path.read_text().strip()
    except OSError:
        return None


def latency(path, problems, required):
    """Least and most latency of the rising clock edge over the flops and macros, from report_clock_latency."""
    text = read(path)
    if text is None:
        problems.append(f"no {path.name}")
        return "-"
    found = re.search(r"^rise -> rise$.*?^\s*(-?[0-9]+\.[0-9]+)\s+(-?[0-9]+\.[0-9]+) latency$", text, re.M | re.S)
    if found:
        return f"{float(found.group(1)):.2f}-{float(found.group(2)):.2f}"
    if required:
        problems.append(f"no rising-edge latency parsed from {path.name}")
    return "-"


def unit_row(root, unit, sdc_key):
    work = root / unit
    logs = work / "logs" / "ihp-sg13g2" / f"sby_{unit}" / "base"
    reports = work / "reports" / "ihp-sg13g2" / f"sby_{unit}" / "base"
    row = dict.fromkeys(COLUMNS, "-")
    row.update(unit=unit, core_um=read(work / "core_side_um.txt") or "-", RTL=read(work / "rtl_commit.txt") or "-")
    status = read(work / "status.txt")
    if status != "done":
        row["verdict"] = "RUNNING" if status == "running" else "FAIL"
        return row, [status or "not laid out"]
    problems = []
    seconds = read(work / "runtime_s.txt")
    if seconds and seconds.isdigit():
        row["run_time"] = f"{int(seconds) // 3600}h{int(seconds) // 60 % 60:02d}"
    signed = read(work / "sdc_key.txt")
    if signed != sdc_key:
        problems.append(f"signed off against SDC {signed}, not {sdc_key}")

    # STOCK METRICS
    # The route step stops the flow on an unrouted net, so a finished layout is routed.
    try:
        route = json.loads((logs / "5_2_route.json").read_text())
        final = json.loads((logs / "6_report.json").read_text())
    except (OSError, ValueError) as error:
        return row, problems + [f"no flow metrics: {error}"]
    row["cells"] = final.get("finish__design__instance__count__stdcell", "-")
    row["macros"] = final.get("finish__design__instance__count__macros", "-")
    drc = route.get("detailedroute__route__drc_errors")
    if not isinstance(drc, int):
        problems.append("no router DRC count in 5_2_route.json")
    else:
        row["DRC"] = drc
        if drc:
            problems.append(f"{drc} router DRC violations")
    for key, metric in SLACKS:
        slack = final.get(metric)
        if not isinstance(slack, (int, float)):
            problems.append(f"no {metric} in 6_report.json")
            continue
        row[key] = f"{slack:+.3f}"
        if slack < 0:
            problems.append(f"negative {key.replace('_', ' ')} slack")
    for supply in ("VDD", "VSS"):
        if final.get(f"finish__power__grid__{supply}__joined") != 1:
            problems.append(f"{supply} grid not joined or not checked")
    for corner in CORNERS:
        row[f"latency_{corner}"] = latency(reports / f"6_clock_latency_{corner}.rpt", problems, unit not in FLOPLESS)
    row["verdict"] = "FAIL" if problems else "pass"
    return row, problems


def main():
    root, sdc_key, units = Path(sys.argv[1]), sys.argv[2], sys.argv[3:]
    rows, failures = [], []
    for unit in units:
        row, problems = unit_row(root, unit, sdc_key)
        rows.append(row)
        failures += [f"{unit}: {problem}" for problem in problems]
    widths = [max(len(key), *(len(str(row[key])) for row in rows)) for key in COLUMNS]
    for line in [dict(zip(COLUMNS, COLUMNS))] + rows:
        print("  ".join(str(line[key]).ljust(width) for key, width in zip(COLUMNS, widths)))
    print(f"Worst slack in ns at each corner from the flow's final report (extracted parasitics,")
    print(f"propagated clocks) against SDC {sdc_key}. Latency is the least and most clock latency")
    print("in ns from the unit's clock port to its flops and SRAM macros.")
    for failure in failures:
        print(f"pnr: FAIL, {failure}")
    if failures:
        return 1
    print(f"pnr: PASS, all {len(rows)} units routed with no router DRC violation and no negative slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
