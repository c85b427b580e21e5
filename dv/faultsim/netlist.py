"""Flat netlists of the fault simulation as kyupy circuits, with the memories cut out."""

import re

from kyupy import techlib, verilog

RAM_MODULE = "mnt_ram_1r1w"
RAM_INPUTS = ("we_i", "waddr_i", "wdata_i", "re_i", "raddr_i")
RAM_OUTPUT = "rdata_o"


def load_cells(path, kinds=None):
    """The cell table, only the kinds given if any, because each entry takes a parser of its own."""
    with open(path) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    if kinds is not None:
        lines = [line for line in lines if line.split(" ", 1)[0] in kinds]
    return techlib.TechLib("".join(lines))


def split_bits(expr):
    """Net names of a pin connection, most significant first."""
    expr = expr.strip()
    if expr.startswith("{"):
        expr = expr[1:-1]
    names = []
    for part in re.finditer(r"\\\S+\s|[^\s,]+", expr):
        token = part.group(0).strip()
        if token:
            names.append(token + " " if token.startswith("\\") else token)
    return names


class Ram:
    """One memory instance, its pins as lists of nets, bit 0 first."""

    def __init__(self, name, pins):
        self.name = name
        self.pins = {pin: list(reversed(nets)) for pin, nets in pins.items()}
        self.width = len(self.pins[RAM_OUTPUT])
        self.addr_bits = len(self.pins["waddr_i"])


def cut_rams(text):
    """Remove the memory instances; their read data become inputs, their other pins outputs."""
    pattern = re.compile(RAM_MODULE + r"\s*#\([^;]*?\)\s*(\\\S+\s|\w+)\s*\((.*?)\);", re.S)
    rams = []
    for match in pattern.finditer(text):
        pins = {}
        for pin in re.finditer(r"\.(\w+)\s*\(((?:\{[^}]*\})|[^()]*)\)", match.group(2)):
            pins[pin.group(1)] = split_bits(pin.group(2))
        rams.append(Ram(match.group(1).strip().lstrip("\\"), pins))
    text = pattern.sub("", text)

    ports = []
    declarations = []
    for index, ram in enumerate(rams):
        for bit, net in enumerate(ram.pins[RAM_OUTPUT]):
            port = f"ram{index}_rdata_{bit}"
            ports.append(port)
            declarations.append(f"  input {port};\n  assign {net} = {port};\n")
        for pin in RAM_INPUTS:
            for bit, net in enumerate(ram.pins[pin]):
                port = f"ram{index}_{pin[:-2]}_{bit}"
                ports.append(port)
                declarations.append(f"  output {port};\n  assign {port} = {net};\n")
    if rams:
        head = re.search(r"module\s+\w+\s*\(", text)
        text = text[:head.end()] + ", ".join(ports) + ", " + text[head.end():]
        end = text.rfind("endmodule")
        text = text[:end] + "".join(declarations) + text[end:]
    return text, rams


def instances(text):
    """Cell instance name and kind, in netlist order."""
    cells = {}
    for match in re.finditer(r"^\s*(\w+)\s+(\\\S+\s|\w+)\s*\(", text, re.M):
        kind, name = match.group(1), match.group(2).strip().lstrip("\\")
        if kind in ("module", "input", "output", "wire", "assign"):
            continue
        cells[name] = kind
    return cells


def escape_dollars(text):
    """Names with a dollar sign are written as escaped names, which the parser reads."""
    parts = re.split(r"(\\\S+\s)", text)
    for index in range(0, len(parts), 2):
        parts[index] = re.sub(r"(?<![\w$])([A-Za-z_][\w$]*\$[\w$]*)", r"\\\1 ", parts[index])
    return "".join(parts)


def load(path, cells_path):
    """Returns the circuit, the memories, and each cell's pins as (cell, pin, kind, line) before
    the cells are replaced by primitives."""
    with open(path) as handle:
        text = handle.read()
    text, rams = cut_rams(escape_dollars(text))
    kinds = instances(text)
    tlib = load_cells(cells_path, set(kinds.values()))
    unknown = sorted(set(kind for kind in kinds.values() if kind not in tlib.cells))
    if unknown:
        raise SystemExit(f"{path}: cells missing from the cell table: {' '.join(unknown)}")
    circuit = verilog.parse(text, tlib=tlib)
    pins = []
    for name, kind in kinds.items():
        node = circuit.cells.get(name)
        if node is None:
            raise SystemExit(f"{path}: cell {name} was not read")
        for pin, (position, is_output) in tlib.cells[kind][1].items():
            lines = node.outs if is_output else node.ins
            line = lines[position] if position < len(lines) else None
            pins.append((name, pin, kind, is_output, line))
    circuit.resolve_tlib_cells(tlib)
    return circuit, rams, pins
