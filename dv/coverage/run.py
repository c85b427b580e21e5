#!/usr/bin/env python3
"""Build the testbenches with coverage and run the regression entries that feed the figures."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import regress  # noqa: E402

TOP_LIST = "dv/tb/tb.f"
TOP_SIZE = "8"

# counters are cleared at the first reset, see cov_zero.sv
ZERO = ["dv/coverage/cov_zero.sv", "dv/coverage/cov_zero.cpp"]

VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--coverage-line", "--coverage-user", "--x-assign", "unique", "--x-initial", "unique", "-O2",
    "-Irtl/include",
]


def size_of(test):
    for item in test["params"]:
        key, _, value = item.partition("=")
        if key == "N":
            return value
    return None


# these tests deposit upsets into registers with an asynchronous reset, or force registers that
# the design assigns with non-blocking assignments, both of which Verilator refuses, so in its
# build they would run without their upsets
DEPOSIT_TESTS = (
    "+TEST=hang_record", "+TEST=upset_feed", "+TEST=upset_wgt", "+TEST=upset_wgt_req", "+TEST=upset_cmd", "+TEST=upset_dma",
    "+TEST=upset_skew", "+TEST=upset_done", "+TEST=upset_burst", "+TEST=upset_retry", "+TEST=upset_cfg",
    "+TEST=upset_cfg_layer", "+TEST=fault_hold_pixel", "+TEST=fault_hold_bank", "+TEST=meet_bus_check",
    "+TEST=upset_seq", "+TEST=upset_mid", "+TEST=upset_cfg_live",
    "+TEST=upset_out_param", "+TEST=upset_out_lane", "+TEST=upset_out_buf", "+TEST=upset_out_wreg",
    "+TEST=upset_out_force", "+TEST=upset_out_meet", "+TEST=upset_out_flags", "+TEST=upset_out_abort",
    "+TEST=upset_out_wctl", "+TEST=upset_out_walk", "+TEST=upset_out_pload", "+TEST=upset_out_wreq",
    "+TEST=upset_out_bufptr",
)


def select(tests):
    """Top-level entries at N = 8 and every unit testbench entry."""
    chosen, skipped = [], []
    for test in tests:
        if test["filelist"] == TOP_LIST and size_of(test) != TOP_SIZE:
            continue
        if test["known"] is not None:
            skipped.append((test, f"known issue: {test['known']}"))
            continue
        if any(plusarg in DEPOSIT_TESTS for plusarg in test["plusargs"]):
            skipped.append((test, "deposits upsets that Verilator cannot make; run in the simulator only"))
            continue
        chosen.append(test)
    return chosen, skipped


def build_tag(test, flags):
    words = [os.path.splitext(os.path.basename(test["filelist"]))[0], test["top"]]
    words += [flag[2:].replace("=", "") for flag in flags]
    return re.sub(r"[^A-Za-z0-9_]", "_", "_".join(words))


def build(tag, test, flags, folder, jobs, logs):
    command = VERILATOR + ["-j", str(jobs), "-f", test["filelist"]] + ZERO + [
        "--top-module", test["top"], "-Mdir", folder, "-o", "sim"] + flags
    log_path = os.path.join(logs, f"build_{tag}.log")
    os.makedirs(folder, exist_ok=True)
    start = time.time()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
    return tag, result.returncode, log_path, time.time() - start


def run(test, binary, data_path, logs, timeout):
    _, seed, random_state = regress.param_flags(test)
    command = [binary, f"+verilator+seed+{random_state or seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data_path}"]
    command += test["plusargs"]
    log_path = os.path.join(logs, test["name"] + ".log")
    start = time.time()
    status, detail = "pass", ""
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
            if result.returncode != 0:
                status, detail = "fail", f"exit code {result.returncode}"
        except subprocess.TimeoutExpired:
            status, detail = "fail", f"timed out after {timeout} s"
    if status == "pass":
        with open(log_path, errors="replace") as log:
            counts = regress.SUMMARY.findall(log.read())
        if not counts:
            status, detail = "fail", "no summary line"
        else:
            passed, failed = (int(value) for value in counts[-1])
            if failed or not passed:
                status, detail = "fail", f"summary {passed} passed, {failed} failed"
    return test, status, detail, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    chosen, skipped = select(regress.parse_list(args.list))
    if not chosen:
        sys.exit("no test selected")
    logs = os.path.join(args.build, "logs")
    data = os.path.join(args.build, "data")
    for folder in (logs, data):
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)

    # one model per file list, top module and parameter set
    builds = {}
    for test in chosen:
        flags, _, _ = regress.param_flags(test)
        tag = build_tag(test, flags)
        builds.setdefault(tag, (test, flags))
        test["build"] = tag
    failed_builds = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(builds)) as pool:
        futures = []
        for tag, (test, flags) in builds.items():
            jobs = args.jobs if test["filelist"] == TOP_LIST else 2
            folder = os.path.join(args.build, "obj", tag)
            futures.append(pool.submit(build, tag, test, flags, folder, jobs, logs))
        for future in concurrent.futures.as_completed(futures):
            tag, code, log_path, seconds = future.result()
            print(f"{'BUILT' if code == 0 else 'FAIL '} {tag:40s} {seconds:7.1f} s", flush=True)
            if code != 0:
                failed_builds.append(log_path)
    if failed_builds:
        for path in failed_builds:
            print(f"build failed, see {path}")
        return 1

    # tests
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for test in chosen:
            binary = os.path.join(args.build, "obj", test["build"], "sim")
            data_path = os.path.join(data, test["name"] + ".dat")
            futures.append(pool.submit(run, test, binary, data_path, logs, args.timeout))
        for future in concurrent.futures.as_completed(futures):
            test, status, detail, seconds = future.result()
            label = "PASS" if status == "pass" else "FAIL"
            print(f"{label}  {test['name']:32s} {seconds:7.1f} s {detail}", flush=True)
            results.append((test, status, detail))

    with open(os.path.join(args.build, "tests.tsv"), "w") as handle:
        for test, reason in skipped:
            print(f"SKIP  {test['name']:32s} {reason}")
            handle.write(f"{test['name']}\tskip\t\t{reason}\n")
        for test, status, detail in sorted(results, key=lambda item: item[0]["name"]):
            data_path = os.path.join(data, test["name"] + ".dat")
            handle.write(f"{test['name']}\t{status}\t{data_path}\t{detail}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
