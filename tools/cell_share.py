#!/usr/bin/env python3
"""Cells by module from the synthesis cell report, and the share taken by check logic."""

import re
import sys
from collections import defaultdict

HEADER = re.compile(r"^=== (\S+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+[\d.]+\s+cells$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")


def parse(path):
    own = {}
    children = defaultdict(list)
    current = None
    in_sub = False
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = HEADER.match(line)
            if match:
                current = match.group(1)
                in_sub = False
                continue
            if current is None or current == "design hierarchy":
                continue
            match = CELLS.match(line)
            if match and current not in own:
                own[current] = int(match.group(1))
                continue
            if "- submodules" in line:
                in_sub = True
                continue
            match = SUBMODULE.match(line)
            if in_sub and match:
                children[current].append((int(match.group(1)), match.group(2)))
            elif in_sub and line.strip() == "":
                in_sub = False
    return own, children


FRACTION = re.compile(r"^(\d+)/\(N\s*([+-])\s*(\d+)\)$|^(\d+)/(\d+)$")


def parse_fraction(text, size):
    match = FRACTION.match(text)
    if not match:
        sys.exit(f"check list: cannot read the fraction {text!r}")
    if match.group(1):
        offset = int(match.group(3)) if match.group(2) == "+" else -int(match.group(3))
        return int(match.group(1)) / (size + offset)
    return int(match.group(4)) / int(match.group(5))


def base(name):
    return re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", name)


def main():
    report, check_list, top, size = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4])
    own, children = parse(report)
    if top not in own:
        sys.exit(f"cell report has no module {top}")
    with open(check_list) as handle:
        checks = {}
        for line in handle:
            line = line.split("#")[0].strip()
            if line:
                name, _, fraction = line.partition(" ")
                checks[name] = parse_fraction(fraction.strip(), size) if fraction else 1.0

    totals = {}

    def total(name):
        if name not in totals:
            if name not in own:
                sys.exit(f"cell report has no module {name}")
            totals[name] = own[name] + sum(count * total(child) for count, child in children[name])
        return totals[name]

    by_base = defaultdict(int)
    counted = defaultdict(int)

    def walk(name, times, inside_check):
        key = base(name)
        is_check = key in checks and not inside_check
        if is_check:
            by_base[key] += times * total(name)
            counted[key] += times
        for count, child in children[name]:
            walk(child, times * count, inside_check or is_check)

    walk(top, 1, False)
    design = total(top)
    check_cells = 0.0
    print(f"{'module':28s} {'instances':>9s} {'cells':>9s} {'counted':>9s}")
    for key in sorted(by_base):
        share = by_base[key] * checks[key]
        check_cells += share
        print(f"{key:28s} {counted[key]:9d} {by_base[key]:9d} {share:9.0f}")
    print(f"design cells {design}")
    print(f"check cells {check_cells:.0f}")
    print(f"check share {100.0 * check_cells / design:.2f} %")


if __name__ == "__main__":
    main()
