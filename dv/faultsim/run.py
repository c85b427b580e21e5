#!/usr/bin/env python3
"""Stuck-at fault simulation of the array and the accumulator over recorded layer stimulus."""

import argparse
import math
import multiprocessing
import os
import random
import re
import sys
import time
from collections import Counter, defaultdict
from contextlib import nullcontext

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import engine  # noqa: E402
import netlist  # noqa: E402

KIND_NAMES = ["CLEAN", "CORRECTED", "ROW_CHECK", "COL_CHECK", "UNCORR", "CHECKER", "TIMEOUT", "7"]
DRAIN_LATENCY = 2
PARTS = ("mnt_array", "mnt_acc")


def log(message):
    print(message, flush=True)


# recorded stimulus
class Trace:
    def __init__(self, path):
        with open(path) as handle:
            header = handle.readline()
            if not header.startswith("# "):
                raise SystemExit(f"{path}: no header line")
            self.ports = []
            for field in header[2:].split():
                direction, name, width = field.split(":")
                self.ports.append((direction, name, int(width)))
            rows = [line.split() for line in handle]
        self.cycles = len(rows)
        self.values = {}
        self.known = {}
        for column, (_, name, width) in enumerate(self.ports):
            values = []
            known = []
            for number, row in enumerate(rows):
                if len(row) != len(self.ports):
                    raise SystemExit(f"{path}: line {number + 2} has {len(row)} fields, expected {len(self.ports)}")
                text = row[column]
                digits = (width + 3) // 4
                text = text.rjust(digits, "0")
                value = 0
                mask = 0
                for digit in text:
                    value <<= 4
                    mask <<= 4
                    if digit in "xXzZ":
                        continue
                    value |= int(digit, 16)
                    mask |= 0xF
                values.append(value & ((1 << width) - 1))
                known.append(mask & ((1 << width) - 1))
            self.values[name] = values
            self.known[name] = known

    def bit(self, name, bit, cycle):
        return (self.values[name][cycle] >> bit) & 1


def port_of(bit_name):
    match = re.match(r"^(\w+)\[(\d+)\]$", bit_name)
    return (match.group(1), int(match.group(2))) if match else (bit_name, 0)


def input_matrix(part, trace, skip=()):
    matrix = np.zeros((trace.cycles, len(part.pi_names)), dtype=np.uint8)
    for index, name in enumerate(part.pi_names):
        port, bit = port_of(name)
        if name.startswith("ram") or port in skip:
            continue
        if port not in trace.values:
            raise SystemExit(f"{part.name}: input {port} is not in the trace")
        values = trace.values[port]
        matrix[:, index] = [(value >> bit) & 1 for value in values]
    return matrix


def expand(row, words):
    return (row.astype(np.uint64) * engine.ALL)[:, None] * np.ones(words, dtype=np.uint64)


def module_paths(path, top):
    """Instance path of every kept module, from the hierarchical netlist."""
    with open(path) as handle:
        text = handle.read()
    bodies = {}
    for match in re.finditer(r"^module\s+(\S+?)\s*\((.*?)^endmodule", text, re.M | re.S):
        bodies[match.group(1)] = match.group(2)
    children = defaultdict(list)
    for module, body in bodies.items():
        for match in re.finditer(r"^\s*(\S+)\s+(?:#\(.*?\)\s*)?(\\\S+|\w+)\s*\(", body, re.M | re.S):
            if match.group(1) in bodies:
                children[module].append((match.group(2).lstrip("\\"), match.group(1)))
    paths = {"": top}

    def walk(prefix, module):
        for name, child in children[module]:
            path = f"{prefix}.{name}" if prefix else name
            paths[path] = child
            walk(path, child)

    walk("", top)
    return paths


def split_path(cell):
    depth = 0
    cut = -1
    for index, char in enumerate(cell):
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        elif char == "." and depth == 0:
            cut = index
    return (cell[:cut], cell[cut + 1:]) if cut >= 0 else ("", cell)


def owner(paths, path):
    while path not in paths:
        path = split_path(path)[0]
    return paths[path], path


# fault list
class Fault:
    __slots__ = ("part", "cell", "pin", "kind", "value", "module", "instance", "net", "key", "sites")


def fault_list(part, paths):
    faults = []
    for cell, pin, kind, is_output, line in part.pins:
        path, _ = split_path(cell)
        module, instance = owner(paths, path)
        if is_output:
            net = line.reader.name if line.reader.kind == "__fork__" else cell
            op = part.op_of_line.get(line.index)
            key = ("out", line.index)
            sites = [("out", op)] if op is not None else []
        else:
            net = line.driver.name if line.driver.kind == "__fork__" else ""
            key = ("in", line.index)
            sites = []
            for slot in part.reader_slots(line):
                if slot[0] == "op":
                    sites.append(("in", slot[1], slot[2]))
                elif slot[0] == "flop":
                    sites.append(("d" if slot[2] == 0 else "hold", slot[1]))
        for value in (0, 1):
            fault = Fault()
            fault.part = part.name
            fault.cell = cell
            fault.pin = pin
            fault.kind = kind
            fault.value = value
            fault.module = module
            fault.instance = instance
            fault.net = net
            fault.key = key
            fault.sites = sites
            faults.append(fault)
    return faults


# fault-free replay and what is observed
class Golden:
    pass


def replay(parts, traces, matrices, links):
    array, acc = parts["mnt_array"], parts["mnt_acc"]
    machines = {name: engine.Machine(part, 1) for name, part in parts.items()}
    cycles = traces["mnt_acc"].cycles
    mismatches = []
    outputs = {name: np.zeros((cycles, len(part.po_names)), dtype=np.uint8) for name, part in parts.items()}
    for cycle in range(cycles):
        array_in = expand(matrices["mnt_array"][cycle], 1)
        array_out = machines["mnt_array"].step(array_in)
        acc_in = expand(matrices["mnt_acc"][cycle], 1)
        acc_in[links[0]] = array_out[links[1]]
        acc_out = machines["mnt_acc"].step(acc_in)
        outputs["mnt_array"][cycle] = (array_out[:, 0] & np.uint64(1)).astype(np.uint8)
        outputs["mnt_acc"][cycle] = (acc_out[:, 0] & np.uint64(1)).astype(np.uint8)

    # every known output bit after reset, as recorded
    for name, part in parts.items():
        trace = traces[name]
        reset = trace.values["rst_ni"]
        for index, bit_name in enumerate(part.po_names):
            port, bit = port_of(bit_name)
            if bit_name.startswith("ram"):
                continue
            values = trace.values[port]
            known = trace.known[port]
            for cycle in range(cycles):
                if reset[cycle] != 1 or not (known[cycle] >> bit) & 1:
                    continue
                if ((values[cycle] >> bit) & 1) != outputs[name][cycle, index]:
                    mismatches.append((cycle, name, bit_name, (values[cycle] >> bit) & 1,
                                       int(outputs[name][cycle, index])))
    return outputs, mismatches


def observation(acc, trace, acc_out, lanes):
    golden = Golden()
    cycles = trace.cycles
    golden.data_bits = acc.port_bits("out", "acc_out_rd_data_o")
    golden.valid = acc.port_bits("out", "acc_cmd_vrd_valid_o")[0]
    golden.bank = acc.port_bits("out", "acc_cmd_vrd_bank_o")[0]
    golden.kind = acc.port_bits("out", "acc_cmd_vrd_kind_o")
    # nothing counts while the reset is applied
    live = trace.values["rst_ni"]
    ready = [value & on for value, on in zip(trace.values["cmd_acc_vrd_ready_i"], live)]
    rd_en = [value & on for value, on in zip(trace.values["out_acc_rd_en_i"], live)]
    rd_bank = trace.values["out_acc_rd_bank_i"]

    # tiles in the order of their verdicts
    tiles = []
    verdicts = {0: [], 1: []}
    for cycle in range(cycles):
        if ready[cycle] and acc_out[cycle, golden.valid]:
            bank = int(acc_out[cycle, golden.bank])
            kind = sum(int(acc_out[cycle, bit]) << index for index, bit in enumerate(golden.kind))
            tiles.append({"cycle": cycle, "bank": bank, "kind": kind, "drains": []})
            verdicts[bank].append(len(tiles) - 1)

    # verdicts of a bank are taken by its tiles in order
    golden.bank_tiles = [np.array(verdicts[bank], dtype=np.int64) for bank in (0, 1)]
    golden.bank_cycles = [np.array([tiles[index]["cycle"] for index in verdicts[bank]], dtype=np.int64)
                          for bank in (0, 1)]

    # a drain read belongs to the last tile of its bank with a verdict before it
    golden.drains = []
    for cycle in range(cycles - DRAIN_LATENCY):
        if not rd_en[cycle]:
            continue
        bank = rd_bank[cycle]
        owner_tile = -1
        for index in verdicts[bank]:
            if tiles[index]["cycle"] < cycle:
                owner_tile = index
        if owner_tile < 0:
            raise SystemExit(f"drain read at cycle {cycle} of bank {bank} before any verdict of that bank")
        data = acc_out[cycle + DRAIN_LATENCY, golden.data_bits]
        golden.drains.append((cycle + DRAIN_LATENCY, owner_tile, data))
        tiles[owner_tile]["drains"].append(cycle + DRAIN_LATENCY)
    golden.tiles = tiles
    golden.lanes = lanes
    return golden


def recheck_bad(bits, lanes):
    """Drain re-check of every machine: the data lanes must sum to the checksum lane."""
    raw = np.unpackbits(bits.view(np.uint8).reshape(bits.shape[0], -1), axis=1, bitorder="little")
    weights = (np.uint64(1) << np.arange(32, dtype=np.uint64))
    words = [(raw[lane * 32:(lane + 1) * 32].astype(np.uint64) * weights[:, None]).sum(axis=0)
             for lane in range(lanes + 1)]
    total = np.zeros_like(words[0])
    for lane in range(lanes):
        total = total + words[lane]
    bad = ((total - words[lanes]) & np.uint64(0xFFFFFFFF)) != 0
    return np.packbits(bad, bitorder="little").view(np.uint64)


def tile_bound():
    """The tile bound of the design, from its parameter file."""
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "include", "mnt_params.vh")
    with open(path) as handle:
        found = re.search(r"localparam integer TILE_VERDICT_MAX = (\d+);", handle.read())
    if not found:
        raise SystemExit(f"{path}: no TILE_VERDICT_MAX")
    return int(found.group(1))


# fault simulation of one batch
STATE = {}


def simulate_batch(batch):
    parts = STATE["parts"]
    matrices = STATE["matrices"]
    links = STATE["links"]
    golden = STATE["golden"]
    faults = STATE["faults"]
    words = (len(batch) + 63) // 64
    chained = any(faults[index].part == "mnt_array" for index in batch)

    # one machine per fault, sites grouped by their key
    machines = {}
    for name in PARTS:
        if name == "mnt_array" and not chained:
            continue
        machine = engine.Machine(parts[name], words)
        machine.set_faults(engine.fault_masks(
            [(slot, faults[index]) for slot, index in enumerate(batch) if faults[index].part == name], words))
        machines[name] = machine

    tiles = len(golden.tiles)
    slots = words * 64
    changed = np.zeros((tiles, words), dtype=np.uint64)
    flagged = np.zeros((tiles, words), dtype=np.uint64)
    seen = np.full((tiles, slots), -1, dtype=np.int8)
    taken = np.zeros((2, slots), dtype=np.int64)
    drain_at = {cycle: (tile, data) for cycle, tile, data in golden.drains}
    ready = STATE["ready"]
    kind_bits = golden.kind
    detail = {} if STATE.get("detail") else None
    for cycle in range(STATE["cycles"]):
        acc_in = expand(matrices["mnt_acc"][cycle], words)
        if chained:
            array_out = machines["mnt_array"].step(expand(matrices["mnt_array"][cycle], words))
            acc_in[links[0]] = array_out[links[1]]
        else:
            acc_in[links[0]] = expand(matrices["link"][cycle], words)
        out = machines["mnt_acc"].step(acc_in)

        # each machine's verdicts go to the tiles of their bank in order; a tile whose fault-free
        # verdict came more than the tile bound earlier gets none, because the bound would have
        # ended the layer before this verdict
        if ready[cycle] and out[golden.valid].any():
            valid = unpack(out[golden.valid])
            bank = unpack(out[golden.bank])
            kind = unpack(out[kind_bits[0]]) | (unpack(out[kind_bits[1]]) << 1) | (unpack(out[kind_bits[2]]) << 2)
            for bank_value in (0, 1):
                order = golden.bank_tiles[bank_value]
                hit = np.flatnonzero(valid & (bank == bank_value))
                earliest = np.searchsorted(golden.bank_cycles[bank_value] + STATE["bound"], cycle, side="left")
                position = np.maximum(taken[bank_value, hit], earliest)
                keep = position < len(order)
                hit, position = hit[keep], position[keep]
                seen[order[position], hit] = kind[hit]
                taken[bank_value, hit] = position + 1
        drain = drain_at.get(cycle)
        if drain is not None:
            tile, data = drain
            bits = out[golden.data_bits]
            reference = (data.astype(np.uint64) * engine.ALL)[:, None]
            diff = np.bitwise_or.reduce(bits ^ reference, axis=0)
            if diff.any():
                changed[tile] |= diff
                bad = recheck_bad(bits, golden.lanes) & diff
                flagged[tile] |= bad
                if detail is not None:
                    lanes = golden.lanes + 1
                    differ = unpack_rows(bits ^ reference).reshape(lanes, 32, -1).any(axis=1)
                    failing = unpack(bad)
                    for slot in np.flatnonzero(unpack(diff)):
                        entry = detail.setdefault((int(slot), int(tile)), [0, set(), 0])
                        entry[0] += 1
                        entry[1].update(int(lane) for lane in np.flatnonzero(differ[:, slot]))
                        entry[2] += int(failing[slot])
    nonclean = (seen >= 1) & (seen <= 5)
    for tile in range(tiles):
        flagged[tile] |= np.packbits(nonclean[tile], bitorder="little").view(np.uint64)
    return batch, changed, flagged, seen, detail


def unpack(row):
    return np.unpackbits(row.view(np.uint8), bitorder="little").astype(np.int8)


def unpack_rows(rows):
    return np.unpackbits(rows.view(np.uint8).reshape(rows.shape[0], -1), axis=1, bitorder="little")


def lower_bound(hits, total, z=1.959964):
    """Wilson score lower bound of a share."""
    if total == 0:
        return 0.0
    share = hits / total
    centre = share + z * z / (2 * total)
    spread = z * math.sqrt(share * (1 - share) / total + z * z / (4 * total * total))
    return (centre - spread) / (1 + z * z / total)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlists", required=True)
    parser.add_argument("--traces", required=True)
    parser.add_argument("--cells", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--sample", type=int, default=0, help="faults drawn at random, 0 for all")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--batch", type=int, default=1024)
    parser.add_argument("--target", type=float, default=99.0)
    parser.add_argument("--n", type=int, default=8)
    parser.add_argument("--cycles", type=int, default=0, help="fault simulation of the first cycles only")
    parser.add_argument("--pick", default="", help="regular expression on CELL/PIN/VALUE, with details per tile")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    started = time.time()

    parts = {}
    faults = []
    for name in PARTS:
        circuit, rams, pins = netlist.load(os.path.join(args.netlists, f"{name}.v"), args.cells)
        part = engine.Part(name, circuit, rams, pins)
        parts[name] = part
        paths = module_paths(os.path.join(args.netlists, f"{name}_hier.v"), name)
        faults += fault_list(part, paths)
        log(f"{name}: {len(pins)} cell pins, {len(part.codes)} operations, {len(part.flop_nodes)} flip-flops, "
            f"{len(rams)} memories")
    traces = {name: Trace(os.path.join(args.traces, f"{name}.trace")) for name in PARTS}
    if traces["mnt_array"].cycles != traces["mnt_acc"].cycles:
        raise SystemExit("the two traces differ in length")
    cycles = traces["mnt_acc"].cycles

    # the accumulator's inputs from the array, by port name
    array, acc = parts["mnt_array"], parts["mnt_acc"]
    link_acc = []
    link_array = []
    link_ports = set()
    for index, name in enumerate(acc.pi_names):
        port, bit = port_of(name)
        if port.endswith("_i"):
            source = f"{port[:-2]}_o[{bit}]" if "[" in name else f"{port[:-2]}_o"
            if source in array.po_index:
                link_acc.append(index)
                link_array.append(array.po_index[source])
                link_ports.add(port)
    if not link_acc:
        raise SystemExit("no accumulator input is driven by the array")
    links = (np.array(link_acc), np.array(link_array))
    matrices = {
        "mnt_array": input_matrix(array, traces["mnt_array"]),
        "mnt_acc": input_matrix(acc, traces["mnt_acc"], skip=link_ports),
    }
    log(f"trace: {cycles} cycles, {len(link_acc)} wires from the array to the accumulator")

    # fault-free replay
    step = time.time()
    outputs, mismatches = replay(parts, traces, matrices, links)
    # faults of the accumulator see the fault-free array of the netlist, which the trace shows with X bits
    matrices["link"] = outputs["mnt_array"][:, link_array]
    lanes = args.n
    golden = observation(acc, traces["mnt_acc"], outputs["mnt_acc"], lanes)
    tiles = golden.tiles
    kinds = Counter(KIND_NAMES[tile["kind"]] for tile in tiles)
    drained = sum(1 for tile in tiles if tile["drains"])
    log(f"fault-free replay: {len(mismatches)} output bits differ from the trace, {len(tiles)} verdicts "
        f"({', '.join(f'{count} {kind}' for kind, count in sorted(kinds.items()))}), {drained} tiles drained, "
        f"{len(golden.drains)} drain reads, {time.time() - step:.0f} s")
    problems = []
    if mismatches:
        for cycle, name, bit_name, want, got in mismatches[:20]:
            log(f"  cycle {cycle} {name} {bit_name}: trace {want}, netlist {got}")
        problems.append("the fault-free netlist does not reproduce the trace")
    if not tiles or not golden.drains:
        problems.append("the trace holds no verdict or no drain")
    if any(tile["kind"] != 0 for tile in tiles):
        problems.append("a fault-free verdict is not CLEAN")
    for cycle, tile, data in golden.drains:
        bits = (data.astype(np.uint64) * engine.ALL)[:, None]
        if recheck_bad(bits, lanes)[0] != 0:
            problems.append(f"the fault-free drain at cycle {cycle} fails the re-check")
            break
    if problems:
        for problem in problems:
            log(f"FAIL: {problem}")
        sys.exit(1)

    # faults to simulate
    total_faults = len(faults)
    chosen = list(range(total_faults))
    if args.sample and args.sample < total_faults:
        chosen = sorted(random.Random(args.seed).sample(chosen, args.sample))
    if args.pick:
        pattern = re.compile(args.pick)
        chosen = [index for index in range(total_faults)
                  if pattern.search(f"{faults[index].cell}/{faults[index].pin}/{faults[index].value}")]
        log(f"{len(chosen)} faults picked")
    # machines of one part together, so that accumulator batches skip the array
    chosen.sort(key=lambda index: (faults[index].part != "mnt_acc", faults[index].key))
    batches = [chosen[start:start + args.batch] for start in range(0, len(chosen), args.batch)]
    log(f"fault list: {total_faults} stuck-at faults on {total_faults // 2} cell pins; simulating "
        f"{len(chosen)} in {len(batches)} batches on {args.jobs} processes")

    STATE.update(bound=tile_bound(), detail=bool(args.pick), cycles=args.cycles or cycles, parts=parts, matrices=matrices, links=links, golden=golden, faults=faults,
                 ready=[value & on for value, on in zip(traces["mnt_acc"].values["cmd_acc_vrd_ready_i"],
                                                        traces["mnt_acc"].values["rst_ni"])])
    step = time.time()
    results = {}
    context = multiprocessing.get_context("fork")
    with context.Pool(args.jobs) if args.jobs > 1 else nullcontext() as pool:
        runs = pool.imap_unordered(simulate_batch, batches) if pool else map(simulate_batch, batches)
        for done, (batch, changed, flagged, seen, detail) in enumerate(runs, 1):
            for slot, index in enumerate(batch):
                word, bit = divmod(slot, 64)
                mask = np.uint64(1) << np.uint64(bit)
                tiles_changed = [tile for tile in range(len(tiles)) if changed[tile, word] & mask]
                tiles_missed = [tile for tile in tiles_changed if not flagged[tile, word] & mask]
                verdicts = [KIND_NAMES[seen[tile, slot]] if seen[tile, slot] >= 0 else "none"
                            for tile in tiles_missed]
                results[index] = (tiles_changed, tiles_missed, verdicts)
                if detail is not None:
                    for tile in tiles_missed:
                        pixels, lanes, failing = detail.get((slot, tile), (0, set(), 0))
                        log(f"    {faults[index].cell}/{faults[index].pin} stuck-at-{faults[index].value} tile {tile} "
                            f"(bank {tiles[tile]['bank']}, verdict at cycle {tiles[tile]['cycle']}): {pixels} pixels "
                            f"changed in lanes {sorted(lanes)}, {failing} fail the re-check, verdict "
                            f"{verdicts[tiles_missed.index(tile)]}")
            elapsed = time.time() - step
            relevant = sum(1 for result in results.values() if result[0])
            missed = sum(1 for result in results.values() if result[1])
            log(f"  batch {done}/{len(batches)}, {elapsed:.0f} s: {len(results)} faults, {relevant} change an "
                f"output, {missed} of them not flagged")
    sim_time = time.time() - step

    # figures
    relevant = [index for index in chosen if results[index][0]]
    flagged = [index for index in relevant if not results[index][1]]
    missed = [index for index in relevant if results[index][1]]
    share = 100.0 * len(flagged) / len(relevant) if relevant else 0.0
    sampled = len(chosen) < total_faults and not args.pick
    bound = 100.0 * lower_bound(len(flagged), len(relevant))
    lines = []
    lines.append(f"netlist: mnt_array and mnt_acc at N = {args.n}, memories modelled at their pins")
    lines.append(f"stimulus: {cycles} cycles, {len(tiles)} tiles, {len(golden.drains)} drain reads")
    lines.append(f"faults in the list: {total_faults}")
    if sampled:
        lines.append(f"sample: {len(chosen)} faults drawn uniformly with seed {args.seed}")
    lines.append(f"faults simulated: {len(chosen)}")
    lines.append(f"faults that change an output: {len(relevant)}")
    lines.append(f"flagged: {len(flagged)}")
    verdict = "meets" if share >= args.target else "misses"
    lines.append(f"flagged share: {share:.2f} % ({verdict} the target of {args.target:g} %)")
    if sampled:
        lines.append(f"95 % lower confidence bound of the flagged share (Wilson): {bound:.2f} %")
    by_part = Counter(faults[index].part for index in relevant)
    by_part_flagged = Counter(faults[index].part for index in flagged)
    for name in PARTS:
        if by_part[name]:
            lines.append(f"  {name}: {by_part_flagged[name]} of {by_part[name]} flagged "
                         f"({100.0 * by_part_flagged[name] / by_part[name]:.2f} %)")
    lines.append(f"time: {time.time() - started:.0f} s in all, {sim_time:.0f} s of fault simulation")
    # a permanent fault ends the layer at the first tile it changes if that tile is flagged (twice, with the
    # retry) or gets no verdict (the tile bound), so the first tile tells a silent escape from the rest
    first = Counter()
    for index in missed:
        changed_tiles, missed_tiles, verdicts = results[index]
        head = changed_tiles[0]
        first[verdicts[missed_tiles.index(head)] if head in missed_tiles else "flagged"] += 1
    lines.append(f"undetected faults: {len(missed)}; the first tile they change is "
                 + ", ".join(f"{state} for {count}" for state, count in sorted(first.items())))
    by_module = defaultdict(list)
    for index in missed:
        by_module[faults[index].module].append(index)
    for module in sorted(by_module):
        lines.append(f"  {module}: {len(by_module[module])}")
        for index in by_module[module]:
            fault = faults[index]
            changed_tiles, missed_tiles, verdicts = results[index]
            head = changed_tiles[0]
            state = verdicts[missed_tiles.index(head)] if head in missed_tiles else "flagged"
            lines.append(f"    {fault.instance or fault.part} {fault.cell}/{fault.pin} ({fault.kind}) net {fault.net} "
                         f"stuck-at-{fault.value}: tiles changed {len(changed_tiles)}, first {head} {state}, "
                         f"unflagged {missed_tiles[:6]}{'..' if len(missed_tiles) > 6 else ''}, "
                         f"verdicts {sorted(set(verdicts))}")
    report = "\n".join(lines) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write(report)
    with open(os.path.join(args.out, "faults.tsv"), "w") as handle:
        handle.write("part\tmodule\tinstance\tcell\tpin\tnet\tvalue\ttiles_changed\ttiles_unflagged\n")
        for index in chosen:
            fault = faults[index]
            changed_tiles, missed_tiles, _ = results[index]
            handle.write(f"{fault.part}\t{fault.module}\t{fault.instance}\t{fault.cell}\t{fault.pin}\t{fault.net}\t"
                         f"{fault.value}\t{len(changed_tiles)}\t{len(missed_tiles)}\n")
    print(report, end="")
    if share < args.target:
        sys.exit(1)


if __name__ == "__main__":
    main()
