#!/usr/bin/env python3
"""Check a routed design from the flow's reports: check_layout.py NAME WORK SYNTH_LOG SDC."""

import collections
import json
import os
import re
import subprocess
import sys

CORNERS = ("WC", "BC")
SUPPLIES = ("VDD", "VSS")
EXCEPTIONS = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
              "set_disable_timing", "set_case_analysis", "set_clock_groups")
SDC_READER = os.path.join(os.path.dirname(os.path.abspath(__file__)), os.pardir, "sdc_commands.tcl")

# the flow adds these to the commands of the source SDC
FLOW_COMMANDS = ("current_design", "set_propagated_clock")

VALUE_OPTIONS = ("-name", "-period", "-clock", "-reference_pin", "-from", "-to", "-through",
                 "-rise_from", "-fall_from", "-rise_to", "-fall_to", "-rise_through", "-fall_through",
                 "-comment")
THROUGH_OPTIONS = ("-through", "-rise_through", "-fall_through")
NUMBER = re.compile(r"[-+]?(\d+\.?\d*|\.\d+)([eE][-+]?\d+)?")

# the timer gives a slack of this size or more where no path is timed
UNCONSTRAINED_SLACK = 1e29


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


def port_names(line):
    """Port names of the get_ports lists of one SDC command."""
    names = []
    for group in re.findall(r"\[get_ports \{([^}]*)\}\]", line):
        names += [name.replace("\\", "") for name in group.split()]
    return names


def port_environment(sdc, problems):
    """Ports with a driver, a load and a transition limit, and the inputs cut by false paths."""
    found = {"drive": set(), "load": {}, "limit": set(), "false": set()}
    for line in commands(sdc):
        words = line.split()
        if not words:
            continue
        if words[0] == "set_false_path":
            start = re.search(r"-from\s+(\[get_ports \{[^}]*\}\])", line)
            if start:
                found["false"].update(port_names(start.group(1)))
            continue
        if words[0] not in ("set_driving_cell", "set_input_transition", "set_drive", "set_load",
                            "set_max_transition"):
            continue
        names = port_names(line)
        if not names:
            # a limit on the design or a load on a net is no port's own
            if words[0] in ("set_max_transition", "set_load") and "[get_ports" not in line:
                continue
            problems.append(f"unparsed port constraint: {line!r}")
            continue
        if words[0] == "set_load":
            values = [word for word in words[1:] if re.fullmatch(r"[0-9.eE+-]+", word)]
            try:
                value = float(values[0])
            except (IndexError, ValueError):
                problems.append(f"unparsed load: {line!r}")
                continue
            for name in names:
                found["load"][name] = found["load"].get(name, 0.0) + value
        elif words[0] == "set_max_transition":
            found["limit"].update(names)
        else:
            found["drive"].update(names)
    return found


def report_sections(text):
    """Sections of a flow report by their title line, each under a rule of equal signs."""
    sections = {}
    parts = re.split(r"^=+\n", text, flags=re.M)
    for part in parts[1:]:
        lines = part.split("\n")
        if len(lines) < 2 or not re.fullmatch(r"-+", lines[1].strip()):
            continue
        sections[lines[0].strip()] = "\n".join(lines[2:])
    return sections


def limit_violations(body, problems):
    """Pins of a violator listing by kind of limit, with their slack."""
    found = {"slew": [], "capacitance": [], "fanout": []}
    kind = None
    for line in body.splitlines():
        text = line.strip()
        if not text or re.fullmatch(r"-+", text) or text.startswith("Pin "):
            continue
        heading = re.fullmatch(r"max (slew|transition|capacitance|fanout)", text)
        if heading:
            kind = "slew" if heading.group(1) == "transition" else heading.group(1)
            continue
        row = re.fullmatch(r"(\S+)\s+(-?[0-9.]+)\s+(-?[0-9.]+)\s+(-?[0-9.]+) \((VIOLATED|MET)\)",
                           text)
        if row and kind:
            found[kind].append((row.group(1), float(row.group(4))))
        else:
            problems.append(f"unparsed line in the limit violators: {text!r}")
    return found


def boundary_pins(netlist, top, ports):
    """Pins of the top's cells that sit on a port's net."""
    match = re.search(r"^module\s+" + re.escape(top) + r"\s*\(.*?\);(.*?)^endmodule", netlist,
                      re.S | re.M)
    pins = set()
    if not match:
        return pins
    for statement in match.group(1).split(";"):
        cell = re.match(r"\s*(\w+)\s+(\\\S+|\w+)\s*\((.*)\)\s*$", statement, re.S)
        if not cell or cell.group(1) in ("input", "output", "wire", "assign"):
            continue
        instance = cell.group(2).lstrip("\\")
        for pin, net in re.findall(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)", cell.group(3)):
            if net.replace("\\", "") in ports:
                pins.add(f"{instance}/{pin}")
    return pins


def exceptions_with_reasons(sdc_text, problems):
    """Exceptions of the source SDC, each of which must sit right under a comment line."""
    comment = False
    for line in sdc_text.splitlines():
        text = line.strip()
        if text.startswith("#"):
            comment = True
            continue
        words = text.split()
        if words and words[0] in EXCEPTIONS and not comment:
            problems.append(f"exception without a reason on the line above: {text!r}")
        comment = False


def source_commands(path, problems):
    """Commands of the source SDC with its variables worked out, as lists of words."""
    try:
        run = subprocess.run(["tclsh", SDC_READER, path], capture_output=True, text=True, timeout=60)
    except (OSError, subprocess.TimeoutExpired) as error:
        problems.append(f"cannot evaluate {os.path.basename(path)}: {error}")
        return None
    if run.returncode != 0:
        message = (run.stderr.strip() or run.stdout.strip()).replace("\n", " ")
        problems.append(f"cannot evaluate {os.path.basename(path)}: {message}")
        return None
    return [line.split() for line in run.stdout.splitlines() if line.strip()]


OBJECT_QUERY = re.compile(r"\[get_(ports|pins|cells|nets|clocks)\s+(?:\{([^{}]*)\}|([^\s\[\]{}]+))\]")


def written_commands(sdc):
    """Commands of a written SDC as lists of words, each object query as kind:name,name."""
    def objects(match):
        names = match.group(2) if match.group(2) is not None else match.group(3)
        return f"{match.group(1)}:{','.join(sorted(names.replace(chr(92), '').split()))}"

    found = []
    for line in commands(sdc):
        text = " ".join(line.split())
        if not text or text.startswith("#"):
            continue
        shaped = re.sub(r"\{(\S*)\}", r"\1", OBJECT_QUERY.sub(objects, text))
        found.append((text, shaped.split()))
    return found


def options(words):
    """Options with their values, bare options and the other words of one command."""
    valued = collections.defaultdict(list)
    flags = set()
    rest = []
    index = 1
    while index < len(words):
        word = words[index]
        if word in VALUE_OPTIONS and index + 1 < len(words):
            valued[word].append(re.sub(r"^clocks:", "", words[index + 1]))
            index += 2
            continue
        if word.startswith("-") and not NUMBER.fullmatch(word):
            flags.add(word)
        else:
            rest.append(word)
        index += 1
    return valued, flags, rest


def shape(words):
    """One command in a form that does not depend on the order of options or the digits written."""
    def plain(word):
        word = re.sub(r"^clocks:", "", word)
        return f"{float(word):.4f}" if NUMBER.fullmatch(word) else word

    valued, flags, rest = options(words)
    groups = sorted(f"{option} {plain(value)}" for option, values in valued.items()
                    if option not in THROUGH_OPTIONS for value in values)
    groups += sorted(flags)
    groups += [plain(word) for word in rest]
    for option in THROUGH_OPTIONS:
        groups += [f"{option} {value}" for value in valued.get(option, [])]
    return " ".join([words[0]] + groups)


def compare(title, source, written, problems):
    """The same commands, as many times each, in the source and in the final SDC."""
    expected = collections.Counter(shape(words) for words in source)
    seen = collections.Counter()
    for text, words in written:
        form = shape(words)
        seen[form] += 1
        if seen[form] > expected[form]:
            problems.append(f"{title} not in the source: {text!r}")
    for form in (expected - seen).elements():
        problems.append(f"{title} of the source not in the final timing: {form!r}")


def tally(findings, message, text):
    """Count a finding and keep its first line."""
    if message not in findings:
        findings[message] = [0, text]
    findings[message][0] += 1


def check_constraints(source, written, problems, row):
    """The final SDC holds the clock, uncertainty, port delays and exceptions of the source, and nothing else."""
    clocks = [words for words in source if words[0] == "create_clock"]
    if len(clocks) != 1 or len(options(clocks[0])[0]["-name"]) != 1:
        problems.append(f"the source creates {len(clocks)} clocks, one named clock is expected")
        return
    name = options(clocks[0])[0]["-name"][0]
    compare("clock", clocks, [(text, words) for text, words in written if words[0] == "create_clock"],
            problems)
    for text, words in written:
        if words[0] == "create_clock":
            row["period"] = " ".join(options(words)[0]["-period"])

    compare("clock uncertainty", [words for words in source if words[0] == "set_clock_uncertainty"],
            [(text, words) for text, words in written if words[0] == "set_clock_uncertainty"], problems)

    # the clock tree is timed as built
    compare("propagated clock", [["set_propagated_clock", name]],
            [(text, words) for text, words in written if words[0] == "set_propagated_clock"], problems)

    compare("exception", [words for words in source if words[0] in EXCEPTIONS],
            [(text, words) for text, words in written if words[0] in EXCEPTIONS], problems)
    row["exceptions"] = sum(1 for _, words in written if words[0] in EXCEPTIONS)

    # port delays, by command and kind
    expected = collections.defaultdict(set)
    for words in source:
        if words[0] not in ("set_input_delay", "set_output_delay"):
            continue
        valued, flags, rest = options(words)
        values = [word for word in rest if NUMBER.fullmatch(word)]
        if valued["-clock"] != [name] or len(values) != 1:
            problems.append(f"source port delay without clock {name} or one value: {' '.join(words)!r}")
            continue
        for kind in [kind for kind in ("max", "min") if f"-{kind}" in flags] or ["max", "min"]:
            expected[(words[0], kind)].add(f"{float(values[0]):.4f}")
    findings = {}
    for text, words in written:
        if words[0] not in ("set_input_delay", "set_output_delay"):
            continue
        valued, flags, rest = options(words)
        values = [word for word in rest if NUMBER.fullmatch(word)]
        if valued["-clock"] != [name]:
            tally(findings, f"port delay not from clock {name}", text)
        if flags - {"-max", "-min", "-add_delay"}:
            tally(findings, "port delay with options that the source does not give", text)
        if len(values) != 1:
            tally(findings, "port delay without one value", text)
            continue
        for kind in [kind for kind in ("max", "min") if f"-{kind}" in flags] or ["max", "min"]:
            allowed = expected[(words[0], kind)]
            if f"{float(values[0]):.4f}" not in allowed:
                tally(findings, f"{kind} port delay other than the source's "
                                f"{' '.join(sorted(allowed)) or 'none'}", text)

    # every command comes from the source or from the flow
    allowed = set(FLOW_COMMANDS) | {words[0] for words in source}
    for text, words in written:
        if words[0] not in allowed:
            tally(findings, f"command {words[0]} that the source does not give", text)
    for message, (count, text) in findings.items():
        problems.append(f"{message}: {count} line{'s' if count > 1 else ''}, such as {text!r}")


def read_corners(text, problems):
    """Figures of the final report hook, with the slacks as written."""
    figures = {}
    for line in text.splitlines():
        words = line.split()
        try:
            if words[0] in ("unconstrained", "supply") and "error" in words[1:3]:
                problems.append(f"6_corners.rpt: {line.strip()}")
                figures[f"supply_{words[1]}" if words[0] == "supply" else words[0]] = None
            elif words[0] in ("cells", "unrouted") and len(words) == 2:
                figures[words[0]] = int(words[1])
            elif words[0] == "area" and len(words) == 2:
                figures["area"] = float(words[1])
            elif words[0] in ("setup", "hold") and len(words) == 3 and words[1] in CORNERS:
                figures[f"{words[0]}_{words[1]}"] = (float(words[2]), words[2])
            elif words[0] == "tns" and len(words) == 4 and words[1] in ("setup", "hold") \
                    and words[2] in CORNERS:
                figures[f"tns_{words[1]}_{words[2]}"] = (float(words[3]), words[3])
            elif words[0] == "unconstrained" and len(words) == 2:
                figures["unconstrained"] = int(words[1])
            elif words[0] == "supply" and len(words) == 3:
                figures[f"supply_{words[1]}"] = int(words[2])
            else:
                problems.append(f"unparsed line in 6_corners.rpt: {line!r}")
        except (ValueError, IndexError):
            problems.append(f"unparsed line in 6_corners.rpt: {line!r}")
    return figures


def check_corners(figures, problems, row):
    """Routing, slack, negative slack sums, timed endpoints and supply nets from the hook's figures."""
    needed = ["cells", "area", "unrouted", "unconstrained"]
    needed += [f"{kind}_{corner}" for kind in ("setup", "hold", "tns_setup", "tns_hold")
               for corner in CORNERS]
    needed += [f"supply_{net}" for net in SUPPLIES]
    for key in needed:
        if key not in figures:
            problems.append(f"6_corners.rpt has no {key.replace('_', ' ')}")
    for key, value in figures.items():
        if isinstance(value, tuple):
            row[key] = value[0]
        elif value is not None:
            row[key] = value

    if figures.get("unrouted"):
        problems.append(f"{figures['unrouted']} unrouted nets")
    for kind in ("setup", "hold"):
        for corner in CORNERS:
            if f"{kind}_{corner}" in figures:
                slack, written = figures[f"{kind}_{corner}"]
                if written.startswith("-"):
                    problems.append(f"negative {kind} slack at {corner}: {written}")
                elif abs(slack) >= UNCONSTRAINED_SLACK:
                    problems.append(f"no {kind} path timed at {corner}: slack {written}")
            if f"tns_{kind}_{corner}" in figures:
                total, written = figures[f"tns_{kind}_{corner}"]
                if written.startswith("-") or total != 0:
                    problems.append(f"total negative {kind} slack at {corner}: {written}")
    if figures.get("unconstrained"):
        problems.append(f"{figures['unconstrained']} unconstrained endpoints")
    for net in sorted(key[len("supply_"):] for key in figures if key.startswith("supply_")):
        if figures[f"supply_{net}"]:
            problems.append(f"{figures[f'supply_{net}']} faults on supply net {net}")


def read_drc_report(text, problems):
    """Violations of the router's DRC report, each a type line with its sources and box."""
    count = 0
    unparsed = []
    for line in text.splitlines():
        if not line.strip():
            continue
        if line.startswith("violation type: "):
            count += 1
        elif count and re.fullmatch(r"\s+(srcs: .*|bbox = \(.*\) - \(.*\) on Layer \S+)", line):
            continue
        else:
            unparsed.append(line)
    if unparsed:
        problems.append(f"{len(unparsed)} unparsed lines in 5_route_drc.rpt, such as {unparsed[0]!r}")
    return count


def main():
    name, work, synth_log, source_sdc = sys.argv[1:5]
    reports = os.path.join(work, "reports", "asap7", name, "base")
    logs = os.path.join(work, "logs", "asap7", name, "base")
    results = os.path.join(work, "results", "asap7", name, "base")
    problems = []
    row = {"name": name}
    ports = None

    text = read(synth_log, problems)
    if text is not None:
        match = re.search(r"\[FLOW-040\] (\d+) cells", text)
        if match:
            row["synth_cells"] = int(match.group(1))
        else:
            problems.append("synthesis log has no cell count")

    # figures written by the final report hook
    text = read(os.path.join(reports, "6_corners.rpt"), problems)
    if text is not None:
        check_corners(read_corners(text, problems), problems, row)

    # router violations, from the report and the router's own count
    text = read(os.path.join(reports, "5_route_drc.rpt"), problems)
    if text is not None:
        row["drc"] = read_drc_report(text, problems)
    text = read(os.path.join(logs, "5_2_route.log"), problems)
    if text is not None:
        if "Complete detail routing" not in text:
            problems.append("detailed routing did not complete")
        counts = re.findall(r"Number of violations = (\d+)", text)
        if not counts:
            problems.append("route log has no violation count")
        else:
            row["drc_log"] = int(counts[-1])
    if row.get("drc", 0) > 0 or row.get("drc_log", 0) > 0:
        problems.append(f"{max(row.get('drc', 0), row.get('drc_log', 0))} router DRC violations")
    if "drc" in row and "drc_log" in row and row["drc"] != row["drc_log"]:
        problems.append(f"5_route_drc.rpt lists {row['drc']} violations, the route log counts "
                        f"{row['drc_log']}")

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

            # driver, load and transition limit at the ports
            environment = port_environment(sdc, problems)
            inputs = sorted(port for port, kind in ports.items()
                            if kind == "input" and port != "clk_i" and port not in environment["false"])
            outputs = sorted(port for port, kind in ports.items() if kind == "output")
            missing = [port for port in inputs if port not in environment["drive"]]
            row["inputs_without_driver"] = len(missing)
            if missing:
                problems.append(f"{len(missing)} data inputs without a driving cell or transition, "
                                f"such as {missing[0]}")
            missing = [port for port in outputs if environment["load"].get(port, 0.0) <= 0.0]
            row["outputs_without_load"] = len(missing)
            if missing:
                problems.append(f"{len(missing)} outputs without a load, such as {missing[0]}")
            missing = [port for port in outputs if port not in environment["limit"]]
            row["outputs_without_transition_limit"] = len(missing)
            if missing:
                problems.append(f"{len(missing)} outputs without a transition limit, "
                                f"such as {missing[0]}")

    # transition, capacitance and fanout limits and the timer's own violation counts, from the final report
    text = read(os.path.join(reports, "6_finish.rpt"), problems)
    if text is not None:
        sections = report_sections(text)
        listing = sections.get("finish report_check_types -max_slew -max_cap -max_fanout -violators")
        if listing is None:
            problems.append("6_finish.rpt has no listing of limit violators")
        else:
            violators = limit_violations(listing, problems)
            boundary = set()
            if netlist is not None and ports:
                boundary = set(ports) | boundary_pins(netlist, "mnt_top", set(ports))
            for kind, count_title, count_text in (
                    ("slew", "max_slew_violation_count", "max slew violation count"),
                    ("capacitance", "max_cap_violation_count", "max cap violation count"),
                    ("fanout", "max_fanout_violation_count", "max fanout violation count")):
                body = sections.get(f"finish {count_title}")
                count = re.fullmatch(re.escape(count_text) + r" (\d+)", (body or "").strip())
                if not count:
                    problems.append(f"6_finish.rpt has no {count_text}")
                    continue
                count = max(int(count.group(1)), len(violators[kind]))
                at_ports = [pin for pin, _ in violators[kind] if pin in boundary]
                row[f"{kind}_violations"] = count
                row[f"{kind}_violations_at_ports"] = len(at_ports)
                if count:
                    worst = min(violators[kind], key=lambda item: item[1]) if violators[kind] else None
                    example = f", worst {worst[0]} by {-worst[1]:g}" if worst else ""
                    problems.append(f"{count} max {kind} violations, {len(at_ports)} at ports{example}")
            for kind, title in (("slew", "max_slew"), ("capacitance", "max_capacitance"),
                                ("fanout", "max_fanout")):
                try:
                    limit = float(sections[f"finish {title}_check_limit"].strip())
                    slack = float(sections[f"finish {title}_check_slack"].strip())
                except (KeyError, ValueError):
                    problems.append(f"6_finish.rpt has no {title.replace('_', ' ')} limit and slack")
                    continue
                # the ASAP7 libraries give no fanout limit, so none is a finding only for the others
                if limit >= 1e29:
                    row[f"{kind}_limit"] = "none"
                    if kind != "fanout":
                        problems.append(f"no {kind} limit in the final timing")
                else:
                    row[f"{kind}_limit"] = limit
                    row[f"{kind}_slack"] = slack
        for kind in ("setup", "hold"):
            body = sections.get(f"finish {kind}_violation_count")
            count = re.fullmatch(rf"{kind} violation count (\d+)", (body or "").strip())
            if not count:
                problems.append(f"6_finish.rpt has no {kind} violation count")
                continue
            row[f"{kind}_violations"] = int(count.group(1))
            if row[f"{kind}_violations"]:
                problems.append(f"{row[f'{kind}_violations']} {kind} violations in the final report")

    # clock, delays and exceptions as in the source, and each exception with its reason
    text = read(source_sdc, problems)
    if text is not None:
        exceptions_with_reasons(text, problems)
        source = source_commands(source_sdc, problems)
        if source is not None and sdc is not None:
            check_constraints(source, written_commands(sdc), problems, row)

    row["problems"] = problems
    with open(os.path.join(os.path.dirname(os.path.abspath(synth_log)), "check.json"), "w") as handle:
        json.dump(row, handle, indent=1)
    for key in ("synth_cells", "cells", "area", "period", "setup_WC", "hold_WC", "setup_BC", "hold_BC",
                "tns_setup_WC", "tns_hold_WC", "tns_setup_BC", "tns_hold_BC", "setup_violations",
                "hold_violations", "unconstrained", "supply_VDD", "supply_VSS", "drc", "drc_log",
                "unrouted", "ports", "exceptions", "slew_limit", "slew_slack", "slew_violations",
                "capacitance_limit", "capacitance_slack", "capacitance_violations", "fanout_limit",
                "fanout_slack", "fanout_violations"):
        if key in row:
            print(f"{name}: {key} {row[key]}")
    for problem in problems:
        print(f"{name}: {problem}")
    print(f"{name}: layout {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
