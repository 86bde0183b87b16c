#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SKIPPED_PORTS = {"i_clk", "i_rst_n"}
SKIPPED_NETS = {"i_clk", "i_rst_n", "gclk"}


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def base_name(expression):
    match = re.match(r"\s*([A-Za-z_]\w*)", expression)
    return match.group(1) if match else None


def read_top(path):
    """Returns the instances as (module, instance, port, net) rows and the glue assigns."""
    text = strip_comments(path.read_text())
    rows = []
    instance_re = re.compile(r"\b(sby_\w+)\s*(?:#\s*\((?:[^()]|\([^()]*\))*\))?\s*(u_\w+)\s*\(", re.S)
    for match in instance_re.finditer(text):
        module, instance = match.group(1), match.group(2)
        depth, position = 1, match.end()
        while depth:
            depth += {"(": 1, ")": -1}.get(text[position], 0)
            position += 1
        body = text[match.end():position - 1]
        for port, expression in re.findall(r"\.(\w+)\s*\(((?:[^()]|\([^()]*\))*)\)", body):
            net = base_name(expression)
            if net:
                rows.append((module, instance, port, net))
    glue = {}
    for target, expression in re.findall(r"\bassign\s+(\w+)(?:\[[^\]]*\])?\s*=\s*([^;]+);", text):
        logic = re.search(r"[|&^~!?+-]", expression) is not None
        for source in re.findall(r"[A-Za-z_]\w*", expression):
            glue.setdefault(target, []).append((source, logic))
    return rows, glue


def read_ports(build):
    """Returns {(module, port): (direction, class, need, budget)}."""
    ports = {}
    for path in sorted(build.glob("sby_*/ports.txt")):
        for line in path.read_text().splitlines():
            if not line or line.startswith("#"):
                continue
            fields = line.split()
            if len(fields) != 8:
                sys.exit(f"{path}: unparsed line: {line}")
            module, direction, port, klass, need, _through, _sources, budget = fields
            ports[(module, port)] = (direction, klass, need, budget)
    return ports


def read_sdc(path):
    values = {}
    for name in ("clk_period", "io_max_delay", "wire_margin", "glue_allowance"):
        match = re.search(rf"^set {name} ([0-9.]+)", path.read_text(), re.M)
        if not match:
            sys.exit(f"{path}: no value for {name}")
        values[name] = float(match.group(1))
    return values


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=ROOT / "build" / "unit_timing", type=Path)
    parser.add_argument("--top", default=ROOT / "rtl" / "sby_top.sv", type=Path)
    parser.add_argument("--sdc", default=ROOT / "syn" / "constraint.sdc", type=Path)
    args = parser.parse_args()
    sdc = read_sdc(args.sdc)
    period, margin, glue_allowance = sdc["clk_period"], sdc["wire_margin"], sdc["glue_allowance"]

    rows, glue = read_top(args.top)
    ports = read_ports(args.build)
    modules = {module for module, _instance, _port, _net in rows}
    missing = sorted(module for module in modules if not any(key[0] == module for key in ports))

    # DRIVERS AND RECEIVERS PER NET
    # A net built by an assign in sby_top inherits the drivers of its sources,
    # and the OR gates of that assign count as logic on the driving side.
    drivers, receivers = {}, {}
    failures = 0
    for module, instance, port, net in rows:
        if port in SKIPPED_PORTS or net in SKIPPED_NETS or module in missing:
            continue
        entry = ports.get((module, port))
        if entry is None:
            print(f"{module}.{port}: FAIL, no port class in {args.build}/{module}/ports.txt")
            failures += 1
            continue
        side = drivers if entry[0] == "output" else receivers
        side.setdefault(net, []).append((module, instance, port, False))
    for target, sources in glue.items():
        for source, logic in sources:
            for module, instance, port, through_glue in drivers.get(source, []):
                drivers.setdefault(target, []).append((module, instance, port, through_glue or logic))

    # CONNECTIONS
    print(f"Connections combinational on both sides, budgets in ns at {period} ns "
          f"less a {margin} ns wire margin")
    print(f"{'driver':<48} {'receiver':<40} {'out':>5} {'in':>5} {'sum':>6}  verdict")
    seen = set()
    for net in sorted(receivers):
        for d_module, d_instance, d_port, through_glue in drivers.get(net, []):
            d_dir, d_class, d_need, d_budget = ports[(d_module, d_port)]
            for r_module, r_instance, r_port, _glue in receivers[net]:
                r_dir, r_class, r_need, r_budget = ports[(r_module, r_port)]
                driver_logic = d_class == "logic" or through_glue
                if not (driver_logic and r_class == "logic"):
                    continue
                key = (d_module, d_port, r_module, r_port)
                if key in seen:
                    continue
                seen.add(key)
                try:
                    total = float(d_budget) + float(r_budget)
                except ValueError:
                    total = None
                limit = period - margin - (glue_allowance if through_glue else 0.0)
                if total is None:
                    verdict = "FAIL, no budget"
                    failures += 1
                elif total > limit + 1e-9:
                    verdict = f"FAIL, over {limit:.2f} ns"
                    failures += 1
                else:
                    verdict = "ok"
                glue_mark = " (OR in sby_top)" if through_glue else ""
                sum_text = f"{total:6.2f}" if total is not None else "     -"
                print(f"{d_module + '.' + d_port + glue_mark:<48} {r_module + '.' + r_port:<40} "
                      f"{d_budget:>5} {r_budget:>5} {sum_text}  {verdict}")
    # BUDGETS WITH NO SUCH CONNECTION
    used = {(key[0], key[1]) for key in seen} | {(key[2], key[3]) for key in seen}
    plain = f"{period - sdc['io_max_delay']:.2f}"
    for (module, port), (_direction, _class, _need, budget) in sorted(ports.items()):
        if budget != plain and (module, port) not in used:
            print(f"note: {module}.{port} has a {budget} ns budget but no connection "
                  f"through logic on both sides")
    for module in missing:
        print(f"{module}: FAIL, no port classes in {args.build}/{module}/ports.txt")
        failures += 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
