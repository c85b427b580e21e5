#!/usr/bin/env python3
"""Line, branch and cover-point figures from merged Verilator coverage data."""

import argparse
import collections
import os
import re
import sys

LIMIT = 90.0
CHECKERS = re.compile(r"_chk\.sv$")
FIELD = re.compile(r"\x01([^\x02]*)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)$")
SPAN = re.compile(r"^(\d+)(?:-(\d+))?(?::([a-z_]+))?$")
ARMS = {"block", "if", "else", "elsif", "case", "cond_then", "cond_else"}


def parse_data(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = RECORD.match(line)
            if not match:
                sys.exit(f"{path}:{number}: unparsed line")
            fields = dict(FIELD.findall(match.group(1)))
            points.append((fields, int(match.group(2))))
    return points


def line_set(text):
    lines = set()
    for part in text.split(","):
        if part:
            low, _, high = part.partition("-")
            lines.update(range(int(low), int(high or low) + 1))
    return lines


def code_points(points, rtl):
    """One entry per source point, summed over instances, so it is hit when any instance is."""
    merged = {}
    prefix = rtl.rstrip("/") + "/"
    for fields, count in points:
        name = fields.get("f", "")
        kind = fields.get("t")
        if kind not in ("line", "branch") or not name.startswith(prefix) or CHECKERS.search(name):
            continue
        key = (name, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        entry = merged.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += count
        entry["lines"] |= line_set(fields.get("S", ""))
    return merged


def parse_exclusions(path, rtl_files):
    rules, errors = [], []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            where = f"{path}:{number}"
            words = text.split(None, 2)
            if len(words) < 3 or not words[2].strip():
                errors.append(f"{where}: an exclusion needs a file, a line or range and a reason")
                continue
            name, span, reason = words
            match = SPAN.match(span)
            if not match:
                errors.append(f"{where}: '{span}' is not a line, a range or a line with an arm")
                continue
            low = int(match.group(1))
            high = int(match.group(2) or low)
            arm = match.group(3)
            if high < low or (arm and arm not in ARMS):
                errors.append(f"{where}: '{span}' names no point")
                continue
            if name not in rtl_files:
                errors.append(f"{where}: {name} has no coverage points")
                continue
            rules.append({"where": where, "file": name, "low": low, "high": high, "arm": arm,
                          "span": span, "reason": reason.strip(), "points": 0})
    return rules, errors


def rule_for(rules, name, line, arm):
    for rule in rules:
        if rule["file"] == name and rule["low"] <= line <= rule["high"] and \
                rule["arm"] in (None, arm):
            return rule
    return None


def whole_line_excluded(rules, name, line):
    return any(rule["file"] == name and rule["arm"] is None and rule["low"] <= line <= rule["high"]
               for rule in rules)


def code_table(merged, rules):
    """An excluded point takes its lines with it. A line is hit when any point covering it is."""
    files = collections.defaultdict(lambda: {"lines": {}, "branches": [0, 0], "miss": []})
    for (name, line, _, _, arm), entry in sorted(merged.items()):
        rule = rule_for(rules, name, line, arm)
        if rule:
            rule["points"] += 1
            continue
        record = files[name]
        hit = entry["count"] > 0
        for number in entry["lines"]:
            if not whole_line_excluded(rules, name, number):
                record["lines"][number] = record["lines"].get(number, False) or hit
        if arm != "block":
            record["branches"][1] += 1
            record["branches"][0] += hit
        if not hit:
            record["miss"].append(f"{line}:{arm}")
    return files


def cover_groups(points):
    groups = collections.OrderedDict()
    for fields, count in points:
        if fields.get("t") != "covergroup":
            continue
        path = fields["h"].split(".")
        bins = groups.setdefault(".".join(path[:2]), collections.OrderedDict())
        name = ".".join(path[2:])
        bins[name] = bins.get(name, 0) + count
    return groups


def read_tests(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.strip():
                fields = line.rstrip("\n").split("\t")
                if len(fields) != 4:
                    sys.exit(f"{path}:{number}: unparsed line")
                tests.append(fields)
    return tests


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--tests", required=True, help="test results written by run.py")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--misses", help="file for every point not hit")
    args = parser.parse_args()

    failures = []
    tests = read_tests(args.tests)
    if not tests:
        failures.append("no test was run")
    for name, status, data, detail in tests:
        if status == "skip":
            print(f"not run: {name}, {detail}")
        elif status != "pass":
            failures.append(f"test {name} failed: {detail}")
        elif not os.path.isfile(data) or os.path.getsize(data) == 0:
            failures.append(f"test {name} wrote no coverage data")

    points = parse_data(args.data)
    merged = code_points(points, args.rtl)
    if not merged:
        sys.exit(f"{args.data}: no line or branch points under {args.rtl}/")
    rules, errors = parse_exclusions(args.exclusions, {key[0] for key in merged})
    failures += errors
    files = code_table(merged, rules)
    for rule in rules:
        if rule["points"] == 0:
            failures.append(f"{rule['where']}: {rule['file']} {rule['span']} matches no point")

    # lines and branches per file
    print(f"{'file':36s} {'lines':>11s} {'%':>6s} {'branches':>11s} {'%':>6s}")
    lines_total = [0, 0]
    branches_total = [0, 0]
    for name in sorted(files):
        record = files[name]
        lines = [sum(record["lines"].values()), len(record["lines"])]
        branches = record["branches"]
        for total, part in ((lines_total, lines), (branches_total, branches)):
            total[0] += part[0]
            total[1] += part[1]
        print(f"{name:36s} {lines[0]:5d}/{lines[1]:<5d} {percent(*lines):6.1f} "
              f"{branches[0]:5d}/{branches[1]:<5d} {percent(*branches):6.1f}")
    print(f"{'total':36s} {lines_total[0]:5d}/{lines_total[1]:<5d} {percent(*lines_total):6.1f} "
          f"{branches_total[0]:5d}/{branches_total[1]:<5d} {percent(*branches_total):6.1f}")
    if args.misses:
        with open(args.misses, "w") as handle:
            for name in sorted(files):
                for miss in files[name]["miss"]:
                    handle.write(f"{name} {miss}\n")

    print()
    for rule in rules:
        with open(rule["file"], errors="replace") as handle:
            source = handle.read().splitlines()
        text = source[rule["low"] - 1].strip() if rule["low"] <= len(source) else ""
        print(f"excluded {rule['file']} {rule['span']} ({rule['points']} points) '{text}': "
              f"{rule['reason']}")

    # cover points of the test plan
    print()
    groups = cover_groups(points)
    if not groups:
        failures.append("no cover-point data")
    open_points = 0
    for name, bins in groups.items():
        hit = sum(1 for count in bins.values() if count)
        missing = [bin_name for bin_name, count in bins.items() if not count]
        open_points += bool(missing)
        line = f"cover {name:34s} {hit:3d}/{len(bins):<3d} {'open' if missing else 'hit'}"
        if missing:
            line += "  not hit: " + " ".join(missing)
        print(line)
    print(f"cover points hit: {len(groups) - open_points} of {len(groups)}")

    line_pct = percent(*lines_total)
    branch_pct = percent(*branches_total)
    if line_pct < LIMIT or branch_pct < LIMIT:
        failures.append(f"line or branch coverage below {LIMIT:.0f} %")
    print()
    for failure in failures:
        print(f"error: {failure}")
    print(f"coverage: lines {line_pct:.1f} %, branches {branch_pct:.1f} %")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
