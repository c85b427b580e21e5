#!/usr/bin/env python3
"""Run the regression list and print one closing line of counts."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

SUMMARY = re.compile(r"(\d+) passed, (\d+) failed")


def parse_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 7:
                sys.exit(f"{path}:{number}: expected 7 fields, got {len(fields)}")
            name, runner, filelist, top, params, plusargs, status = fields
            tests.append(
                {
                    "name": name,
                    "runner": runner,
                    "filelist": filelist,
                    "top": top,
                    "params": params.split(),
                    "plusargs": plusargs.split(),
                    "known": status[len("known:"):].strip() if status.startswith("known:") else None,
                }
            )
    return tests


def param_flags(test):
    flags = []
    seed = "1"
    random_state = None
    for item in test["params"]:
        key, _, value = item.partition("=")
        if key == "seed":
            seed = value
        elif key == "random_state":
            random_state = value
        else:
            flags.append(f"-G{key}={value}")
    return flags, seed, random_state


def sim_command(test, build):
    flags, seed, random_state = param_flags(test)
    command = shlex.split(os.environ["MNT_SIM"])
    command += ["-f", test["filelist"], "--top", test["top"], "--seed", seed]
    command += flags
    if random_state is not None:
        command += shlex.split(os.environ["MNT_SIM_RANDOM"].replace("SEED", random_state))
    command += test["plusargs"]
    return [command]


def verilator_command(test, build):
    flags, seed, _ = param_flags(test)
    folder = os.path.abspath(os.path.join(build, "vlt", test["name"]))
    os.makedirs(folder, exist_ok=True)
    compile_command = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-assign", "unique", "--x-initial", "unique", "-O2", "-j", "4",
        "-Irtl/include", "-f", test["filelist"], "--top-module", test["top"],
        "-Mdir", folder, "-o", "sim",
    ] + flags
    run_command = [os.path.join(folder, "sim"), f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    run_command += test["plusargs"]
    return [compile_command, run_command]


def run_test(test, build, timeout, cwd=None):
    log_path = os.path.join(build, test["name"] + ".log")
    commands = sim_command(test, build) if test["runner"] == "sim" else verilator_command(test, build)
    start = time.time()
    status = "pass"
    detail = ""
    with open(log_path, "w") as log:
        for command in commands:
            log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
            log.flush()
            try:
                result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout, cwd=cwd)
            except subprocess.TimeoutExpired:
                status, detail = "fail", f"timed out after {timeout} s"
                break
            if result.returncode != 0:
                status, detail = "fail", f"exit code {result.returncode}"
                break
    if status == "pass":
        with open(log_path, errors="replace") as log:
            matches = SUMMARY.findall(log.read())
        if not matches:
            status, detail = "fail", "no summary line"
        else:
            passed, failed = (int(value) for value in matches[-1])
            if failed != 0 or passed == 0:
                status, detail = "fail", f"summary {passed} passed, {failed} failed"
    return test, status, detail, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", default="build/regress")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="", help="regular expression on test names")
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    tests = [test for test in parse_list(args.list) if re.search(args.only, test["name"])]
    if not tests:
        sys.exit("no test selected")

    counts = {"pass": 0, "fail": 0}
    known_lines = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_test, test, args.build, args.timeout) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            test, status, detail, seconds = future.result()
            if test["known"] is not None:
                state = "known issue, still failing" if status == "fail" else "known issue, now passing"
                known_lines.append(f"{test['name']}: {state} ({test['known']})")
                print(f"KNOWN {test['name']:32s} {seconds:7.1f} s {detail}", flush=True)
                continue
            counts[status] += 1
            label = "PASS" if status == "pass" else "FAIL"
            print(f"{label}  {test['name']:32s} {seconds:7.1f} s {detail}", flush=True)

    for line in known_lines:
        print(line)
    print(f"regress: {counts['pass']} passed, {counts['fail']} failed")
    return 1 if counts["fail"] else 0


if __name__ == "__main__":
    sys.exit(main())
