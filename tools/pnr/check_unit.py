#!/usr/bin/env python3
"""Check one routed block from the flow's reports and print its row: check_unit.py NAME WORK SYNTH."""

import json
import os
import re
import sys

CORNERS = ("WC", "BC")


def read(path, problems):
    if not os.path.isfile(path):
        problems.append(f"missing {os.path.basename(path)}")
        return None
    with open(path, errors="replace") as handle:
        return handle.read()


def main():
    name, work, synth = sys.argv[1:4]
    reports = os.path.join(work, "reports", "asap7", name, "base")
    logs = os.path.join(work, "logs", "asap7", name, "base")
    results = os.path.join(work, "results", "asap7", name, "base")
    problems = []
    row = {"name": name}

    text = read(os.path.join(os.path.dirname(synth), "synth.log"), problems)
    if text is not None:
        match = re.search(r"\[FLOW-040\] (\d+) cells", text)
        if match:
            row["synth_cells"] = int(match.group(1))
        else:
            problems.append("synthesis log has no cell count")

    # figures written by the final report hook
    text = read(os.path.join(reports, "6_corners.rpt"), problems)
    figures = {}
    if text is not None:
        for line in text.splitlines():
            words = line.split()
            try:
                if words[0] in ("cells", "unrouted") and len(words) == 2:
                    figures[words[0]] = int(words[1])
                elif words[0] == "area" and len(words) == 2:
                    figures["area"] = float(words[1])
                elif words[0] in ("setup", "hold") and len(words) == 3:
                    figures[f"{words[0]}_{words[1]}"] = float(words[2])
                else:
                    problems.append(f"unparsed line in 6_corners.rpt: {line!r}")
            except (ValueError, IndexError):
                problems.append(f"unparsed line in 6_corners.rpt: {line!r}")
        needed = ["cells", "area", "unrouted"] + [f"{kind}_{corner}" for kind in ("setup", "hold")
                                                  for corner in CORNERS]
        for key in needed:
            if key not in figures:
                problems.append(f"6_corners.rpt has no {key.replace('_', ' ')}")
    row.update(figures)

    # router violations, from the report and the router's own count
    text = read(os.path.join(reports, "5_route_drc.rpt"), problems)
    if text is not None:
        row["drc"] = len(re.findall(r"^\s*violation type", text, re.MULTILINE))
    text = read(os.path.join(logs, "5_2_route.log"), problems)
    if text is not None:
        if "Complete detail routing" not in text:
            problems.append("detailed routing did not complete")
        counts = re.findall(r"Number of violations = (\d+)", text)
        if not counts:
            problems.append("route log has no violation count")
        else:
            row["drc_log"] = int(counts[-1])
    if not os.path.isfile(os.path.join(results, "6_final.v")):
        problems.append("no routed netlist")

    if row.get("unrouted", 0) > 0:
        problems.append(f"{row['unrouted']} unrouted nets")
    if row.get("drc", 0) > 0 or row.get("drc_log", 0) > 0:
        problems.append(f"{max(row.get('drc', 0), row.get('drc_log', 0))} router DRC violations")
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            slack = row.get(f"{kind}_{corner}")
            if slack is not None and slack < 0:
                problems.append(f"negative {kind} slack at {corner}")

    row["problems"] = problems
    with open(os.path.join(os.path.dirname(synth), "check.json"), "w") as handle:
        json.dump(row, handle, indent=1)
    for problem in problems:
        print(f"{name}: {problem}")
    print(f"{name}: layout {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
