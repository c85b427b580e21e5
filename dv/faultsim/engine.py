"""Cycle-based two-valued simulation of a flat netlist, one fault machine per bit of a word."""

from collections import defaultdict

import numpy as np
from numba import njit
from kyupy import sim

ALL = np.uint64(0xFFFFFFFFFFFFFFFF)


def fault_masks(slotted, words):
    """Stuck-at faults given as (slot, fault) pairs, one machine per slot, as (site, and, or) masks."""
    grouped = {}
    for slot, fault in slotted:
        entry = grouped.setdefault(fault.key, [fault.sites, np.full(words, ALL, dtype=np.uint64),
                                               np.zeros(words, dtype=np.uint64)])
        word, bit = divmod(slot, 64)
        if fault.value == 0:
            entry[1][word] &= ~(np.uint64(1) << np.uint64(bit))
        else:
            entry[2][word] |= np.uint64(1) << np.uint64(bit)
    return [(site, and_mask, or_mask) for sites, and_mask, or_mask in grouped.values() for site in sites]

# dense codes of the simulator's primitives
CODES = {}
for number, name in enumerate(("BUF1", "INV1", "AND2", "AND3", "AND4", "NAND2", "NAND3", "NAND4", "OR2", "OR3",
                               "OR4", "NOR2", "NOR3", "NOR4", "XOR2", "XOR3", "XOR4", "XNOR2", "XNOR3", "XNOR4",
                               "AO21", "AOI21", "OA21", "OAI21", "AO22", "AOI22", "OA22", "OAI22", "AO211",
                               "AOI211", "OA211", "OAI211", "MUX21")):
    CODES[int(getattr(sim, name))] = number


@njit(cache=True, inline="always")
def evaluate(code, a, b, c, d):
    if code == 0:
        return a
    if code == 1:
        return ~a
    if code == 2:
        return a & b
    if code == 3:
        return a & b & c
    if code == 4:
        return a & b & c & d
    if code == 5:
        return ~(a & b)
    if code == 6:
        return ~(a & b & c)
    if code == 7:
        return ~(a & b & c & d)
    if code == 8:
        return a | b
    if code == 9:
        return a | b | c
    if code == 10:
        return a | b | c | d
    if code == 11:
        return ~(a | b)
    if code == 12:
        return ~(a | b | c)
    if code == 13:
        return ~(a | b | c | d)
    if code == 14:
        return a ^ b
    if code == 15:
        return a ^ b ^ c
    if code == 16:
        return a ^ b ^ c ^ d
    if code == 17:
        return ~(a ^ b)
    if code == 18:
        return ~(a ^ b ^ c)
    if code == 19:
        return ~(a ^ b ^ c ^ d)
    if code == 20:
        return (a & b) | c
    if code == 21:
        return ~((a & b) | c)
    if code == 22:
        return (a | b) & c
    if code == 23:
        return ~((a | b) & c)
    if code == 24:
        return (a & b) | (c & d)
    if code == 25:
        return ~((a & b) | (c & d))
    if code == 26:
        return (a | b) & (c | d)
    if code == 27:
        return ~((a | b) & (c | d))
    if code == 28:
        return (a & b) | c | d
    if code == 29:
        return ~((a & b) | c | d)
    if code == 30:
        return (a | b) & c & d
    if code == 31:
        return ~((a | b) & c & d)
    return (a & ~c) | (b & c)


@njit(cache=True)
def propagate(codes, outs, ins, values, op_fault, in_fault, and_masks, or_masks):
    words = values.shape[1]
    for op in range(codes.shape[0]):
        code = codes[op]
        out = outs[op]
        i0 = ins[op, 0]
        i1 = ins[op, 1]
        i2 = ins[op, 2]
        i3 = ins[op, 3]
        if op_fault[op] == 0:
            if code == 0:
                for w in range(words):
                    values[out, w] = values[i0, w]
            elif code == 1:
                for w in range(words):
                    values[out, w] = ~values[i0, w]
            elif code == 2:
                for w in range(words):
                    values[out, w] = values[i0, w] & values[i1, w]
            elif code == 3:
                for w in range(words):
                    values[out, w] = values[i0, w] & values[i1, w] & values[i2, w]
            elif code == 8:
                for w in range(words):
                    values[out, w] = values[i0, w] | values[i1, w]
            elif code == 9:
                for w in range(words):
                    values[out, w] = values[i0, w] | values[i1, w] | values[i2, w]
            elif code == 18:
                for w in range(words):
                    values[out, w] = ~(values[i0, w] ^ values[i1, w] ^ values[i2, w])
            else:
                for w in range(words):
                    values[out, w] = evaluate(code, values[i0, w], values[i1, w], values[i2, w], values[i3, w])
        else:
            f0 = in_fault[op, 0]
            f1 = in_fault[op, 1]
            f2 = in_fault[op, 2]
            f3 = in_fault[op, 3]
            fo = in_fault[op, 4]
            for w in range(words):
                a = values[i0, w]
                b = values[i1, w]
                c = values[i2, w]
                d = values[i3, w]
                if f0 >= 0:
                    a = (a & and_masks[f0, w]) | or_masks[f0, w]
                if f1 >= 0:
                    b = (b & and_masks[f1, w]) | or_masks[f1, w]
                if f2 >= 0:
                    c = (c & and_masks[f2, w]) | or_masks[f2, w]
                if f3 >= 0:
                    d = (d & and_masks[f3, w]) | or_masks[f3, w]
                r = evaluate(code, a, b, c, d)
                if fo >= 0:
                    r = (r & and_masks[fo, w]) | or_masks[fo, w]
                values[out, w] = r


@njit(cache=True)
def ram_step(values, mem, rdata, we, waddr, wdata, re, raddr, rdata_locs):
    """One clock of every memory: the read takes the old word, then the write. The read data are
    placed at their input locations for the next cycle."""
    rams = mem.shape[0]
    depth = mem.shape[1]
    bits = mem.shape[2]
    words = mem.shape[3]
    abits = waddr.shape[1]
    hit = np.empty(words, dtype=np.uint64)
    for ram in range(rams):
        for phase in range(2):
            enable = re[ram] if phase == 0 else we[ram]
            address = raddr[ram] if phase == 0 else waddr[ram]
            active = False
            for w in range(words):
                if values[enable, w] != 0:
                    active = True
            if not active:
                continue
            for row in range(depth):
                live = False
                for w in range(words):
                    m = values[enable, w]
                    for bit in range(abits):
                        if (row >> bit) & 1:
                            m &= values[address[bit], w]
                        else:
                            m &= ~values[address[bit], w]
                    hit[w] = m
                    if m != 0:
                        live = True
                if not live:
                    continue
                if phase == 0:
                    for bit in range(bits):
                        for w in range(words):
                            rdata[ram, bit, w] = (rdata[ram, bit, w] & ~hit[w]) | (mem[ram, row, bit, w] & hit[w])
                else:
                    for bit in range(bits):
                        source = wdata[ram, bit]
                        for w in range(words):
                            mem[ram, row, bit, w] = (mem[ram, row, bit, w] & ~hit[w]) | (values[source, w] & hit[w])
        for bit in range(bits):
            for w in range(words):
                values[rdata_locs[ram, bit], w] = rdata[ram, bit, w]


def primitive(kind, inputs):
    """Code of a primitive by its kind and the number of its inputs."""
    name = kind.lower()
    for prefix, prims in sim.kind_prefixes.items():
        if name.startswith(prefix):
            return CODES[int(prims[{4: 0, 3: 1}.get(inputs, 2)])]
    raise SystemExit(f"unknown primitive {kind}")


class Part:
    """One synthesized module: its operations in topological order, ports, flip-flops and memories.

    Every net has one location; forks are not operations, so that a branch is read from its stem."""

    def __init__(self, name, circuit, rams, pins):
        self.name = name
        self.circuit = circuit
        self.rams = rams
        self.pins = pins
        lines = circuit.lines

        stem = {}
        for line in lines:
            source = line
            while source is not None and source.driver.kind == "__fork__":
                source = source.driver.ins[0] if len(source.driver.ins) > 0 else None
            stem[line.index] = source
        location = {}

        def place(line):
            source = stem[line.index] if line is not None else None
            if source is None:
                return 0
            if source.index not in location:
                location[source.index] = len(location) + 1
            return location[source.index]

        # ports and flip-flops first, each through a buffer so that its line can carry a fault
        io = list(circuit.io_nodes)
        self.flop_nodes = [node for node in circuit.nodes if "dff" in node.kind.lower()]
        if any("latch" in node.kind.lower() for node in circuit.nodes):
            raise SystemExit(f"{name}: latches are not simulated")
        codes = []
        outs = []
        ins = []
        out_lines = []
        self.op_of_node = {}
        source_locs = {}
        def source_location(node):
            if node not in source_locs:
                source_locs[node] = -1 - len(source_locs)
            return source_locs[node]

        for node in io + self.flop_nodes:
            if node.kind == "output":
                continue
            for line in node.outs:
                if line is None:
                    continue
                codes.append(0)
                outs.append(place(line))
                ins.append([source_location(node), 0, 0, 0])
                out_lines.append(stem[line.index].index)
                self.op_of_node[(node, line.driver_pin)] = len(codes) - 1

        # gates in topological order
        gates = [node for node in circuit.nodes
                 if node.kind not in ("__fork__", "input", "output") and "dff" not in node.kind.lower()]
        gate_set = set(gates)
        waiting = {}
        readers = defaultdict(list)
        for node in gates:
            count = 0
            for line in node.ins:
                source = stem[line.index] if line is not None else None
                if source is not None and source.driver in gate_set:
                    count += 1
                    readers[source.driver].append(node)
            waiting[node] = count
        ready = [node for node in gates if waiting[node] == 0]
        order = []
        while ready:
            node = ready.pop()
            order.append(node)
            for reader in readers[node]:
                waiting[reader] -= 1
                if waiting[reader] == 0:
                    ready.append(reader)
        if len(order) != len(gates):
            raise SystemExit(f"{name}: {len(gates) - len(order)} gates lie on combinational loops")
        for node in order:
            if len(node.outs) != 1 or node.outs[0] is None:
                continue
            inputs = [place(line) if line is not None else 0 for line in node.ins]
            codes.append(primitive(node.kind, len(node.ins)))
            outs.append(place(node.outs[0]))
            ins.append(inputs + [0] * (4 - len(inputs)))
            out_lines.append(stem[node.outs[0].index].index)
            self.op_of_node[(node, 0)] = len(codes) - 1

        # sources get their own locations behind the nets
        base = len(location) + 1
        for row in ins:
            if row[0] < 0:
                row[0] = base - 1 - row[0]
        self.locations = base + len(source_locs)
        self.codes = np.array(codes, dtype=np.int32)
        self.outs = np.array(outs, dtype=np.int64)
        self.ins = np.array(ins, dtype=np.int64)
        self.op_of_line = {line: index for index, line in enumerate(out_lines)}

        inputs = [node for node in io if node.kind == "input"]
        outputs = [node for node in io if node.kind == "output" and len(node.ins) > 0 and node.ins[0] is not None]
        self.pi_names = [node.name for node in inputs]
        self.pi_locs = np.array([base - 1 - source_location(node) for node in inputs], dtype=np.int64)
        self.po_names = [node.name for node in outputs]
        self.po_locs = np.array([place(node.ins[0]) for node in outputs], dtype=np.int64)
        self.ppi_locs = np.array([base - 1 - source_location(node) for node in self.flop_nodes], dtype=np.int64)
        self.ppo_locs = np.array([place(node.ins[0]) for node in self.flop_nodes], dtype=np.int64)
        self.flop_index = {node: index for index, node in enumerate(self.flop_nodes)}
        self.pi_index = {name: index for index, name in enumerate(self.pi_names)}
        self.po_index = {name: index for index, name in enumerate(self.po_names)}

        # memory pins by port name
        self.ram_ports = []
        for index, ram in enumerate(rams):
            ports = {"rdata": [self.pi_index[f"ram{index}_rdata_{bit}"] for bit in range(ram.width)]}
            for pin in ("we", "waddr", "wdata", "re", "raddr"):
                count = len(ram.pins[pin + "_i"])
                ports[pin] = [self.po_index[f"ram{index}_{pin}_{bit}"] for bit in range(count)]
            self.ram_ports.append(ports)
        if rams:
            self.ram_locs = {"rdata": np.array([self.pi_locs[ports["rdata"]] for ports in self.ram_ports]),
                             "we": np.array([self.po_locs[ports["we"][0]] for ports in self.ram_ports]),
                             "re": np.array([self.po_locs[ports["re"][0]] for ports in self.ram_ports])}
            for pin in ("waddr", "wdata", "raddr"):
                self.ram_locs[pin] = np.array([self.po_locs[ports[pin]] for ports in self.ram_ports])

    def port_bits(self, names, port):
        """Indices of the bits of a port, bit 0 first."""
        index = self.pi_index if names == "in" else self.po_index
        found = []
        bit = 0
        while f"{port}[{bit}]" in index:
            found.append(index[f"{port}[{bit}]"])
            bit += 1
        if not found and port in index:
            found.append(index[port])
        return found

    def reader_slots(self, line):
        """(op, input position) pairs that read a line, through forks."""
        reader = line.reader
        if reader.kind == "__fork__":
            slots = []
            for out in reader.outs:
                if out is not None:
                    slots += self.reader_slots(out)
            return slots
        if "dff" in reader.kind.lower():
            return [("flop", self.flop_index[reader], line.reader_pin)]
        if reader.kind == "output":
            return [("port", reader.name, 0)]
        op = self.op_of_node.get((reader, 0))
        if op is None:
            return []
        return [("op", op, line.reader_pin)]


class Machine:
    """Words of fault machines running one part."""

    def __init__(self, part, words):
        self.part = part
        self.words = words
        self.values = np.zeros((part.locations, words), dtype=np.uint64)
        self.state = np.zeros((len(part.ppi_locs), words), dtype=np.uint64)
        if part.rams:
            first = part.rams[0]
            if any(ram.width != first.width or ram.addr_bits != first.addr_bits for ram in part.rams):
                raise SystemExit(f"{part.name}: memories of unlike shapes")
            self.mem = np.zeros((len(part.rams), 1 << first.addr_bits, first.width, words), dtype=np.uint64)
            self.rdata = np.zeros((len(part.rams), first.width, words), dtype=np.uint64)
        ops = len(part.codes)
        self.op_fault = np.zeros(ops, dtype=np.uint8)
        self.in_fault = np.full((ops, 5), -1, dtype=np.int32)
        self.and_masks = np.zeros((1, words), dtype=np.uint64)
        self.or_masks = np.zeros((1, words), dtype=np.uint64)
        self.hold = {}
        self.flop_faults = []

    def set_faults(self, sites):
        """sites: list of (site, and_mask, or_mask); a site is ('out', op), ('in', op, pos),
        ('hold', flop) or ('d', flop)."""
        count = max(1, len(sites))
        self.and_masks = np.full((count, self.words), ALL, dtype=np.uint64)
        self.or_masks = np.zeros((count, self.words), dtype=np.uint64)
        self.op_fault[:] = 0
        self.in_fault[:] = -1
        self.hold = {}
        self.flop_faults = []
        for index, (site, and_mask, or_mask) in enumerate(sites):
            self.and_masks[index] = and_mask
            self.or_masks[index] = or_mask
            if site[0] == "out":
                self.op_fault[site[1]] = 1
                self.in_fault[site[1], 4] = index
            elif site[0] == "in":
                self.op_fault[site[1]] = 1
                self.in_fault[site[1], site[2]] = index
            elif site[0] == "hold":
                self.hold[site[1]] = ~and_mask | or_mask
            else:
                self.flop_faults.append((site[1], index))

    def step(self, inputs):
        """One clock cycle: inputs is a (pi, words) array, the outputs are returned."""
        part = self.part
        values = self.values
        values[part.pi_locs] = inputs
        if part.rams:
            values[part.ram_locs["rdata"]] = self.rdata
        values[part.ppi_locs] = self.state
        propagate(part.codes, part.outs, part.ins, values, self.op_fault, self.in_fault, self.and_masks,
                  self.or_masks)
        outputs = values[part.po_locs]
        captured = values[part.ppo_locs]
        for flop, index in self.flop_faults:
            captured[flop] = (captured[flop] & self.and_masks[index]) | self.or_masks[index]
        for flop, mask in self.hold.items():
            captured[flop] = (captured[flop] & ~mask) | (self.state[flop] & mask)
        self.state = captured
        if part.rams:
            locs = part.ram_locs
            ram_step(values, self.mem, self.rdata, locs["we"], locs["waddr"], locs["wdata"], locs["re"],
                     locs["raddr"], locs["rdata"])
        return outputs
