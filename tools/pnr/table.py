#!/usr/bin/env python3
"""Print the layout table of the blocks and fail on any missing or failed figure: table.py BUILD UNITS ONLY."""

import json
import os
import re
import sys


def main():
    build, units, only = sys.argv[1:4]
    rows = []
    failed = False
    with open(units) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0].startswith("#") or not re.search(only, words[0]):
                continue
            rows.append((words[0], words[1], " ".join(words[2:])))

    header = ("block", "top", "parameters", "synth cells", "cells", "area um2", "WC setup ps",
              "WC hold ps", "BC setup ps", "BC hold ps", "DRC", "unrouted", "equivalence", "minutes")
    lines = [header]
    for name, top, parameters in rows:
        folder = os.path.join(build, name)
        try:
            with open(os.path.join(folder, "check.json")) as handle:
                row = json.load(handle)
        except (OSError, ValueError):
            row = {"problems": ["no layout check"]}
        try:
            with open(os.path.join(folder, "eq", "exit.txt")) as handle:
                code = int(handle.read().strip())
            equivalence = "proved" if code == 0 else f"exit {code}"
        except (OSError, ValueError):
            code = None
            equivalence = "not run"
        seconds = 0
        try:
            with open(os.path.join(folder, "times.txt")) as handle:
                seconds = max(int(line.split()[1]) for line in handle if line.strip())
        except (OSError, ValueError):
            pass
        if row["problems"] or code != 0:
            failed = True

        def figure(key, form="{:.1f}"):
            return form.format(row[key]) if key in row else "-"

        lines.append((name, top, parameters, figure("synth_cells", "{}"), figure("cells", "{}"),
                      figure("area"), figure("setup_WC"), figure("hold_WC"), figure("setup_BC"),
                      figure("hold_BC"), figure("drc", "{}"), figure("unrouted", "{}"), equivalence,
                      f"{seconds / 60:.1f}"))
        for problem in row["problems"]:
            print(f"{name}: {problem}")

    widths = [max(len(line[column]) for line in lines) for column in range(len(header))]
    for line in lines:
        print(" | ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip())
    print(f"layout: {len(rows)} blocks, {'FAIL' if failed or not rows else 'PASS'}")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
