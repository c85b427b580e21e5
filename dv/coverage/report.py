#!/usr/bin/env python3
"""Line, branch and cover-point figures from merged Verilator coverage data."""

import argparse
import collections
import os
import re
import sys

LIMIT = 90.0
RTL_SKIP = re.compile(r"_chk\.sv$")
FIELD = re.compile(r"\x01([^\x02]*)\x02([^\x01]*)")
RECORD = re.compile(r"^C '(.*)' (\d+)$")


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
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def parse_exclusions(path, rtl_files):
    rules = []
    errors = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            where = f"{path}:{number}"
            if len(words) < 3 or not words[2].strip():
                errors.append(f"{where}: an exclusion needs a file, a line or range and a reason")
                continue
            name, span, reason = words
            if not re.fullmatch(r"\d+(-\d+)?", span):
                errors.append(f"{where}: '{span}' is not a line or a range")
                continue
            low, _, high = span.partition("-")
            low, high = int(low), int(high or low)
            if high < low:
                errors.append(f"{where}: empty range {span}")
                continue
            if name not in rtl_files:
                errors.append(f"{where}: {name} has no coverage points")
                continue
            rules.append({"where": where, "file": name, "low": low, "high": high,
                          "reason": reason.strip(), "points": 0})
    return rules, errors


def excluded(rules, name, line):
    for rule in rules:
        if rule["file"] == name and rule["low"] <= line <= rule["high"]:
            return rule
    return None


def code_points(points, rtl):
    """Merges instances: one entry per source point, hit when any instance hit it."""
    merged = {}
    prefix = rtl.rstrip("/") + "/"
    for fields, count in points:
        name = fields.get("f", "")
        kind = fields.get("t")
        if kind not in ("line", "branch") or not name.startswith(prefix) or RTL_SKIP.search(name):
            continue
        key = (name, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
        entry = merged.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += count
        entry["lines"] |= line_set(fields.get("S", ""))
    return merged


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def code_table(merged, rules):
    files = collections.defaultdict(lambda: {"lines": {}, "branches": [0, 0], "miss": []})
    for (name, line, _, kind, arm), entry in sorted(merged.items()):
        rule = excluded(rules, name, line)
        if rule:
            rule["points"] += 1
            continue
        record = files[name]
        hit = entry["count"] > 0
        for number in entry["lines"]:
            if excluded(rules, name, number):
                continue
            record["lines"][number] = record["lines"].get(number, False) or hit
        if arm != "block":
            record["branches"][1] += 1
            record["branches"][0] += hit
        if not hit:
            record["miss"].append(f"{line} {arm}")
    return files


def cover_groups(points):
    groups = collections.OrderedDict()
    for fields, count in points:
        if fields.get("t") != "covergroup":
            continue
        path = fields["h"].split(".")
        name = ".".join(path[:2])
        bins = groups.setdefault(name, collections.OrderedDict())
        bins[".".join(path[2:])] = bins.get(".".join(path[2:]), 0) + count
    return groups


def read_tests(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            if line.strip():
                name, status, data, detail = line.rstrip("\n").split("\t")
                tests.append((name, status, data, detail))
    return tests


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--tests", required=True, help="test results written by run.py")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--misses", help="write every missed point to this file")
    args = parser.parse_args()

    failures = []
    tests = read_tests(args.tests)
    if not tests:
        failures.append("no test was run")
    for name, status, data, detail in tests:
        if status == "skip":
            print(f"skipped test {name}: {detail}")
        elif status != "pass":
            failures.append(f"test {name} failed: {detail}")
        elif not os.path.isfile(data) or os.path.getsize(data) == 0:
            failures.append(f"test {name} wrote no coverage data")

    points = parse_data(args.data)
    merged = code_points(points, args.rtl)
    if not merged:
        sys.exit(f"{args.data}: no line or branch points under {args.rtl}/")
    rtl_files = {key[0] for key in merged}
    rules, errors = parse_exclusions(args.exclusions, rtl_files)
    failures += errors
    files = code_table(merged, rules)
    for rule in rules:
        if rule["points"] == 0:
            failures.append(f"{rule['where']}: {rule['file']} {rule['low']}-{rule['high']} "
                            "matches no coverage point")

    # code coverage per file
    print(f"{'file':40s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for name in sorted(files):
        record = files[name]
        lines_hit = sum(record["lines"].values())
        lines_all = len(record["lines"])
        branch_hit, branch_all = record["branches"]
        total_lines[0] += lines_hit
        total_lines[1] += lines_all
        total_branches[0] += branch_hit
        total_branches[1] += branch_all
        print(f"{name:40s} {lines_hit:6d}/{lines_all:<6d} {percent(lines_hit, lines_all):6.1f} "
              f"{branch_hit:6d}/{branch_all:<6d} {percent(branch_hit, branch_all):6.1f}")
    print(f"{'total':40s} {total_lines[0]:6d}/{total_lines[1]:<6d} "
          f"{percent(*total_lines):6.1f} {total_branches[0]:6d}/{total_branches[1]:<6d} "
          f"{percent(*total_branches):6.1f}")

    if args.misses:
        with open(args.misses, "w") as handle:
            for name in sorted(files):
                for miss in files[name]["miss"]:
                    handle.write(f"{name} {miss}\n")

    # exclusions
    print()
    for rule in rules:
        print(f"excluded {rule['file']} {rule['low']}-{rule['high']} "
              f"({rule['points']} points): {rule['reason']}")

    # cover points
    print()
    groups = cover_groups(points)
    if not groups:
        failures.append("no cover-point data")
    open_points = 0
    for name, bins in groups.items():
        hit = sum(1 for count in bins.values() if count > 0)
        state = "hit" if hit == len(bins) else "open"
        open_points += state == "open"
        line = f"cover {name:40s} {hit:3d}/{len(bins):<3d} {state}"
        missing = [bin_name for bin_name, count in bins.items() if count == 0]
        if missing:
            line += "  missing " + " ".join(missing)
        print(line)
    print(f"cover points: {len(groups) - open_points} of {len(groups)} hit")

    print()
    for failure in failures:
        print(f"error: {failure}")
    line_pct = percent(*total_lines)
    branch_pct = percent(*total_branches)
    print(f"coverage: lines {line_pct:.1f} %, branches {branch_pct:.1f} %")
    if line_pct < LIMIT or branch_pct < LIMIT:
        failures.append(f"below {LIMIT:.0f} %")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
