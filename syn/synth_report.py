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


if __name__ == "__main__":
    main()
