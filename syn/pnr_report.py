#!/usr/bin/env python3
import argparse
import hashlib
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
SIGNOFF_KEYS = (
    "sdc",
    "cells",
    "macros",
    "core_area_um2",
    "utilization_pct",
    "routable_nets",
    "unrouted_nets",
    "routed",
    "setup_slow_ns",
    "hold_slow_ns",
    "setup_fast_ns",
    "hold_fast_ns",
    "supply_VDD",
    "supply_VSS",
)
OPENS_KEYS = ("extracted_nets", "open_nets")
CORNERS = ("slow", "fast")
SINK_KINDS = ("latency_register", "latency_gate")
PORT_KEYS = ("port_latency", "clock_output", "port_slack")
SLACK_KEYS = ("setup_slow_ns", "setup_fast_ns", "hold_slow_ns", "hold_fast_ns")
COLUMNS = (
    ("unit", "unit"),
    ("cells", "cells"),
    ("macros", "macros"),
    ("core_side_um", "core side um"),
    ("utilization_pct", "util %"),
    ("routed", "routed"),
    ("open_nets", "opens"),
    ("drc", "DRC"),
    ("setup_slow_ns", "setup slow"),
    ("hold_slow_ns", "hold slow"),
    ("setup_fast_ns", "setup fast"),
    ("hold_fast_ns", "hold fast"),
    ("latency_slow", "latency slow"),
    ("latency_fast", "latency fast"),
    ("runtime", "run time"),
    ("rtl", "RTL"),
    ("sdc_key", "SDC"),
    ("verdict", "verdict"),
)


def sdc_hash(path):
    """Sign-off files are named by this hash of the SDC, as in syn/pnr.sh."""
    return hashlib.sha1(path.read_bytes()).hexdigest()[:8]


def read_text(path):
    try:
        return path.read_text().strip()
    except OSError:
        return None


def read_figures(path, keys, problems):
    """Two-field lines; an unknown or missing key is a problem, never a default."""
    figures = {}
    text = read_text(path)
    if text is None:
        problems.append(f"no {path.name}")
        return figures
    for line in text.splitlines():
        fields = line.split()
        if fields and fields[0] in ("open", *SINK_KINDS, *PORT_KEYS):
            continue
        if len(fields) != 2 or fields[0] not in keys:
            problems.append(f"unparsed line '{line}' in {path.name}")
            continue
        figures[fields[0]] = fields[1]
    for key in keys:
        if key not in figures:
            problems.append(f"no {key} in {path.name}")
    return figures


def latency_value(text, line, problems):
    if text == "-":
        return None
    try:
        return float(text)
    except ValueError:
        problems.append(f"unparsed latency '{text}' in '{line}'")
        return None


def read_latency(path, problems):
    """Clock insertion delays of a sign-off file, in ns from the unit's clock port.

    Returns {"units": {(kind, corner): (min, max, sinks)},
    "ports": {(key, port, corner): (min, max, sinks)}, "slack": {port: (setup, hold)}}.
    A range with no sinks has None for min and max. Both corners of both sink
    kinds must be there, and a unit with no sink at all is a problem.
    """
    latency = {"units": {}, "ports": {}, "slack": {}}
    text = read_text(path)
    if text is None:
        problems.append(f"no {path.name}")
        return latency
    for line in text.splitlines():
        fields = line.split()
        if not fields or fields[0] not in (*SINK_KINDS, *PORT_KEYS):
            continue
        if fields[0] == "port_slack":
            if len(fields) != 4:
                problems.append(f"unparsed line '{line}' in {path.name}")
                continue
            latency["slack"][fields[1]] = tuple(latency_value(field, line, problems) for field in fields[2:])
            continue
        if fields[0] in SINK_KINDS:
            fields.insert(1, "")
        if len(fields) != 6 or fields[2] not in CORNERS or not fields[5].isdigit():
            problems.append(f"unparsed line '{line}' in {path.name}")
            continue
        low = latency_value(fields[3], line, problems)
        high = latency_value(fields[4], line, problems)
        sinks = int(fields[5])
        if sinks and (low is None or high is None):
            problems.append(f"no latency for {sinks} sinks in '{line}'")
            continue
        if fields[0] in SINK_KINDS:
            latency["units"][(fields[0], fields[2])] = (low, high, sinks)
        else:
            latency["ports"][(fields[0], fields[1], fields[2])] = (low, high, sinks)
    for kind in SINK_KINDS:
        for corner in CORNERS:
            if (kind, corner) not in latency["units"]:
                problems.append(f"no {kind} {corner} in {path.name}")
    for corner in CORNERS:
        if not any(latency["units"].get((kind, corner), (None, None, 0))[2] for kind in SINK_KINDS):
            problems.append(f"no clock sink at the {corner} corner in {path.name}")
    return latency


def unit_latency(latency, corner):
    """The flops' range, or the gating cells' where the unit has no flop."""
    for kind in SINK_KINDS:
        low, high, sinks = latency["units"].get((kind, corner), (None, None, 0))
        if sinks:
            return low, high
    return None


def count(figures, key, problems):
    value = figures.get(key)
    if value is None:
        return None
    if not value.isdigit():
        problems.append(f"{key} is '{value}'")
        return None
    return int(value)


def drc_count(reports, logs):
    """Router violations after the detailed router's last pass, checked against its report."""
    log = read_text(logs / "5_2_route.log")
    if log is None:
        return None, "no detailed routing log"
    if "Complete detail routing" not in log:
        return None, "the detailed router did not finish"
    counts = re.findall(r"Number of violations = (\d+)", log)
    if not counts:
        return None, "no violation count in the detailed routing log"
    logged = int(counts[-1])
    text = read_text(reports / "5_route_drc.rpt")
    if text is None:
        if logged == 0:
            return 0, None
        return logged, "no router DRC report"
    listed = len(re.findall(r"^\s*violation type", text, re.MULTILINE))
    if listed != logged:
        return max(listed, logged), "router DRC report and log disagree"
    return listed, None


def unit_row(root, unit, sdc_key):
    design = f"sby_{unit}"
    work = root / unit
    reports = work / "reports" / PLATFORM / design / "base"
    logs = work / "logs" / PLATFORM / design / "base"
    row = {key: "-" for key, _ in COLUMNS}
    row["unit"] = unit
    row["sdc_key"] = sdc_key
    problems = []

    # LAYOUT STATUS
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
    else:
        problems.append("no core side")
    commit = read_text(work / "rtl_commit.txt")
    if commit:
        row["rtl"] = commit
    else:
        problems.append("no RTL commit")

    # SIGN-OFF AGAINST THIS SDC
    signoff = work / f"signoff-{sdc_key}.txt"
    if not signoff.exists():
        problems.append(f"not signed off against SDC {sdc_key}")
    else:
        figures = read_figures(signoff, SIGNOFF_KEYS, problems)
        row.update({key: value for key, value in figures.items() if key in row})
        latency = read_latency(signoff, problems)
        for corner in CORNERS:
            extent = unit_latency(latency, corner)
            if extent:
                row[f"latency_{corner}"] = f"{extent[0]:.2f}-{extent[1]:.2f}"
        if figures.get("routed", "yes") != "yes":
            problems.append("nets without wires")
        for supply in ("supply_VDD", "supply_VSS"):
            if figures.get(supply, "joined") != "joined":
                problems.append(f"{supply.removeprefix('supply_')} grid is not joined")
        routable = count(figures, "routable_nets", problems)
        unrouted = count(figures, "unrouted_nets", problems)
        if unrouted:
            problems.append(f"{unrouted} unrouted nets")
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

        # OPEN NETS
        # Every routable net must be in the extracted parasitics with its pins joined.
        opens = read_figures(work / "opens.txt", OPENS_KEYS, problems)
        extracted = count(opens, "extracted_nets", problems)
        open_nets = count(opens, "open_nets", problems)
        if open_nets is not None:
            row["open_nets"] = str(open_nets)
            if open_nets:
                problems.append(f"{open_nets} open nets in the extracted parasitics")
        if None not in (extracted, routable) and extracted < routable:
            problems.append(f"{routable - extracted} routable nets missing from the parasitics")

    # ROUTER DRC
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
    parser.add_argument("--sdc", required=True, type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    try:
        sdc_key = sdc_hash(args.sdc)
    except OSError as error:
        print(f"pnr: FAIL, no SDC: {error}")
        return 1

    rows = []
    failures = []
    for unit in args.units:
        row, problems = unit_row(args.root, unit, sdc_key)
        if row["verdict"] == "-":
            row["verdict"] = "FAIL" if problems else "pass"
        rows.append(row)
        failures.extend(f"{unit}: {problem}" for problem in problems)

    widths = [max(len(title), *(len(str(row[key])) for row in rows)) for key, title in COLUMNS]
    print("  ".join(title.ljust(width) for (_, title), width in zip(COLUMNS, widths)))
    for row in rows:
        print("  ".join(str(row[key]).ljust(width) for (key, _), width in zip(COLUMNS, widths)))
    print("Slacks in ns at 12.5 ns, slow and fast corners, from the routed layout with")
    print(f"extracted RC and propagated clocks, against SDC {sdc_key} ({args.sdc.resolve()}).")
    print("Latency is the clock insertion delay in ns from the unit's clock port to its")
    print("flops and SRAM macros, least and most, or to its clock gates where it has no flop.")
    for failure in failures:
        print(f"pnr: FAIL, {failure}")
    if failures:
        return 1
    print(f"pnr: PASS, all {len(rows)} units routed with no open net, no DRC violation and no negative slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
