#!/usr/bin/env python3
"""Plant each fault of faults.list in a copy of the RTL and check that its proof and testbench fail."""

import argparse
import concurrent.futures
import pathlib
import re
import shlex
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
SIM_TIMEOUT = 600


def read_faults(path):
    faults = []
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, bench, job, depth, defines, source, original, planted = line.split("\t")
        defines = "" if defines == "-" else " ".join(f"-D {define}" for define in defines.split(","))
        faults.append(dict(name=name, bench=bench, job=job, depth=int(depth), defines=defines,
                           source=source, original=original, planted=planted))
    return faults


def plant(fault, folder):
    text = pathlib.Path(fault["source"]).read_text()
    if text.count(fault["original"]) != 1:
        raise RuntimeError(f"{fault['name']}: original text not found exactly once")
    copy = folder / pathlib.Path(fault["source"]).name
    copy.write_text(text.replace(fault["original"], fault["planted"]))
    return copy.resolve()


def check_proof(fault, folder, copy):
    sby = (HERE / f"{fault['job']}.sby").read_text()
    sby = re.sub(rf"^{re.escape(fault['source'])}$", str(copy), sby, flags=re.M)
    # a fault is shown by a counterexample on a named property, so the induction helpers are
    # left out and a proof runs as a bounded search here
    sby = sby.replace("read_slang ", f"read_slang -D NO_HELPERS {fault['defines']} ".replace("  ", " "))
    if fault["depth"]:
        sby = re.sub(r"^mode \w+$", "mode bmc", sby, flags=re.M)
        sby = re.sub(r"^depth \d+$", f"depth {fault['depth']}", sby, flags=re.M)
    job_file = folder / f"{fault['job']}.sby"
    job_file.write_text(sby)
    with open(folder / "proof.log", "w") as log:
        result = subprocess.run(["sby", "-f", str(job_file), "-d", str(folder / "proof")],
                                stdout=log, stderr=subprocess.STDOUT)
    summary = (folder / "proof.log").read_text()
    failed = sorted(set(re.findall(r"failed (?:assertion|cover statement) \S+\.(\S+) at", summary)))
    return result.returncode == 2, ", ".join(failed) or "none"


def check_sim(fault, folder, copy, sim):
    listing = (HERE / f"sim_{fault['bench']}.f").read_text()
    listing = re.sub(rf"^{re.escape(fault['source'])}$", str(copy), listing, flags=re.M)
    list_file = folder / "sim.f"
    list_file.write_text(listing)
    command = shlex.split(sim) + ["-f", str(list_file), "--top", f"sim_{fault['bench']}", "--seed", "1"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=SIM_TIMEOUT)
    except subprocess.TimeoutExpired as expired:
        result = subprocess.CompletedProcess(command, 1, expired.stdout or "", expired.stderr or "")
        result.stdout = result.stdout if isinstance(result.stdout, str) else result.stdout.decode()
        result.stderr = result.stderr if isinstance(result.stderr, str) else result.stderr.decode()
        result.stdout += f"timeout after {SIM_TIMEOUT} s\n"

    (folder / "sim.log").write_text(result.stdout + result.stderr)
    failing = [line.split(":")[0] for line in result.stdout.splitlines() if "failures," in line]
    closing = [line for line in result.stdout.splitlines() if line.startswith("formal-sim ")]
    caught = result.returncode != 0 and bool(closing) and not closing[0].endswith(" 0 failed")
    return caught, ", ".join(failing) or "none"


def run_fault(fault, build, sim):
    folder = build / fault["name"]
    folder.mkdir(parents=True, exist_ok=True)
    copy = plant(fault, folder)
    proof = check_proof(fault, folder, copy)
    bench = check_sim(fault, folder, copy, sim) if fault["bench"] else None
    return fault, proof, bench


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal/faults")
    parser.add_argument("--sim", required=True, help="simulator command")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", default="", help="plant only faults whose name contains this text")
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)
    faults = [fault for fault in read_faults(HERE / "faults.list") if args.only in fault["name"]]

    detected = missed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_fault, fault, build, args.sim) for fault in faults]
        for future in concurrent.futures.as_completed(futures):
            fault, proof, bench = future.result()
            print(f"{fault['name']}: proof {fault['job']} {'fails' if proof[0] else 'PASSES'} "
                  f"({proof[1]})", flush=True)
            detected += proof[0]
            missed += not proof[0]
            if bench is not None:
                print(f"{fault['name']}: testbench sim_{fault['bench']} "
                      f"{'fails' if bench[0] else 'PASSES'} ({bench[1]})", flush=True)
                detected += bench[0]
                missed += not bench[0]

    print(f"formal-faults: {detected} detected, {missed} missed")
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
