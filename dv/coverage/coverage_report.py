#!/usr/bin/env python3
# Reads merged Verilator coverage and checks it against the target and dv/coverage/exclusions.txt.
import collections
import os
import re
import sys

TARGET = 90.0
COVER_FILE = "dv/tb/sby_tb_cover.sv"

merged, exclude_path, out_dir, missing_data = sys.argv[1:]
missing_data = int(missing_data)
bad_exclusions = 0

# EXCLUSIONS
# An RTL line range is "file first-last reason", a cover point is "cover name reason".
line_rules = []
point_rules = {}
with open(exclude_path) as handle:
    for number, text in enumerate(handle, 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) == 3 and fields[0] == "cover":
            point_rules[fields[1]] = fields[2]
            continue
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", fields[1]) if len(fields) == 3 else None
        if not match:
            print(f"coverage: {exclude_path}:{number}: expected 'file first-last reason' or 'cover name reason'")
            bad_exclusions += 1
            continue
        first, last = int(match.group(1)), int(match.group(2) or match.group(1))
        if not os.path.isfile(fields[0]) or last < first or last > sum(1 for _ in open(fields[0])):
            print(f"coverage: {exclude_path}:{number}: no lines {first}-{last} in {fields[0]}")
            bad_exclusions += 1
            continue
        line_rules.append([fields[0], first, last, fields[2], 0, 0])

# POINTS
# Verilator numbers RTL points per build, so an RTL point is named by file, line, kind, text
# and its rank among equal points of one instance, and the instances and builds are OR-ed.
record = re.compile(r"C '(.*)' (\d+)")
raw = collections.defaultdict(list)
cover_points = collections.defaultdict(int)
with open(merged, encoding="latin-1") as handle:
    for text in handle:
        found = record.match(text)
        if not found:
            continue
        keys = dict(item.split("\x02", 1) for item in found.group(1).split("\x01") if item)
        name, kind, count = keys.get("f", ""), keys.get("t", ""), int(found.group(2))
        if kind in ("covergroup", "user"):
            if name == COVER_FILE:
                label = keys.get("h", "")
                cover_points[label if kind == "covergroup" else label.rsplit(".", 1)[-1]] += count
            continue
        if kind not in ("line", "branch") or not re.fullmatch(r"rtl/[^/]+\.sv", name):
            continue
        point = (name, int(keys.get("l", 0)), kind, keys.get("o", ""), keys.get("S", ""))
        raw[(keys.get("h", ""), point)].append((int(keys.get("n", 0)), count))

hits = collections.defaultdict(int)
for (_, point), entries in raw.items():
    for rank, (_, count) in enumerate(sorted(entries)):
        hits[point + (rank,)] += count

# LINE AND BRANCH COUNTS
stats = collections.defaultdict(collections.Counter)
uncovered = collections.defaultdict(list)
for point, count in hits.items():
    name, line, kind = point[:3]
    rule = next((r for r in line_rules if r[0] == name and r[1] <= line <= r[2]), None)
    if rule:
        rule[4] += 1
        rule[5] += count > 0
        continue
    stats[name][kind + "_total"] += 1
    stats[name][kind + "_hit"] += count > 0
    if count == 0:
        uncovered[name].append(point)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


total = collections.Counter()
for counts in stats.values():
    total.update(counts)

with open(os.path.join(out_dir, "report.txt"), "w") as out:
    out.write("Line and branch coverage of rtl/*.sv (Verilator --coverage-line). 'line' counts every\n")
    out.write("statement block, case item and elsif arm, 'branch' each arm of if/else and ?:.\n")
    out.write(f"Target: {TARGET:.0f} % of line plus branch points.\n\n")
    out.write(f"{'file':34} {'line':>11} {'branch':>11} {'line+branch':>17}\n")
    for name, counts in sorted(stats.items()) + [("overall", total)]:
        hit = counts["line_hit"] + counts["branch_hit"]
        points = counts["line_total"] + counts["branch_total"]
        out.write(f"{name:34} {counts['line_hit']:>5}/{counts['line_total']:<5} "
                  f"{counts['branch_hit']:>5}/{counts['branch_total']:<5} "
                  f"{hit:>5}/{points:<5} {percent(hit, points):5.1f} %\n")
    out.write("\nRTL exclusions (points removed, of which hit):\n")
    for name, first, last, reason, removed, hit in line_rules:
        out.write(f"  {name}:{first}-{last} {removed} ({hit}) {reason}\n")
        if hit:
            print(f"coverage: warning, excluded lines {name}:{first}-{last} were reached")

    # COVER POINTS
    out.write(f"\nCover points of {COVER_FILE} (bins and cover properties, hits over every test):\n")
    for label in sorted(cover_points):
        state = "excluded" if cover_points[label] == 0 and label in point_rules else ""
        out.write(f"  {cover_points[label]:>10} {label} {state}\n")

sources = {}
with open(os.path.join(out_dir, "uncovered.txt"), "w") as out:
    for name in sorted(uncovered):
        if name not in sources:
            with open(name, errors="replace") as handle:
                sources[name] = handle.read().splitlines()
        out.write(f"# {name}: {len(uncovered[name])} uncovered\n")
        for _, line, kind, arm, _, _ in sorted(uncovered[name], key=lambda p: (p[1], p[2], p[3])):
            text = sources[name][line - 1].strip() if 0 < line <= len(sources[name]) else ""
            out.write(f"{name}:{line} [{kind} {arm}] {text}\n")

# VERDICT
unhit = sorted(label for label, count in cover_points.items() if count == 0)
waived = [label for label in unhit if label in point_rules]
missing = [label for label in unhit if label not in point_rules]
for label in sorted(point_rules):
    if label not in cover_points:
        print(f"coverage: exclusion of cover point {label}, which does not exist")
        bad_exclusions += 1
    elif cover_points[label] > 0:
        print(f"coverage: warning, excluded cover point {label} was hit {cover_points[label]} times")
for label in waived:
    print(f"UNHIT {label} (excluded: {point_rules[label]})")
for label in missing:
    print(f"UNHIT {label}")

hit = total["line_hit"] + total["branch_hit"]
points = total["line_total"] + total["branch_total"]
if points == 0 or not cover_points:
    print("coverage: no RTL points or no cover points found")
    sys.exit(1)
figure = percent(hit, points)
print(f"line {total['line_hit']}/{total['line_total']}, branch {total['branch_hit']}/{total['branch_total']}")
print(f"coverage: {figure:.1f} % of line and branch points (target {TARGET:.0f} %)")
print(f"cover points: {len(cover_points) - len(unhit)} of {len(cover_points)} hit, "
      f"{len(waived)} unhit and excluded, {len(missing)} unhit and not excluded")
print(f"report in {out_dir}/report.txt, uncovered RTL points in {out_dir}/uncovered.txt")

# RULES
rules = [
    (missing_data == 0, f"every passing test wrote coverage data ({missing_data} did not)"),
    (figure >= TARGET, f"line and branch coverage {figure:.1f} %, at least {TARGET:.0f} %"),
    (bad_exclusions == 0, f"every exclusion names existing lines or cover points and a reason "
                          f"({bad_exclusions} do not)"),
    (not missing, f"every cover point hit or excluded with a reason ({len(missing)} are not)"),
]
for passed, text in rules:
    print(f"{'PASS' if passed else 'FAIL'} coverage rule: {text}")
failures = sum(not passed for passed, _ in rules)
print(f"{len(rules) - failures} passed, {failures} failed")
sys.exit(1 if failures else 0)
