#!/usr/bin/env python3
"""Faults of the array simulated by kyupy's LogicSim and by the fault engine, compared in every cycle."""

import argparse
import multiprocessing
import os
import random
import re
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import engine  # noqa: E402
import netlist  # noqa: E402
import run  # noqa: E402
from kyupy.circuit import Line, Node  # noqa: E402
from kyupy.logic_sim import LogicSim  # noqa: E402

PART = "mnt_array"
DRAW = (("cell output", 4), ("branch input", 4), ("single input", 2), ("flop data", 2), ("flop output", 2),
        ("flop clock", 2), ("flop set or reset", 2))
FAULTY = np.uint8(2)
STATE = {}


def log(message):
    print(message, flush=True)


def flop_kinds(cells_path):
    with open(cells_path) as handle:
        return {line.split(" ", 1)[0] for line in handle if "=DFF(" in line}


def is_clock(line):
    return line.reader.kind == "DFF" and line.reader_pin == 1


def fault_class(fault, line, flops):
    if fault.kind in flops:
        if fault.key[0] == "out":
            return "flop output"
        if is_clock(line):
            return "flop clock"
        return "flop set or reset" if "SET" in fault.pin.upper() else "flop data"
    if fault.key[0] == "out":
        return "cell output"
    fanout = len([out for out in line.driver.outs if out is not None]) if line.driver.kind == "__fork__" else 1
    return "branch input" if fanout > 1 else "single input"


def draw(faults, classes, picks, seed):
    rng = random.Random(seed)
    chosen = []
    problems = []
    for name, count in DRAW:
        candidates = [index for index, kind in enumerate(classes) if kind == name]
        if len(candidates) < count:
            problems.append(f"only {len(candidates)} faults of class {name}")
            count = len(candidates)
        chosen += [(index, name) for index in sorted(rng.sample(candidates, count))]

    # named faults, taken only where they are still in the netlist
    taken = {index for index, _ in chosen}
    for pattern in picks:
        expression = re.compile(pattern)
        found = [index for index, fault in enumerate(faults)
                 if index not in taken and expression.search(f"{fault.cell}/{fault.pin}/{fault.value}")]
        if found:
            chosen.append((found[0], f"picked ({classes[found[0]]})"))
            taken.add(found[0])
        else:
            log(f"no fault matches {pattern}, left out")
    return chosen, problems


def engine_outputs(part, matrix, faults, chosen, cycles):
    """Array outputs of every engine machine in every cycle; slot 0 is fault-free, fault k is slot k + 1."""
    words = (len(chosen) + 1 + 63) // 64
    machine = engine.Machine(part, words)
    machine.set_faults(engine.fault_masks([(slot, faults[index]) for slot, (index, _) in enumerate(chosen, 1)], words))
    outputs = np.zeros((cycles, len(part.po_names), words), dtype=np.uint64)
    for cycle in range(cycles):
        outputs[cycle] = machine.step(run.expand(matrix[cycle], words))
    return outputs


def engine_slot(outputs, slot):
    word, bit = divmod(slot, 64)
    return ((outputs[:, :, word] >> np.uint64(bit)) & np.uint64(1)).astype(np.uint8)


def simulate(job):
    """One fault in slot 1 of a two-slot LogicSim, the fault-free machine in slot 0."""
    slot, index = job
    faults = STATE["faults"]
    fault = faults[index]
    circuit = STATE["circuit"]
    line = circuit.lines[fault.key[1]]
    started = time.time()

    # the line that carries the pin, or the flop that a stuck clock holds
    hold = None
    fault_line = line.index
    behind_fork = line.driver.kind == "__fork__"
    site = f"{'fork output ' if behind_fork else ''}line {line.index}"
    if is_clock(line):
        hold = STATE["s_index"][line.reader]
        fault_line = -1
        behind_fork = False
        site = f"holds flop {line.reader.name}"

    # fork buffers are kept only where the fault sits behind a fork, because they double the run time
    simulator, written = STATE["sims"]["fork" if behind_fork else "stem"]
    if fault_line >= 0 and fault_line not in written:
        return slot, index, site, None, f"no operation of the simulator writes line {fault_line}", 0.0

    simulator.s[...] = 0
    simulator.s[:, :, 1, :] = 255
    simulator.c[...] = 0
    mask = np.array([FAULTY], dtype=np.uint8)
    pi_locs = STATE["pi_s"]
    po_locs = STATE["po_s"]
    stimulus = STATE["stimulus"]
    cycles = STATE["cycles"]
    outputs = np.zeros((cycles, len(po_locs)), dtype=np.uint8)
    for cycle in range(cycles):
        simulator.s[0, pi_locs, 0, 0] = stimulus[cycle]
        simulator.s_to_c()
        simulator.c_prop(fault_line=fault_line, fault_mask=mask, fault_model=fault.value)
        simulator.c_to_s()
        # the simulator clocks every flop in every cycle, so a stuck clock pin is kept here as a held state
        if hold is not None:
            simulator.s[1, hold, 0, 0] = (simulator.s[1, hold, 0, 0] & ~FAULTY) | (simulator.s[0, hold, 0, 0] & FAULTY)
        outputs[cycle] = simulator.s[1, po_locs, 0, 0]
        simulator.s_ppo_to_ppi()
    return slot, index, site, outputs, "", time.time() - started


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlists", required=True)
    parser.add_argument("--traces", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=600, help="first cycles of the trace, 0 for all")
    parser.add_argument("--pick", action="append", default=[], help="regular expression on CELL/PIN/VALUE")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    started = time.time()
    problems = []

    # one reading of the netlist for both simulators
    circuit, rams, pins = netlist.load(os.path.join(args.netlists, f"{PART}.v"), args.cells)
    if rams:
        raise SystemExit(f"{PART} holds memories, which the check does not model")
    part = engine.Part(PART, circuit, rams, pins)
    paths = run.module_paths(os.path.join(args.netlists, f"{PART}_hier.v"), PART)
    faults = run.fault_list(part, paths)
    flops = flop_kinds(args.cells)
    classes = [fault_class(fault, circuit.lines[fault.key[1]], flops) for fault in faults]
    chosen, shortfall = draw(faults, classes, args.pick, args.seed)
    problems += shortfall
    if not chosen:
        raise SystemExit("no fault was drawn")

    trace = run.Trace(os.path.join(args.traces, f"{PART}.trace"))
    cycles = min(args.cycles, trace.cycles) if args.cycles else trace.cycles
    matrix = run.input_matrix(part, trace)[:cycles]
    log(f"{PART}: {len(faults)} faults, {len(chosen)} drawn, {cycles} of {trace.cycles} cycles")

    # engine machines of all drawn faults in one run
    step = time.time()
    engine_out = engine_outputs(part, matrix, faults, chosen, cycles)
    engine_time = time.time() - step
    golden = engine_slot(engine_out, 0)
    reset = trace.values["rst_ni"]
    wrong = 0
    for position, bit_name in enumerate(part.po_names):
        port, bit = run.port_of(bit_name)
        for cycle in range(cycles):
            if reset[cycle] == 1 and (trace.known[port][cycle] >> bit) & 1:
                wrong += (trace.values[port][cycle] >> bit) & 1 != golden[cycle, position]
    if wrong:
        problems.append(f"the fault-free engine differs from the trace in {wrong} known output bits")

    # the simulator schedules a fork only once every branch is reached from an output, so an unread net would
    # drop its whole fan-in cone; each unread net gets an output of its own in the simulator alone
    unread = [node for node in circuit.forks.values() if not any(out is not None for out in node.outs)]
    for number, fork in enumerate(unread):
        observer = Node(circuit, f"crosscheck_unread_{number}", "output")
        circuit.io_nodes.append(observer)
        Line(circuit, fork, observer)

    # kyupy simulators with the ports in the engine's order
    step = time.time()
    stem_sim = LogicSim(circuit, sims=2, m=2, strip_forks=True)
    fork_sim = LogicSim(circuit, sims=2, m=2)
    s_index = {node: position for position, node in enumerate(circuit.s_nodes)}
    io_index = {node.name: position for position, node in enumerate(circuit.io_nodes)}
    pi_s = np.array([io_index[name] for name in part.pi_names], dtype=np.int64)
    po_s = np.array([io_index[name] for name in part.po_names], dtype=np.int64)
    missing = set(po_s) - set(stem_sim.po_s_locs)
    if missing:
        raise SystemExit(f"{len(missing)} outputs of the engine are not outputs of the simulator")
    sims = {}
    for name, simulator in (("stem", stem_sim), ("fork", fork_sim)):
        # compiled once here rather than in every process
        simulator.c_prop()
        sims[name] = (simulator, set(simulator.ops[:, 1].tolist()))
    STATE.update(faults=faults, circuit=circuit, sims=sims, s_index=s_index, pi_s=pi_s, po_s=po_s,
                 stimulus=(matrix * 255).astype(np.uint8), cycles=cycles)
    log(f"simulator set up in {time.time() - step:.0f} s with {len(unread)} unread nets as outputs, "
        f"engine run {engine_time:.0f} s")

    # kyupy run of each fault, compared with its engine machine
    lines = []
    changing = 0
    kyupy_times = []
    jobs = [(slot, index) for slot, (index, _) in enumerate(chosen, 1)]
    context = multiprocessing.get_context("fork")
    with context.Pool(args.jobs) as pool:
        for slot, index, site, outputs, error, elapsed in pool.imap_unordered(simulate, jobs):
            fault = faults[index]
            name = f"{fault.cell}/{fault.pin} stuck-at-{fault.value}"
            kind = chosen[slot - 1][1]
            if outputs is None:
                problems.append(f"{name}: {error}")
                lines.append(f"FAIL {kind}: {name}, {error}")
                log(lines[-1])
                continue
            kyupy_times.append(elapsed)
            reference = outputs & np.uint8(1)
            faulty = (outputs >> np.uint8(1)) & np.uint8(1)
            clean_differs = np.flatnonzero((reference != golden).any(axis=1))
            differs = np.flatnonzero((faulty != engine_slot(engine_out, slot)).any(axis=1))
            effect = np.flatnonzero((faulty != reference).any(axis=1))
            changing += bool(len(effect))
            verdict = "ok" if not len(differs) and not len(clean_differs) else "FAIL"
            text = f"{verdict} {kind}: {name} ({site}), outputs changed in {len(effect)} cycles"
            if len(effect):
                text += f" from cycle {effect[0]}"
            if len(differs):
                text += f", engine differs in {len(differs)} cycles from cycle {differs[0]}"
                problems.append(f"{name}: the engine differs from the simulator")
            if len(clean_differs):
                text += f", fault-free slot differs in {len(clean_differs)} cycles from cycle {clean_differs[0]}"
                problems.append(f"{name}: the fault-free machines differ")
            lines.append(text + f", {elapsed:.0f} s")
            log(lines[-1])

    per_fault = sum(kyupy_times) / len(kyupy_times) if kyupy_times else 0.0
    summary = [f"netlist: {PART}, {len(faults)} faults in the list, seed {args.seed}",
               f"cycles compared: {cycles} of {trace.cycles}",
               f"faults compared: {len(kyupy_times)} of {len(chosen)}, {changing} of them change an output",
               f"simulator time: {per_fault:.1f} s per fault, {1000 * per_fault / cycles:.1f} ms per cycle, "
               f"{per_fault * trace.cycles / cycles / 60:.0f} min per fault for the whole trace",
               f"time: {time.time() - started:.0f} s in all on {args.jobs} processes"]
    summary.append(f"result: {'FAIL' if problems else 'PASS'}")
    report = "\n".join(summary + sorted(lines) + [f"problem: {problem}" for problem in problems]) + "\n"
    with open(os.path.join(args.out, "crosscheck.txt"), "w") as handle:
        handle.write(report)
    print(report, end="")
    if problems:
        sys.exit(1)


if __name__ == "__main__":
    main()
