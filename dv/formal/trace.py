#!/usr/bin/env python3
"""Print a counterexample trace of a proof as one row per clock cycle."""

import argparse
import fnmatch
import sys


def read_vcd(path):
    names = {}
    widths = {}
    scope = []
    changes = []
    time = 0
    with open(path) as vcd:
        tokens = iter(vcd.read().split())
    for token in tokens:
        if token == "$scope":
            next(tokens)
            scope.append(next(tokens))
            next(tokens)
        elif token == "$upscope":
            scope.pop()
            next(tokens)
        elif token == "$var":
            next(tokens)
            width = int(next(tokens))
            code = next(tokens)
            name = next(tokens)
            rest = next(tokens)
            while rest != "$end":
                rest = next(tokens)
            full = ".".join(scope[1:] + [name]) if scope else name
            names.setdefault(code, []).append(full)
            widths[code] = width
        elif token.startswith("#"):
            time = int(token[1:])
        elif token.startswith("b"):
            changes.append((time, next(tokens), token[1:]))
        elif token[0] in "01xz" and len(token) > 1:
            changes.append((time, token[1:], token[0]))
    return names, widths, changes


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("vcd")
    parser.add_argument("patterns", nargs="*", default=["*"],
                        help="signal name patterns, top-level names by default")
    parser.add_argument("--all", action="store_true", help="include signals inside the design")
    args = parser.parse_args()

    names, widths, changes = read_vcd(args.vcd)
    chosen = {}
    for code, full_names in names.items():
        for full in full_names:
            if not args.all and "." in full:
                continue
            if any(fnmatch.fnmatch(full, pattern) for pattern in args.patterns):
                chosen[full] = code
    if not chosen:
        sys.exit("no signal matches")

    # one row per solver step, the clock edge falls between two steps
    step_codes = {code for code, full_names in names.items() if "smt_step" in full_names}
    values = {code: "x" for code in widths}
    rows = []
    by_time = {}
    for time, code, value in changes:
        by_time.setdefault(time, []).append((code, value))
    for time in sorted(by_time):
        for code, value in by_time[time]:
            values[code] = value
        if any(code in step_codes for code, _ in by_time[time]):
            rows.append(dict(values))

    order = sorted(chosen)
    print("step " + " ".join(order))
    for step, row in enumerate(rows):
        cells = []
        for full in order:
            code = chosen[full]
            value = row[code]
            if widths[code] > 1 and set(value) <= {"0", "1"}:
                value = hex(int(value, 2))
            cells.append(value)
        print(f"{step:4d} " + " ".join(cells))


if __name__ == "__main__":
    main()
