#!/usr/bin/env python3
"""Check that every input register copy of the FFE reaches its own lane group only."""

import argparse
import collections
import re
import sys

OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN"}
INSTANCE = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\($")
PIN = re.compile(r"\.(\w+)\(([^)]*)\)")
LANE = re.compile(r"g_lane\[(\d+)\]")
COPY = re.compile(r"u_input\.g_group\[(\d+)\]\.(\w+)\[")


def read_netlist(path):
    kinds = {}
    driven = {}
    readers = collections.defaultdict(list)
    cell = None
    with open(path) as netlist:
        for line in netlist:
            if cell is None:
                match = INSTANCE.match(line)
                if match and match.group(1) not in ("module", "input", "output", "wire"):
                    cell = match.group(2).lstrip("\\")
                    kinds[cell] = match.group(1)
                    driven[cell] = []
                continue
            for pin, net in PIN.findall(line):
                if pin in OUTPUT_PINS:
                    driven[cell].append(net.strip())
                else:
                    readers[net.strip()].append(cell)
            if line.rstrip().endswith(");"):
                cell = None
    return kinds, driven, readers


def is_register(kind):
    return kind.startswith("DFF")


def lanes_reached(start, kinds, driven, readers):
    lanes = set()
    seen = set()
    nets = list(driven[start])
    while nets:
        net = nets.pop()
        if net in seen:
            continue
        seen.add(net)
        for reader in readers.get(net, []):
            if is_register(kinds[reader]):
                match = LANE.search(reader)
                lanes.add(int(match.group(1)) if match else None)
            else:
                nets.extend(driven[reader])
    return lanes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--lanes", type=int, required=True, help="lanes of a group")
    parser.add_argument("--groups", type=int, required=True)
    args = parser.parse_args()

    kinds, driven, readers = read_netlist(args.netlist)
    copies = collections.Counter()
    strays = 0
    checked = 0
    for cell, kind in kinds.items():
        match = COPY.match(cell)
        if not match or not is_register(kind):
            continue
        group = int(match.group(1))
        copies[(group, match.group(2))] += 1
        checked += 1
        lanes = lanes_reached(cell, kinds, driven, readers)
        if not lanes or any(lane is None or lane // args.lanes != group for lane in lanes):
            strays += 1
            if strays <= 10:
                print(f"{cell} reaches lanes {sorted(lanes, key=str)}")

    names = sorted({name for _, name in copies})
    for name in names:
        counts = [copies[(group, name)] for group in range(args.groups)]
        print(f"{name}: {counts} register bits in groups 0 to {args.groups - 1}")
    print(f"{checked} register bits checked, {strays} reach no lane or a lane of another group")
    uneven = [name for name in names if len({copies[(g, name)] for g in range(args.groups)}) > 1]
    if checked == 0 or strays or uneven or copies[(0, names[0])] == 0:
        print("FAIL")
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
