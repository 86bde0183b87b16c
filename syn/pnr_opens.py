#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path


class Groups:
    def __init__(self):
        self.parent = {}

    def find(self, node):
        self.parent.setdefault(node, node)
        root = node
        while self.parent[root] != root:
            root = self.parent[root]
        while self.parent[node] != root:
            self.parent[node], node = root, self.parent[node]
        return root

    def join(self, first, second):
        self.parent[self.find(first)] = self.find(second)


def net_is_open(pins, resistors):
    if len(pins) < 2:
        return False
    groups = Groups()
    for first, second in resistors:
        groups.join(first, second)
    return len({groups.find(pin) for pin in pins}) > 1


def check(spef):
    """Count the nets whose extracted resistor network leaves a pin apart from the rest."""
    names = {}
    checked = 0
    opens = []
    net = None
    section = None
    pins = []
    resistors = []
    with spef.open() as lines:
        for line in lines:
            fields = line.split()
            if not fields:
                continue
            keyword = fields[0]
            if keyword == "*NAME_MAP":
                section = "names"
                continue
            if section == "names" and keyword.startswith("*") and len(fields) == 2:
                names[keyword] = fields[1]
                continue
            if keyword == "*D_NET":
                net = fields[1]
                section = None
                pins = []
                resistors = []
            elif keyword in ("*CONN", "*CAP", "*RES"):
                section = keyword
            elif keyword == "*END":
                if net is not None and len(pins) >= 2:
                    checked += 1
                    if net_is_open(pins, resistors):
                        opens.append(names.get(net, net))
                net = None
                section = None
            elif net is not None and section == "*CONN" and keyword in ("*I", "*P"):
                pins.append(fields[1])
            elif net is not None and section == "*RES" and len(fields) >= 4:
                resistors.append((fields[1], fields[2]))
    return checked, opens


def main():
    parser = argparse.ArgumentParser(description="Find open nets in an extracted SPEF file.")
    parser.add_argument("spef", type=Path)
    args = parser.parse_args()
    try:
        checked, opens = check(args.spef)
    except OSError as error:
        print(f"no SPEF: {error}", file=sys.stderr)
        return 1
    print(f"extracted_nets {checked}")
    print(f"open_nets {len(opens)}")
    for name in opens[:20]:
        print(f"open {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
