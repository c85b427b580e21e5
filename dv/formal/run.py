#!/usr/bin/env python3
"""Run the proof jobs and the simulation testbenches of dv/formal and count the results."""

import argparse
import concurrent.futures
import pathlib
import shlex
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
SIM_TIMEOUT = 600


def read_list(path):
    names = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.append(line)
    return names


def run_proof(name, build):
    workdir = build / name
    started = time.monotonic()
    with open(build / f"{name}.log", "w") as log:
        result = subprocess.run(["sby", "-f", str(HERE / f"{name}.sby"), "-d", str(workdir)],
                                stdout=log, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - started
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    # anything but a clean PASS, such as UNKNOWN, TIMEOUT or ERROR, is a failure
    ok = result.returncode == 0 and status == "PASS"
    return name, ok, f"{status} rc={result.returncode}", seconds


def run_sim(name, build, sim, seed):
    started = time.monotonic()
    command = shlex.split(sim) + ["-f", str(HERE.relative_to(pathlib.Path.cwd()) / f"sim_{name}.f"),
                                  "--top", f"sim_{name}", "--seed", str(seed)]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=SIM_TIMEOUT)
    except subprocess.TimeoutExpired as expired:
        result = subprocess.CompletedProcess(command, 1, expired.stdout or "", expired.stderr or "")
        result.stdout = result.stdout if isinstance(result.stdout, str) else result.stdout.decode()
        result.stderr = result.stderr if isinstance(result.stderr, str) else result.stderr.decode()
        result.stdout += f"timeout after {SIM_TIMEOUT} s\n"

    seconds = time.monotonic() - started
    (build / f"sim_{name}.log").write_text(result.stdout + result.stderr)
    closing = [line for line in result.stdout.splitlines() if line.startswith("formal-sim ")]
    ok = result.returncode == 0 and len(closing) == 1 and closing[0].endswith(" 0 failed")
    detail = closing[0] if closing else f"no result line, rc={result.returncode}"
    return name, ok, detail, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--sim", required=True, help="simulator command")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", default="", help="run only names containing this text")
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    proofs = [name for name in read_list(HERE / "proofs.list") if args.only in name]
    sims = [name for name in read_list(HERE / "sims.list") if args.only in name]

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_proof, name, build) for name in proofs]
        for future in concurrent.futures.as_completed(futures):
            name, ok, detail, seconds = future.result()
            print(f"proof {name}: {'passed' if ok else 'FAILED'} ({detail}, {seconds:.0f} s)",
                  flush=True)
            passed += ok
            failed += not ok

    for name in sims:
        name, ok, detail, seconds = run_sim(name, build, args.sim, args.seed)
        print(f"sim {name}: {'passed' if ok else 'FAILED'} ({detail}, {seconds:.0f} s)", flush=True)
        passed += ok
        failed += not ok

    print(f"formal: {passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
