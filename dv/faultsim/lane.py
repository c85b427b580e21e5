#!/usr/bin/env python3
"""Stuck-at campaign of one requantization lane with its checker, on operands checked against the
requantization model."""

import argparse
import filecmp
import multiprocessing
import os
import random
import re
import shlex
import subprocess
import sys
import time
from collections import Counter, defaultdict
from contextlib import nullcontext

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import engine  # noqa: E402
import netlist  # noqa: E402
import requant  # noqa: E402
from run import expand, fault_list, module_paths, port_of, unpack  # noqa: E402

RESET_CYCLES = 4
QUARTER_HIGH = 1
SEGMENT = 500
FLUSH = 16


def log(message):
    print(message, flush=True)


def step(name, command, log_path, timeout=None):
    started = time.time()
    with open(log_path, "w") as handle:
        handle.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            sys.exit(f"FAIL: {name} timed out after {timeout} s, see {log_path}")
    if result.returncode != 0:
        with open(log_path, errors="replace") as handle:
            sys.stdout.write("".join(handle.readlines()[-20:]))
        sys.exit(f"FAIL: {name} exited with {result.returncode}, see {log_path}")
    elapsed = time.time() - started
    log(f"step {name}: {elapsed:.0f} s")
    return elapsed


# stimulus
class Stimulus:
    """Cycles of the run: the value entering the lane in each cycle (or none) and the ReLU setting."""

    def __init__(self, values, seed):
        rng = random.Random(seed + 1)
        self.values = values
        self.entry = []
        self.relu = []
        for _ in range(RESET_CYCLES):
            self.entry.append(None)
            self.relu.append(0)

        # pixels arrive as pairs of values (the two halves), with gaps between pixels; ReLU changes
        # only on an empty pipeline, as a layer setting does
        for start in range(0, len(values), SEGMENT):
            relu = (start // SEGMENT) % 2
            for index in range(start, min(start + SEGMENT, len(values))):
                self.entry.append(index)
                self.relu.append(relu)
                if index % 2 == 1:
                    gap = rng.choice((0, 0, 0, 1, 1, 2, 3, 5))
                    self.entry += [None] * gap
                    self.relu += [relu] * gap
            self.entry += [None] * FLUSH
            self.relu += [relu] * FLUSH
        self.cycles = len(self.entry)
        self.cycle_of = {index: cycle for cycle, index in enumerate(self.entry) if index is not None}
        self.expected = [requant.requantize(operands.acc, operands.bias, operands.mult, operands.shift,
                                            self.relu[self.cycle_of[index]])
                         for index, operands in enumerate(values)]
        self.seed = seed


def drive_lane(stimulus):
    """Ports of mnt_out_lane, cycle by cycle. Operand ports carry random words between values, so a
    stage that loads when it should hold takes a wrong value."""
    ports = defaultdict(list)
    filler = random.Random(stimulus.seed + 2)
    stages = 9
    for cycle in range(stimulus.cycles):
        index = stimulus.entry[cycle]
        enables = 0
        for stage in range(stages):
            back = cycle - stage
            if back >= 0 and stimulus.entry[back] is not None:
                enables |= 1 << stage
        ports["stage_en_i"].append(enables)
        ports["relu_i"].append(stimulus.relu[cycle])
        if index is None:
            operands = (filler.getrandbits(32), filler.getrandbits(32), filler.getrandbits(32),
                        filler.getrandbits(6))
        else:
            value = stimulus.values[index]
            operands = (value.acc, value.bias, value.mult, value.shift)
        for name, word, width in zip(("acc_i", "bias_i", "mult_i", "shift_i"), operands, (32, 32, 32, 6)):
            ports[name].append(word & ((1 << width) - 1))
    return ports


def residue(value, k):
    """value modulo 2^k - 1, as the lane check forms it from the bits of the value."""
    return value % ((1 << k) - 1)


def drive_checked_lane(stimulus, k):
    """Ports of mnt_out_qlane: those of the lane, the operand codes formed as the output stage forms
    them (the residue of the value plus the residue of its tag), the tag and the pixel's lowest bit."""
    ports = drive_lane(stimulus)
    rng = random.Random(stimulus.seed + 3)
    modulus = (1 << k) - 1
    kgroup = 0
    for cycle in range(stimulus.cycles):
        index = stimulus.entry[cycle]
        if index is None:
            for name in ("acc_code_i", "bias_code_i", "mult_code_i", "shift_code_i"):
                ports[name].append(rng.getrandbits(k))
            ports["tag_i"].append(rng.getrandbits(4))
            ports["pixel_i"].append(rng.getrandbits(1))
            continue
        pixel, half = divmod(index, 2)
        if pixel % 16 == 0 and half == 0:
            kgroup = rng.getrandbits(2)
        tag = (kgroup << 2) | (half << 1) | QUARTER_HIGH
        acc_tag = tag & 3
        operands = [ports[name][cycle] for name in ("acc_i", "bias_i", "mult_i", "shift_i")]
        ports["acc_code_i"].append((residue(operands[0], k) + residue(acc_tag, k)) % modulus)
        for name, word in zip(("bias_code_i", "mult_code_i", "shift_code_i"), operands[1:]):
            ports[name].append((residue(word, k) + residue(tag, k)) % modulus)
        ports["tag_i"].append(tag)
        ports["pixel_i"].append(pixel & 1)
    return ports


def checked_lane_id(index):
    """{pixel, half} of a value, which the output stage compares with a count of its own."""
    pixel, half = divmod(index, 2)
    return ((pixel & 1) << 1) | half


class Harness:
    """How a top is driven and observed: its modulus parameter, the output byte and the check flag
    with their cycles after a value enters."""

    def __init__(self, drive, byte, byte_latency, flag=None, flag_latency=None, modulus=None, ident=None,
                 ident_of=None):
        self.drive = drive
        self.byte = byte
        self.byte_latency = byte_latency
        self.flag = flag
        self.flag_latency = flag_latency
        self.modulus = modulus
        self.ident = ident
        self.ident_of = ident_of


HARNESSES = {
    "mnt_out_lane": Harness(lambda stimulus, k: drive_lane(stimulus), "byte_o", 9),
    "mnt_out_qlane": Harness(drive_checked_lane, "byte_o", 9, flag="bad_o", flag_latency=9, modulus="K",
                             ident="id_o", ident_of=checked_lane_id),
}


def input_matrix(part, ports, cycles):
    matrix = np.zeros((cycles, len(part.pi_names)), dtype=np.uint8)
    for index, name in enumerate(part.pi_names):
        port, bit = port_of(name)
        if port == "clk_i":
            continue
        if port not in ports:
            raise SystemExit(f"FAIL: input {port} of {part.name} is not driven by the harness")
        matrix[:, index] = [(value >> bit) & 1 for value in ports[port]]
    return matrix


# where a fault sits: the registers and ports before and after its cell
def register_name(node):
    name = node.name if node.kind in ("input", "output") else node.name.split("$")[0]
    return re.sub(r"\[\d+\]", "", name)


class Cones:
    """Registers and ports that reach a line, and those that it reaches, without crossing a register."""

    def __init__(self, circuit):
        self.circuit = circuit
        self.memo = {}

    def ends(self, line, forward):
        key = (line.index, forward)
        if key in self.memo:
            return self.memo[key]
        node = line.reader if forward else line.driver
        if node.kind in ("input", "output") or "dff" in node.kind.lower():
            found = frozenset((register_name(node),))
        else:
            found = frozenset()
            for other in (node.outs if forward else node.ins):
                if other is not None:
                    found |= self.ends(other, forward)
        self.memo[key] = found
        return found

    def place(self, fault, line):
        node = self.circuit.cells.get(fault.cell)
        if node is not None and "dff" in node.kind.lower():
            if fault.pin.startswith("Q"):
                before, after = {register_name(node)}, self.ends(line, True)
            else:
                before, after = self.ends(line, False), {register_name(node)}
        else:
            before, after = self.ends(line, False), self.ends(line, True)
        return " ".join(sorted(before)), " ".join(sorted(after))


# fault simulation of one batch
STATE = {}


def simulate_batch(batch):
    part = STATE["part"]
    faults = STATE["faults"]
    matrix = STATE["matrix"]
    events = STATE["events"]
    golden = STATE["golden"]
    byte_bits = STATE["byte_bits"]
    flag_bit = STATE["flag_bit"]
    ident_bits = STATE["ident_bits"]
    idents = STATE["idents"]
    slots = len(batch)
    words = (slots + 63) // 64

    machine = engine.Machine(part, words)
    machine.set_faults(engine.fault_masks([(slot, faults[index]) for slot, index in enumerate(batch)], words))

    wrong = np.zeros(slots, dtype=np.int32)
    flagged_wrong = np.zeros(slots, dtype=np.int32)
    raised_wrong = np.zeros(slots, dtype=np.int32)
    false_flags = np.zeros(slots, dtype=np.int32)
    first_wrong = np.full(slots, -1, dtype=np.int32)
    first_flagged = np.zeros(slots, dtype=np.int8)
    first_missed = np.full(slots, -1, dtype=np.int32)
    missed_byte = np.zeros(slots, dtype=np.int32)
    pending = {}
    for cycle in range(matrix.shape[0]):
        out = machine.step(expand(matrix[cycle], words))
        for kind, index in events.get(cycle, ()):
            if kind == "byte":
                bits = out[byte_bits]
                reference = golden[index]
                value = np.zeros(slots, dtype=np.int32)
                for position, row in enumerate(bits):
                    value |= unpack(row)[:slots].astype(np.int32) << position
                record = pending.setdefault(index, {})
                record["wrong"] = (value != reference).astype(np.int8)
                record["byte"] = value
            else:
                record = pending.setdefault(index, {})
                record["raised"] = unpack(out[flag_bit])[:slots]
                record["flag"] = record["raised"].copy()
                if ident_bits:
                    ident = np.zeros(slots, dtype=np.int32)
                    for position, bit in enumerate(ident_bits):
                        ident |= unpack(out[bit])[:slots].astype(np.int32) << position
                    record["flag"] |= (ident != idents[index]).astype(np.int8)
            if len(record) < (4 if flag_bit is not None else 2):
                continue
            del pending[index]
            differs = record["wrong"]
            raised = record.get("flag", np.zeros(slots, dtype=np.int8))
            wrong += differs
            flagged_wrong += differs & raised
            raised_wrong += differs & record.get("raised", np.zeros(slots, dtype=np.int8))
            false_flags += raised & (1 - differs)
            new = (differs == 1) & (first_wrong < 0)
            first_wrong[new] = index
            first_flagged[new] = raised[new]
            missed = (differs == 1) & (raised == 0) & (first_missed < 0)
            first_missed[missed] = index
            missed_byte[missed] = record["byte"][missed]
    if pending:
        raise SystemExit(f"FAIL: {len(pending)} values were not observed within the run")
    return (batch, wrong, flagged_wrong, false_flags, first_wrong, first_flagged, first_missed, missed_byte,
            raised_wrong)


def register_bits(part):
    """Register name and bit of every flip-flop, from cell names such as u_lane.fine_s8[12]$_DFFE_PP_."""
    found = []
    for node in part.flop_nodes:
        match = re.match(r"^(.*?)(?:\[(\d+)\])?$", node.name.split("$")[0])
        found.append((match.group(1), int(match.group(2) or 0)))
    return found


def trace_picks(part, faults, picked, results, stimulus, matrix):
    """For each picked fault, the register bits that differ from the fault-free run while its first
    unflagged value passes through the lane. The bits are given as a mask, because a flip-flop whose
    cell has only an inverted output may hold the complement of its register."""
    names = register_bits(part)
    for index in picked:
        fault = faults[index]
        value = results[index][5]
        log(f"{fault.cell}/{fault.pin} stuck-at-{fault.value}: "
            + ("no unflagged value" if value < 0 else f"first unflagged value {value}"))
        if value < 0:
            continue
        entry = stimulus.cycle_of[value]
        reference = engine.Machine(part, 1)
        machine = engine.Machine(part, 1)
        and_mask = np.array([engine.ALL if fault.value else np.uint64(0)], dtype=np.uint64)
        or_mask = np.array([engine.ALL if fault.value else np.uint64(0)], dtype=np.uint64)
        machine.set_faults([(site, and_mask, or_mask) for site in fault.sites])
        for cycle in range(entry + 10):
            reference.step(expand(matrix[cycle], 1))
            machine.step(expand(matrix[cycle], 1))
            if cycle < entry:
                continue
            good = defaultdict(int)
            bad = defaultdict(int)
            for flop, (name, bit) in enumerate(names):
                good[name] |= int(reference.state[flop, 0] & np.uint64(1)) << bit
                bad[name] |= int(machine.state[flop, 0] & np.uint64(1)) << bit
            differ = [name for name in good if good[name] != bad[name]]
            if differ:
                log(f"  after cycle {cycle - entry} of the value: "
                    + ", ".join(f"{name} bits {good[name] ^ bad[name]:#x}" for name in sorted(differ)))


def campaign(args, modulus, harness, stimulus, folder):
    started = time.time()
    os.makedirs(folder, exist_ok=True)
    netlists = os.path.join(folder, "synth")
    parameters = [f"{harness.modulus}={modulus}"] if harness.modulus else []
    synth_time = step(f"synthesis of {args.top}" + (f" with k = {modulus}" if parameters else ""),
                      shlex.split(args.synth) + [args.synth_script, args.top, "-", netlists] + parameters,
                      os.path.join(folder, "synth.log"), timeout=1800)

    circuit, rams, pins = netlist.load(os.path.join(netlists, f"{args.top}.v"), args.cells)
    if rams:
        raise SystemExit(f"FAIL: {args.top} holds memories, which this campaign does not model")
    part = engine.Part(args.top, circuit, rams, pins)
    paths = module_paths(os.path.join(netlists, f"{args.top}_hier.v"), args.top)
    faults = fault_list(part, paths)
    cells = len({pin[0] for pin in pins})
    log(f"{args.top}: {cells} cells, {len(pins)} cell pins, {len(part.codes)} operations, "
        f"{len(part.flop_nodes)} flip-flops, {len(faults)} faults")

    ports = harness.drive(stimulus, modulus)
    matrix = input_matrix(part, ports, stimulus.cycles)
    byte_bits = part.port_bits("out", harness.byte)
    if len(byte_bits) != 8:
        raise SystemExit(f"FAIL: {args.top} has no 8-bit output {harness.byte}")
    flag_bit = None
    if harness.flag:
        found = part.port_bits("out", harness.flag)
        if len(found) != 1:
            raise SystemExit(f"FAIL: {args.top} has no 1-bit output {harness.flag}")
        flag_bit = found[0]
    ident_bits = []
    idents = None
    if harness.ident:
        ident_bits = part.port_bits("out", harness.ident)
        if not ident_bits:
            raise SystemExit(f"FAIL: {args.top} has no output {harness.ident}")
        idents = np.array([harness.ident_of(index) for index in range(len(stimulus.values))], dtype=np.int32)
    events = defaultdict(list)
    for index, cycle in stimulus.cycle_of.items():
        events[cycle + harness.byte_latency].append(("byte", index))
        if flag_bit is not None:
            events[cycle + harness.flag_latency].append(("flag", index))
    if max(events) >= stimulus.cycles:
        raise SystemExit("FAIL: the run ends before the last value leaves the lane")

    # the fault-free netlist must give the model's byte and no flag for every value
    machine = engine.Machine(part, 1)
    golden = np.zeros(len(stimulus.values), dtype=np.int32)
    bad_bytes = []
    raised = []
    for cycle in range(stimulus.cycles):
        out = machine.step(expand(matrix[cycle], 1))
        for kind, index in events.get(cycle, ()):
            if kind == "byte":
                value = sum(int(out[bit, 0] & np.uint64(1)) << position for position, bit in enumerate(byte_bits))
                golden[index] = value
                if value != stimulus.expected[index]:
                    bad_bytes.append((index, value))
            else:
                ident = sum(int(out[bit, 0] & np.uint64(1)) << position for position, bit in enumerate(ident_bits))
                if out[flag_bit, 0] & np.uint64(1) or (ident_bits and ident != idents[index]):
                    raised.append(index)
    problems = []
    for index, value in bad_bytes[:10]:
        operands = stimulus.values[index]
        log(f"  value {index} ({operands.kind}): acc {operands.acc} bias {operands.bias} mult {operands.mult} "
            f"shift {operands.shift} relu {stimulus.relu[stimulus.cycle_of[index]]}: model "
            f"{stimulus.expected[index]:#04x}, netlist {value:#04x}")
    if bad_bytes:
        problems.append(f"the fault-free netlist differs from the model on {len(bad_bytes)} values")
    if raised:
        problems.append(f"the fault-free netlist raises the flag or gives a wrong id on {len(raised)} values, "
                        f"the first {raised[0]}")
    if problems:
        for problem in problems:
            log(f"FAIL: {problem}")
        sys.exit(1)
    log(f"fault-free run: {len(stimulus.values)} values in {stimulus.cycles} cycles, every byte equals the model"
        + (", no flag" if flag_bit is not None else ""))

    chosen = sorted(range(len(faults)), key=lambda index: faults[index].key)
    if args.pick:
        pattern = re.compile(args.pick)
        chosen = [index for index in chosen
                  if pattern.search(f"{faults[index].cell}/{faults[index].pin}/{faults[index].value}")]
        log(f"{len(chosen)} faults picked")
    batches = [chosen[start:start + args.batch] for start in range(0, len(chosen), args.batch)]
    STATE.update(part=part, faults=faults, matrix=matrix, events=events, golden=golden, byte_bits=byte_bits,
                 flag_bit=flag_bit, ident_bits=ident_bits, idents=idents)
    sim_started = time.time()
    results = {}
    context = multiprocessing.get_context("fork")
    with context.Pool(args.jobs) if args.jobs > 1 else nullcontext() as pool:
        runs = pool.imap_unordered(simulate_batch, batches) if pool else map(simulate_batch, batches)
        for done, (batch, *figures) in enumerate(runs, 1):
            for slot, index in enumerate(batch):
                results[index] = tuple(int(figure[slot]) for figure in figures)
            log(f"  batch {done}/{len(batches)}, {time.time() - sim_started:.0f} s")
    sim_time = time.time() - sim_started
    if args.pick:
        trace_picks(part, faults, chosen, results, stimulus, matrix)
        return None

    # figures
    changing = [index for index in chosen if results[index][0]]
    flagged = [index for index in changing if results[index][1] == results[index][0]]
    first = [index for index in changing if results[index][4]]
    missed = [index for index in changing if results[index][1] < results[index][0]]
    by_flag = [index for index in changing if results[index][7] == results[index][0]]
    never = [index for index in changing if results[index][1] == 0]
    alarms = [index for index in chosen if results[index][2]]
    alarms_only = [index for index in alarms if not results[index][0]]
    share = 100.0 * len(flagged) / len(changing) if changing else 0.0
    first_share = 100.0 * len(first) / len(changing) if changing else 0.0
    lines = [
        f"netlist: {args.top}" + (f" with k = {modulus} (m = {(1 << modulus) - 1})" if parameters else
                                  ", no checker"),
        f"cells: {cells}, cell pins: {len(pins)}, flip-flops: {len(part.flop_nodes)}",
        f"stimulus: {len(stimulus.values)} values in {stimulus.cycles} cycles, seed {args.seed}, "
        + ", ".join(f"{count} {kind}" for kind, count in sorted(Counter(v.kind for v in stimulus.values).items())),
        f"faults in the list: {len(faults)}",
        f"faults that change a byte: {len(changing)}",
        f"flagged at every wrong byte: {len(flagged)} ({share:.2f} %)",
        f"flagged at the first wrong byte: {len(first)} ({first_share:.2f} %)",
        f"flagged at every wrong byte by {harness.flag or 'the flag'} alone, without the id compare: {len(by_flag)}",
        f"faults with a wrong byte left unflagged: {len(missed)}",
        f"faults never flagged at any of their wrong bytes: {len(never)}",
        f"faults that raise the flag on a right byte: {len(alarms)}, {len(alarms_only)} of them change no byte",
        f"time: synthesis {synth_time:.0f} s, fault simulation {sim_time:.0f} s on {args.jobs} processes, "
        f"{time.time() - started:.0f} s in all",
    ]

    # undetected faults by the registers before and after them
    sys.setrecursionlimit(max(sys.getrecursionlimit(), 100000))
    cones = Cones(circuit)
    line_of = {(pin[0], pin[1]): pin[4] for pin in pins}
    classes = defaultdict(list)
    for index in missed:
        fault = faults[index]
        classes[(fault.instance or args.top,) + cones.place(fault, line_of[(fault.cell, fault.pin)])].append(index)
    lines.append(f"undetected classes: {len(classes)}")
    for (instance, before, after), members in sorted(classes.items(), key=lambda item: -len(item[1])):
        lines.append(f"  {instance}: {len(members)} faults, from {before or '-'} to {after or '-'}")
        for index in members[:4]:
            fault = faults[index]
            count, flagged_count, _, _, _, missed_index, missed_value, _ = results[index]
            operands = stimulus.values[missed_index]
            lines.append(f"    {fault.cell}/{fault.pin} stuck-at-{fault.value} net {fault.net or '-'}: "
                         f"{count} wrong bytes, {flagged_count} flagged; first unflagged value {missed_index} "
                         f"({operands.kind}, acc {operands.acc} bias {operands.bias} mult {operands.mult} "
                         f"shift {operands.shift} relu {stimulus.relu[stimulus.cycle_of[missed_index]]}) "
                         f"gives {missed_value:#04x} for {stimulus.expected[missed_index]:#04x}")
        if len(members) > 4:
            lines.append(f"    and {len(members) - 4} more")

    # faults that change no byte, which the stimulus does not reach or no input can reach
    quiet = defaultdict(int)
    for index in chosen:
        if not results[index][0]:
            fault = faults[index]
            quiet[(fault.instance or args.top,) + cones.place(fault, line_of[(fault.cell, fault.pin)])] += 1
    lines.append(f"faults that change no byte: {len(chosen) - len(changing)} in {len(quiet)} classes")
    for (instance, before, after), count in sorted(quiet.items(), key=lambda item: -item[1]):
        lines.append(f"  {instance}: {count} faults, from {before or '-'} to {after or '-'}")
    report = "\n".join(lines) + "\n"
    with open(os.path.join(folder, "report.txt"), "w") as handle:
        handle.write(report)
    with open(os.path.join(folder, "faults.tsv"), "w") as handle:
        handle.write("module\tinstance\tcell\tpin\tnet\tvalue\twrong_bytes\tflagged\tfalse_flags\t"
                     "first_flagged\tflag_alone\n")
        for index in chosen:
            fault = faults[index]
            count, flagged_count, alarm_count, _, first_raised, _, _, raised_count = results[index]
            handle.write(f"{fault.module}\t{fault.instance}\t{fault.cell}\t{fault.pin}\t{fault.net}\t{fault.value}\t"
                         f"{count}\t{flagged_count}\t{alarm_count}\t{first_raised}\t{raised_count}\n")
    print(report, end="", flush=True)
    return {"modulus": modulus if parameters else None, "faults": len(faults), "changing": len(changing),
            "flagged": len(flagged), "first": len(first), "alarms": len(alarms), "never": len(never),
            "seconds": time.time() - started, "cells": cells}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--synth", required=True, help="synthesis command")
    parser.add_argument("--synth-script", required=True)
    parser.add_argument("--lib-dir", required=True)
    parser.add_argument("--top", default="mnt_out_lane")
    parser.add_argument("--moduli", default="2 4 8", help="k of each run, the modulus is 2^k - 1")
    parser.add_argument("--values", type=int, default=3000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--batch", type=int, default=1024)
    parser.add_argument("--pick", default="", help="regular expression on CELL/PIN/VALUE: those faults alone, "
                        "with the registers that differ at the first unflagged value")
    args = parser.parse_args()
    if args.top not in HARNESSES:
        sys.exit(f"FAIL: no harness for {args.top}, only for {' '.join(sorted(HARNESSES))}")
    harness = HARNESSES[args.top]
    os.makedirs(args.build, exist_ok=True)
    started = time.time()

    # the committed cell table must be what the Liberty files give
    args.cells = os.path.join(HERE, "asap7_cells.txt")
    fresh = os.path.join(args.build, "asap7_cells.txt")
    step("cell table", [sys.executable, os.path.join(HERE, "make_cells.py"), "--lib-dir", args.lib_dir,
                        "--out", fresh], os.path.join(args.build, "cells.log"))
    if not filecmp.cmp(args.cells, fresh, shallow=False):
        sys.exit(f"FAIL: {args.cells} differs from the table made from the Liberty files ({fresh})")

    stimulus = Stimulus(requant.patterns(args.values, args.seed), args.seed)
    moduli = [int(word) for word in args.moduli.split()] if harness.modulus else [None]
    summary = []
    for modulus in moduli:
        folder = os.path.join(args.build, f"k{modulus}" if modulus else "plain")
        row = campaign(args, modulus, harness, stimulus, folder)
        if row is None:
            continue
        summary.append(row)
    if args.pick:
        return

    lines = ["k\tm\tcells\tfaults\tchange a byte\tflagged at every wrong byte\tshare\tfirst wrong byte flagged\t"
             "never flagged\tseconds"]
    for row in summary:
        share = 100.0 * row["flagged"] / row["changing"] if row["changing"] else 0.0
        first = 100.0 * row["first"] / row["changing"] if row["changing"] else 0.0
        modulus = row["modulus"]
        lines.append(f"{modulus or '-'}\t{(1 << modulus) - 1 if modulus else '-'}\t{row['cells']}\t{row['faults']}\t"
                     f"{row['changing']}\t{row['flagged']}\t{share:.2f} %\t{first:.2f} %\t{row['never']}\t"
                     f"{row['seconds']:.0f}")
    table = "\n".join(lines) + "\n"
    with open(os.path.join(args.build, "summary.tsv"), "w") as handle:
        handle.write(table)
    log(table.rstrip())
    log(f"step lane campaign: {time.time() - started:.0f} s")
    if not all(row["changing"] for row in summary):
        sys.exit("FAIL: a run has no fault that changes a byte")


if __name__ == "__main__":
    main()
