#!/usr/bin/env python3
"""Fault simulation flow: cell table check, synthesis, pattern run, replay and fault simulation."""

import argparse
import filecmp
import os
import re
import shlex
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
MODULES = ("mnt_array", "mnt_acc")
SUMMARY = re.compile(r"^top faultsim_patterns: (\d+) passed, (\d+) failed", re.M)


def step(name, command, log_path, timeout=None):
    started = time.time()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            sys.exit(f"FAIL: {name} timed out after {timeout} s, see {log_path}")
    elapsed = time.time() - started
    if result.returncode != 0:
        with open(log_path, errors="replace") as log:
            tail = log.readlines()[-20:]
        sys.stdout.write("".join(tail))
        sys.exit(f"FAIL: {name} exited with {result.returncode}, see {log_path}")
    print(f"step {name}: {elapsed:.0f} s", flush=True)
    return elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--synth", required=True, help="synthesis command")
    parser.add_argument("--synth-script", required=True)
    parser.add_argument("--sim", required=True, help="simulator command")
    parser.add_argument("--lib-dir", required=True)
    parser.add_argument("--n", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sample", type=int, default=0)
    parser.add_argument("--sample-seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--batch", type=int, default=4096)
    args = parser.parse_args()
    build = args.build
    os.makedirs(build, exist_ok=True)
    python = sys.executable

    # the committed cell table must be what the Liberty files give
    table = os.path.join(HERE, "asap7_cells.txt")
    fresh = os.path.join(build, "asap7_cells.txt")
    step("cell table", [python, os.path.join(HERE, "make_cells.py"), "--lib-dir", args.lib_dir, "--out", fresh],
         os.path.join(build, "cells.log"))
    if not filecmp.cmp(table, fresh, shallow=False):
        sys.exit(f"FAIL: {table} differs from the table made from the Liberty files ({fresh})")

    # netlists of the two modules
    netlists = os.path.join(build, "synth")
    for module in MODULES:
        step(f"synthesis of {module}",
             shlex.split(args.synth) + [args.synth_script, module, str(args.n), netlists],
             os.path.join(build, f"synth_{module}.log"), timeout=1800)

    # the pattern run records the ports of both modules
    recorder = os.path.join(build, "recorder.sv")
    step("recorder", [python, os.path.join(HERE, "make_recorder.py"), "--out", recorder] +
         [os.path.join(netlists, f"{module}.v") for module in MODULES], os.path.join(build, "recorder.log"))
    traces = os.path.join(build, "trace")
    os.makedirs(traces, exist_ok=True)
    for module in MODULES:
        path = os.path.join(traces, f"{module}.trace")
        if os.path.exists(path):
            os.remove(path)
    sim_log = os.path.join(build, "patterns.log")
    step("pattern run", shlex.split(args.sim) + [
        "-f", "dv/tb/tb.f", recorder, "--top", "tb", "--seed", str(args.seed), f"-GN={args.n}",
        "+TEST=faultsim_patterns", f"+SEED={args.seed}", f"+FS_TRACE={traces}"], sim_log, timeout=3600)
    with open(sim_log, errors="replace") as log:
        found = SUMMARY.findall(log.read())
    if not found or int(found[-1][1]) != 0 or int(found[-1][0]) == 0:
        sys.exit(f"FAIL: the pattern run did not pass, see {sim_log}")
    for module in MODULES:
        if not os.path.exists(os.path.join(traces, f"{module}.trace")):
            sys.exit(f"FAIL: the pattern run wrote no trace of {module}")

    # replay and fault simulation
    command = [python, os.path.join(HERE, "run.py"), "--netlists", netlists, "--traces", traces,
               "--cells", table, "--out", build, "--jobs", str(args.jobs), "--batch", str(args.batch),
               "--n", str(args.n), "--sample", str(args.sample), "--seed", str(args.sample_seed)]
    started = time.time()
    # compiled simulation loops are cached in the build folder, not beside the sources
    env = dict(os.environ, NUMBA_CACHE_DIR=os.path.abspath(os.path.join(build, "numba")))
    result = subprocess.run(command, env=env)
    print(f"step fault simulation: {time.time() - started:.0f} s", flush=True)
    if result.returncode != 0:
        sys.exit(f"FAIL: fault simulation exited with {result.returncode}")


if __name__ == "__main__":
    main()
