#!/usr/bin/env python3
"""Check a routed design from the flow's reports: check_layout.py NAME WORK SYNTH_LOG SDC."""

import json
import os
import re
import sys

CORNERS = ("WC", "BC")
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_case_analysis", "set_clock_groups")


def read(path, problems):
    if not os.path.isfile(path):
        problems.append(f"missing {os.path.basename(path)}")
        return None
    with open(path, errors="replace") as handle:
        return handle.read()


def top_ports(netlist, top):
    """Names of the bits of the top module's ports, with the clock and reset."""
    match = re.search(r"^module\s+" + re.escape(top) + r"\s*\((.*?)\);(.*?)^endmodule", netlist,
                      re.S | re.M)
    if not match:
        return None
    ports = {}
    for kind, width, names in re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\])?\s*([^;]+);",
                                         match.group(2), re.M):
        for name in names.split(","):
            name = name.strip()
            if width:
                high, low = (int(x) for x in width[1:-1].split(":"))
                for index in range(min(high, low), max(high, low) + 1):
                    ports[f"{name}[{index}]"] = kind
            else:
                ports[name] = kind
    return ports


def commands(sdc):
    """Lines of an SDC file with their continuations joined."""
    return sdc.replace("\\\n", " ").splitlines()


def port_delays(sdc, problems):
    """Ports that have a maximum and a minimum delay, by the SDC that the final timing wrote."""
    found = {"max": set(), "min": set()}
    for line in commands(sdc):
        words = line.split()
        if not words or words[0] not in ("set_input_delay", "set_output_delay"):
            continue
        names = re.findall(r"\[get_ports \{([^}]*)\}\]", line)
        if not names:
            problems.append(f"unparsed port delay: {line!r}")
            continue
        kinds = [kind for kind in ("max", "min") if f"-{kind}" in words] or ["max", "min"]
        for group in names:
            for name in group.split():
                name = name.replace("\\", "")
                for kind in kinds:
                    found[kind].add(name)
    return found


def exceptions_with_reasons(sdc_text, problems):
    """Count the exceptions of the source SDC, each of which must follow a comment."""
    count = 0
    comment = False
    for line in sdc_text.splitlines():
        text = line.strip()
        if not text:
            comment = False
            continue
        if text.startswith("#"):
            comment = True
            continue
        if text.split()[0] in EXCEPTIONS:
            count += 1
            if not comment:
                problems.append(f"exception without a reason: {text!r}")
    return count


def main():
    name, work, synth_log, source_sdc = sys.argv[1:5]
    reports = os.path.join(work, "reports", "asap7", name, "base")
    logs = os.path.join(work, "logs", "asap7", name, "base")
    results = os.path.join(work, "results", "asap7", name, "base")
    problems = []
    row = {"name": name}

    text = read(synth_log, problems)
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

    # every port but the clock has a maximum and a minimum delay
    netlist = read(os.path.join(results, "6_final.v"), problems)
    sdc = read(os.path.join(reports, "6_constraints.sdc"), problems)
    if netlist is not None and sdc is not None:
        ports = top_ports(netlist, "mnt_top")
        if not ports:
            problems.append("no port list in the routed netlist")
        else:
            found = port_delays(sdc, problems)
            for kind in ("max", "min"):
                missing = sorted(port for port in ports if port != "clk_i" and port not in found[kind])
                row[f"ports_without_{kind}"] = len(missing)
                if missing:
                    problems.append(f"{len(missing)} ports without a {kind} delay, such as {missing[0]}")
            row["ports"] = len(ports)

    # exceptions with their reasons, and none but those of the source
    text = read(source_sdc, problems)
    if text is not None and sdc is not None:
        given = exceptions_with_reasons(text, problems)
        written = sum(1 for line in commands(sdc) if line.split()[:1] and line.split()[0] in EXCEPTIONS)
        row["exceptions"] = written
        if written != given:
            problems.append(f"{written} exceptions in the final timing, {given} in {os.path.basename(source_sdc)}")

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
    with open(os.path.join(os.path.dirname(os.path.abspath(synth_log)), "check.json"), "w") as handle:
        json.dump(row, handle, indent=1)
    for key in ("synth_cells", "cells", "area", "setup_WC", "hold_WC", "setup_BC", "hold_BC", "drc",
                "unrouted", "ports", "exceptions"):
        if key in row:
            print(f"{name}: {key} {row[key]}")
    for problem in problems:
        print(f"{name}: {problem}")
    print(f"{name}: layout {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
