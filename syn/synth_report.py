import argparse
import json
import re
import sys
from collections import Counter

TOP = "sby_top"
TMR_REG = "sby_tmr_reg"
TMR_COPY = "sby_tmr_copy"
COPIES = 3


def read_liberty(paths):
    cells = {}
    for path in paths:
        name = None
        with open(path) as liberty:
            for line in liberty:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    name = match.group(1)
                    cells[name] = {"area": 0.0, "flop": False}
                elif name and re.match(r"\s*area\s*:", line) and cells[name]["area"] == 0.0:
                    cells[name]["area"] = float(re.search(r":\s*([\d.eE+-]+)", line).group(1))
                elif name and re.match(r"\s*ff\s*\(", line):
                    cells[name]["flop"] = True
    return cells


def instance_counts(modules, top, leaf):
    # Multiplicity of every module and leaf cell type below the top.
    counts = Counter()

    def walk(module, times):
        for cell in modules[module]["cells"].values():
            kind = cell["type"]
            counts[kind] += times
            if not leaf(kind):
                if kind not in modules:
                    sys.exit(f"synth_report: cell type {kind} is neither a module nor a library cell")
                walk(kind, times)

    counts[top] = 1
    walk(top, 1)
    return counts


def protected_width(rtl):
    modules = rtl["modules"]
    counts = instance_counts(modules, TOP, lambda kind: kind.startswith("$") or kind not in modules or
                             modules[kind].get("attributes", {}).get("blackbox"))
    width = 0
    for name, module in modules.items():
        if name.split("$")[0] == TMR_REG and counts[name]:
            width += counts[name] * len(module["ports"]["i_wd"]["bits"])
    return width


def unit_name(module):
    return module.split("$")[0].removeprefix("sby_")


def subtree(modules, library, module, totals):
    # Cells, flops and area of one instance, down to the leaf cells.
    for cell in modules[module]["cells"].values():
        kind = cell["type"]
        if kind in library:
            macro = kind.startswith("RM_IHPSG13")
            totals["cells"] += 1
            totals["flops"] += library[kind]["flop"]
            totals["macros"] += macro
            totals["macro_area"] += library[kind]["area"] if macro else 0.0
            totals["area"] += library[kind]["area"]
        else:
            subtree(modules, library, kind, totals)


def unit_table(modules, library, rtl):
    # Every instance in the RTL top must still be a module in the netlist,
    # or its cells would be counted as top glue.
    rtl_units = {name: unit_name(cell["type"]) for name, cell in rtl["modules"][TOP]["cells"].items()
                 if not cell["type"].startswith("$")}
    rows = {}
    glue = Counter()
    found = set()
    for name, cell in modules[TOP]["cells"].items():
        kind = cell["type"]
        if kind in library:
            glue["cells"] += 1
            glue["flops"] += library[kind]["flop"]
            glue["area"] += library[kind]["area"]
            continue
        unit = unit_name(kind)
        found.add(name)
        row = rows.setdefault(unit, Counter())
        row["instances"] += 1
        subtree(modules, library, kind, row)
    missing = sorted(set(rtl_units) - found)
    if missing:
        sys.exit(f"synth_report: FAIL, {len(missing)} unit instances were flattened into the top "
                 f"({', '.join(missing[:4])}), so cells per unit cannot be given")
    glue["instances"] = 1
    rows["top glue"] = glue
    return rows


def print_unit_table(rows):
    total = sum(row["cells"] for row in rows.values())
    print()
    print(f"{'unit':20s} {'inst':>4s} {'cells':>8s} {'share':>6s} {'flops':>7s} "
          f"{'std area um^2':>14s} {'with SRAM um^2':>15s}")
    for unit, row in sorted(rows.items(), key=lambda item: -item[1]["cells"]):
        std_area = row["area"] - row["macro_area"]
        with_sram = f"{row['area']:15.0f}" if row["macros"] else f"{'':15s}"
        print(f"{unit:20s} {row['instances']:4d} {row['cells']:8d} {100.0 * row['cells'] / total:5.1f}% "
              f"{row['flops']:7d} {std_area:14.0f} {with_sram}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--liberty", nargs="+", required=True)
    args = parser.parse_args()

    library = read_liberty(args.liberty)
    with open(args.netlist) as netlist_file:
        modules = json.load(netlist_file)["modules"]
    with open(args.rtl) as rtl_file:
        rtl = json.load(rtl_file)

    # NETLIST TOTALS
    counts = instance_counts(modules, TOP, lambda kind: kind in library)
    cells = sum(count for kind, count in counts.items() if kind in library)
    area = sum(count * library[kind]["area"] for kind, count in counts.items() if kind in library)
    flops = sum(count for kind, count in counts.items() if kind in library and library[kind]["flop"])
    macros = sum(count for kind, count in counts.items() if kind.startswith("RM_IHPSG13"))
    macro_area = sum(count * library[kind]["area"] for kind, count in counts.items()
                     if kind.startswith("RM_IHPSG13"))

    # TRIPLICATED FLOPS
    copy_flops = 0
    for name, module in modules.items():
        if name.split("$")[0] != TMR_COPY or not counts[name]:
            continue
        local = sum(1 for cell in module["cells"].values()
                    if cell["type"] in library and library[cell["type"]]["flop"])
        copy_flops += counts[name] * local
    width = protected_width(rtl)

    print(f"cells              {cells}")
    print(f"  SRAM macros      {macros}")
    print(f"area (um^2)        {area:.0f}")
    print(f"  standard cells   {area - macro_area:.0f}")
    print(f"  SRAM macros      {macro_area:.0f}")
    print(f"flops              {flops}")
    print(f"protected bits     {width}")
    print(f"flops in {TMR_COPY} {copy_flops}")

    if width == 0:
        sys.exit(f"synth_report: FAIL, no {TMR_REG} instance found in the RTL")
    if copy_flops != COPIES * width:
        sys.exit(f"synth_report: FAIL, {copy_flops} flops in {TMR_COPY} instances, "
                 f"expected {COPIES} x {width} = {COPIES * width}")
    print(f"triplication       PASS, {COPIES} flops for each of {width} protected bits")

    # CELLS PER UNIT
    print_unit_table(unit_table(modules, library, rtl))


if __name__ == "__main__":
    main()
