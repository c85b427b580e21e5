#!/usr/bin/env python3
"""Cells by module from the synthesis cell report, and the share taken by check logic."""

import ast
import re
import sys
from collections import defaultdict

HEADER = re.compile(r"^=== (\S+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+[\d.]+\s+cells$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")
MODULE_NAME = re.compile(r"^[A-Za-z_]\w*$")


def fail(message):
    sys.exit(f"cell share: {message}")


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


# a fraction is an expression of integers and N with + - * / and parentheses, such as 1/(N+1) or 2/N
FRACTION_NODES = (ast.Expression, ast.BinOp, ast.UnaryOp, ast.Add, ast.Sub, ast.Mult, ast.Div, ast.USub,
                  ast.Constant, ast.Name, ast.Load)


def parse_fraction(text, size, where):
    try:
        tree = ast.parse(text, mode="eval")
    except SyntaxError:
        fail(f"{where}: cannot read the fraction {text!r}")
    for node in ast.walk(tree):
        if not isinstance(node, FRACTION_NODES):
            fail(f"{where}: the fraction {text!r} holds more than integers, N and + - * / ( )")
        if isinstance(node, ast.Name) and node.id != "N":
            fail(f"{where}: the fraction {text!r} names {node.id}, only N is known")
        if isinstance(node, ast.Constant) and (not isinstance(node.value, int) or isinstance(node.value, bool)):
            fail(f"{where}: the fraction {text!r} holds {node.value!r}, only integers are taken")
    try:
        value = eval(compile(tree, where, "eval"), {"__builtins__": {}}, {"N": size})
    except ZeroDivisionError:
        fail(f"{where}: the fraction {text!r} divides by zero at N = {size}")
    if not 0 < value <= 1:
        fail(f"{where}: the fraction {text!r} is {value:g} at N = {size}, outside (0, 1]")
    return value


def read_checks(path, size):
    checks = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#")[0].strip()
            if not line:
                continue
            where = f"{path} line {number}"
            name, _, fraction = line.partition(" ")
            if not MODULE_NAME.match(name):
                fail(f"{where}: {name!r} is not a module name")
            if name in checks:
                fail(f"{where}: {name} is listed twice")
            fraction = fraction.strip()
            checks[name] = parse_fraction(fraction, size, where) if fraction else 1.0
    if not checks:
        fail(f"{path} lists no module")
    return checks


def base(name):
    return re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", name)


def main():
    if len(sys.argv) not in (5, 6):
        fail("usage: cell_share.py CELL_REPORT CHECK_LIST TOP N [CELLS]")
    report, check_list, top, size = sys.argv[1], sys.argv[2], sys.argv[3], int(sys.argv[4])
    expected = int(sys.argv[5]) if len(sys.argv) == 6 else None
    own, children = parse(report)
    checks = read_checks(check_list, size)
    if top not in own:
        fail(f"the cell report has no module {top}")

    # each cell goes to the nearest listed module above it, at that module's fraction
    cells = defaultdict(int)
    instances = defaultdict(int)
    inside = defaultdict(set)
    design = 0

    def walk(name, times, owner):
        nonlocal design
        design += times * own[name]
        key = base(name)
        if key in checks:
            if owner is not None:
                inside[key].add(owner)
            owner = key
            instances[key] += times
        if owner is not None:
            cells[owner] += times * own[name]
        for count, child in children[name]:
            if child not in own:
                fail(f"the cell report has no module {child}")
            walk(child, times * count, owner)

    walk(top, 1, None)

    # a module the parser skipped would leave the sum short of the synthesis total
    if expected is not None and design != expected:
        fail(f"the modules of the cell report add up to {design} cells, synthesis reports {expected}")

    # a listed module that synthesis did not keep under the top would otherwise count as zero
    missing = sorted(name for name in checks if instances[name] == 0)
    if missing:
        fail(f"listed check modules not found under {top}: {' '.join(missing)}")

    check_cells = 0.0
    print(f"{'module':28s} {'instances':>9s} {'cells':>9s} {'fraction':>9s} {'counted':>9s}")
    for key in sorted(checks):
        share = cells[key] * checks[key]
        check_cells += share
        print(f"{key:28s} {instances[key]:9d} {cells[key]:9d} {checks[key]:9.4f} {share:9.0f}")
    for key in sorted(inside):
        print(f"  {key} sits inside {', '.join(sorted(inside[key]))}, whose count leaves its cells out")
    print(f"design cells {design}")
    print(f"check cells {check_cells:.0f}")
    print(f"check share {100.0 * check_cells / design:.2f} %")


if __name__ == "__main__":
    main()
