#!/usr/bin/env python3
"""Apply each planted fault to a copy of the RTL and run the test that must catch it."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import regress  # noqa: E402


def load_table(path):
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def joined_units(path):
    with open(path) as handle:
        return {line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()}


def prepare(row, build):
    folder = os.path.join(build, row["id"])
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    os.symlink(os.path.join(ROOT, "dv"), os.path.join(folder, "dv"))
    target = os.path.join(folder, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # the line may have moved since the draw; a text found once elsewhere is still the line
        found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return None
        number = found[0]
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    return folder


def run_one(row, tests, build, timeout):
    if row["test"] not in tests:
        return row, "no test", f"catching test {row['test']} is not in the regression list"
    folder = prepare(row, build)
    if folder is None:
        return row, "line gone", "the old text is no longer at that line"
    test = dict(tests[row["test"]])
    test["name"] = row["id"]
    _, status, detail, _ = regress.run_test(test, folder, timeout, cwd=folder)
    log = os.path.join(folder, row["id"] + ".log")
    if status == "pass":
        return row, "survived", ""
    with open(log, errors="replace") as handle:
        text = handle.read()
    if "timed out" in detail:
        return row, "timeout", detail
    if "%Error" in text.split("\n$ ")[0] and row.get("runner") == "vlt":
        return row, "no build", detail
    if "exit code" in detail and ("syntax error" in text or "Elaboration failed" in text):
        return row, "no build", detail
    return row, "killed", detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--joined", default=os.path.join(ROOT, "dv", "mutants", "joined.txt"))
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "regress.list"))
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", default="", help="regular expression on row ids")
    args = parser.parse_args()

    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    tests = {test["name"]: test for test in regress.parse_list(args.list)}
    units = joined_units(args.joined)
    rows = [row for row in load_table(args.table) if row["unit"] in units and re.search(args.only, row["id"])]
    if not rows:
        print("mutants: no unit has joined")
        return 0

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, row, tests, build, args.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, detail = future.result()
            waived = row.get("waiver", "-") not in ("", "-")
            good = outcome == "killed" or (outcome == "survived" and waived)
            passed += good
            failed += not good
            note = " (waived: " + row["waiver"] + ")" if waived and outcome == "survived" else ""
            print(f"{row['id']} {row['unit']:5s} {outcome:9s} {row['test']}{note} {detail}", flush=True)
    print(f"mutants: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
