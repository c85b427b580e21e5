#!/usr/bin/env python3
"""Write the gate-level stand-in for mnt_top, which has the ports of the RTL top, instantiates the
netlist as mnt_top_netlist and gives the wires of the RTL top that the testbench probes by name.

  make_wrapper.py units TOP.v OUT.v
      netlist with the units kept under their ports: a probe reads the port of the unit that drives it
  make_wrapper.py flat TOP.v OUT.v SYNTH.v ROUTED.v NEEDED.sv OTHER.sv..
      flat routed netlist, whose layout keeps the names of registers and macros but rebuilds and
      inverts the logic between them. A probe is rebuilt in the stand-in from the gates that the
      synthesis netlist (units kept under their ports) has between the unit's port and the registers,
      macros and inputs behind it, and these are read from the routed netlist. Every wire that
      NEEDED.sv names must be rebuilt; one that only the other files name, for tests that do not
      run at gate level, is tied to x where it cannot be.
"""

import re
import sys

UNITS = ("u_cmd", "u_dma", "u_act", "u_wgt", "u_array", "u_rck", "u_acc", "u_out")
OUTPUT_PINS = ("Y", "Q", "QN", "H", "L", "CON", "SN")

# wires that the tests running at gate level print but do not check
MESSAGE_ONLY = ("dma_idle", "act_idle", "wgt_idle", "rck_idle", "acc_idle", "out_idle")

CELL = re.compile(r"^\s*(\w+)\s+(\\\S+|[\w$]+)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\s*\(\s*(\{[^}]*\}|\\\S+|[\w$\[\]]+|\d+'b[01])\s*\)")
CONSTANT = re.compile(r"\d+'b[01]")


def strip_comments(text):
    return re.sub(r"//[^\n]*", "", text)


def read_top(source):
    """Ports, wire widths and unit outputs that drive a whole wire of the RTL top."""
    text = strip_comments(open(source).read())
    header = re.search(r"module\s+mnt_top\s*#\((.*?)\)\s*\((.*?)\);", text, re.S)
    if not header:
        sys.exit("make_wrapper: no mnt_top header")
    ports = re.findall(r"(input|output)\s+wire\s*(\[[^\]]*\])?\s*(\w+)", header.group(2))
    if not ports:
        sys.exit("make_wrapper: no ports")
    wires = dict((name, width or "")
                 for width, name in re.findall(r"^\s*wire\s*(\[[^\]]*\])?\s*(\w+)\s*;", text, re.M))
    probes = {}
    for instance, body in re.findall(r"\)\s*(u_\w+)\s*\((.*?)\);", text, re.S):
        if instance not in UNITS:
            continue
        for port, net in re.findall(r"\.(\w+_n?o)\s*\(\s*(\w+)\s*\)", body):
            if net in wires:
                probes[net] = (instance, port)
    if not probes:
        sys.exit("make_wrapper: no unit outputs found")
    return ports, wires, probes


def modules(text):
    """Module name to its text, for a netlist."""
    return dict(re.findall(r"^module\s+(\w+)\s*\(.*?\);(.*?)^endmodule", text, re.S | re.M))


def bits_of(items):
    """Bits of a connection, most significant first."""
    items = items.strip()
    if items.startswith("{"):
        return [item.strip() for item in items[1:-1].split(",")]
    return [items]


def cells(body):
    """Instance name to cell and pins, one entry for each bit of a bus pin."""
    found = {}
    for kind, name, text in CELL.findall(body):
        if kind in ("module", "input", "output", "wire", "assign") or kind.startswith("mnt_"):
            continue
        pins = {}
        for pin, items in PIN.findall(text):
            bits = bits_of(items)
            if len(bits) == 1 and not items.strip().startswith("{"):
                pins[pin] = bits[0]
            else:
                for offset, bit in enumerate(bits):
                    pins[f"{pin}[{len(bits) - 1 - offset}]"] = bit
        found[name] = (kind, pins)
    return found


def is_output(cell, pin):
    if cell.startswith("fake"):
        return "out" in pin
    return pin in OUTPUT_PINS


def is_state(cell):
    return cell.startswith(("DFF", "fake"))


def port_bits(body, port):
    """Bits of a port of a module, most significant first."""
    match = re.search(r"^\s*(?:input|output)\s+(\[(\d+):(\d+)\]\s*)?" + re.escape(port) + r"\s*;",
                      body, re.M)
    if not match:
        return None
    if not match.group(1):
        return [port]
    high, low = int(match.group(2)), int(match.group(3))
    step = -1 if high >= low else 1
    return [f"{port}[{index}]" for index in range(high, low + step, step)]


def port_bit_names(path, names):
    """Bits of the top's ports of these names, as the synthesis netlist declares them."""
    top = modules(open(path).read())["mnt_top"]
    bits = []
    for name in names:
        bits += port_bits(top, name) or []
    return bits


def flat_name(instance, name):
    return "\\" + instance + "/" + name.lstrip("\\")


class Synthesis:
    """The synthesis netlist, flattened with the names that the layout gives: gates, the gate that
    drives each net, and the top's nets on each unit port."""

    def __init__(self, path):
        netlist = modules(open(path).read())
        top = netlist.get("mnt_top")
        if top is None:
            sys.exit("make_wrapper: no mnt_top in the synthesis netlist")
        self.gates = dict(cells(top))
        self.connections = {}
        units = re.findall(r"^\s*(mnt_\w+)\s+(u_\w+)\s*\((.*?)\n\s*\);", top, re.S | re.M)
        for kind, instance, body in units:
            outer = {}
            for port, items in re.findall(r"\.(\w+)\((.*?)\)(?=,\s*\n|\s*$)", body, re.S):
                bits = bits_of(items)
                self.connections[(instance, port)] = bits
                inner = port_bits(netlist[kind], port)
                if inner is None or len(inner) != len(bits):
                    sys.exit(f"make_wrapper: port {instance}.{port} does not match its module")
                outer.update(zip(inner, bits))
            for name, (cell, pins) in cells(netlist[kind]).items():
                nets = {}
                for pin, net in pins.items():
                    if net in outer:
                        nets[pin] = outer[net]
                    elif CONSTANT.fullmatch(net):
                        nets[pin] = net
                    else:
                        nets[pin] = flat_name(instance, net)
                self.gates[flat_name(instance, name)] = (cell, nets)
        self.driver = {}
        for name, (cell, pins) in self.gates.items():
            for pin, net in pins.items():
                if is_output(cell, pin):
                    self.driver[net] = (name, pin)
        self.live = set()

    def find_live(self, outputs):
        """Gates on which an output of the top depends, through registers and macros too."""
        stack = list(outputs)
        seen = set()
        while stack:
            net = stack.pop()
            if net in seen or net not in self.driver:
                continue
            seen.add(net)
            name, _ = self.driver[net]
            if name in self.live:
                continue
            self.live.add(name)
            cell, pins = self.gates[name]
            stack.extend(net for pin, net in pins.items() if not is_output(cell, pin))


class Routed:
    """The gates of the routed netlist."""

    def __init__(self, path):
        netlist = modules(open(path).read())
        if "mnt_top" not in netlist:
            sys.exit("make_wrapper: no mnt_top in the routed netlist")
        self.gates = cells(netlist["mnt_top"])


class Missing(Exception):
    pass


class Rebuild:
    """Gates of the stand-in that rebuild probes from the routed netlist's registers and macros."""

    def __init__(self, synthesis, routed, inputs):
        self.synthesis = synthesis
        self.routed = routed
        self.inputs = inputs
        self.value = {}
        self.lines = []
        self.count = 0
        self.gate_count = 0

    def new_wire(self):
        self.count += 1
        name = f"probe_{self.count}"
        self.lines.append(f"  wire {name};")
        return name

    def state(self, name, pin):
        """The output of a register or macro of the routed netlist, as the synthesis netlist has it."""
        if name not in self.routed.gates:
            raise Missing(name)
        _, pins = self.routed.gates[name]
        if pin in pins:
            flip = False
            net = pins[pin]
        elif pin in ("Q", "QN") and ({"Q", "QN"} - {pin}) & set(pins):
            flip = True
            net = pins[({"Q", "QN"} - {pin}).pop()]
        else:
            raise Missing(name)
        if CONSTANT.fullmatch(net):
            reference = net
        else:
            reference = f"u_netlist.{net}" + (" " if net.startswith("\\") else "")
        wire = self.new_wire()
        self.lines.append(f"  assign {wire} = {'~' if flip else ''}{reference};")
        return wire

    def net(self, net):
        if CONSTANT.fullmatch(net):
            return net
        if net in self.value:
            return self.value[net]
        base = net.split("[")[0]
        if base in self.inputs:
            self.value[net] = net
            return net
        if net not in self.synthesis.driver:
            raise Missing(net)
        name, pin = self.synthesis.driver[net]
        cell, pins = self.synthesis.gates[name]
        if is_state(cell):
            self.value[net] = self.state(name, pin)
            return self.value[net]
        self.gate_count += 1
        gate = f"probe_gate_{self.gate_count}"
        connections = []
        for gate_pin, gate_net in sorted(pins.items()):
            if is_output(cell, gate_pin):
                wire = self.new_wire()
                self.value[gate_net] = wire
                connections.append(f".{gate_pin}({wire})")
        for gate_pin, gate_net in sorted(pins.items()):
            if not is_output(cell, gate_pin):
                connections.append(f".{gate_pin}({self.net(gate_net)})")
        self.lines.append(f"  {cell} {gate} ({', '.join(connections)});")
        return self.value[net]


def write(target, ports, lines_probes):
    lines = ["module mnt_top #(", "    parameter integer N = 8", ") ("]
    lines.append(",\n".join(f"    {kind} wire {width} {name}" for kind, width, name in ports))
    lines += [");", "", '  `include "mnt_params.vh"', '  `include "mnt_regs.vh"', ""]
    lines.append("  mnt_top_netlist u_netlist (")
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in ports))
    lines += ["  );", ""]
    lines += lines_probes
    lines += [
        "",
        "  wire [7:0] control = {apb_pready_o, axi_awvalid_o, axi_wvalid_o, axi_bready_o,",
        "                        axi_arvalid_o, axi_rready_o, irq_o, fault_o};",
        "",
        "  // the netlist is built at N = 8 and starts from unknown values",
        "  initial begin",
        "    if (N != 8) begin",
        '      $fatal(1, "gate level: the netlist has N = 8, not %0d", N);',
        "    end",
        "    @(negedge rst_ni);",
        "    @(posedge rst_ni);",
        "    repeat (2) @(posedge clk_i);",
        "    #1;",
        "    if ($isunknown(control)) begin",
        '      $error("gate level: control outputs unknown after reset: %b", control);',
        "    end else begin",
        '      $display("gate level: control outputs known after reset: %b", control);',
        "    end",
        "  end",
        "",
        "  initial begin",
        "    #1;",
        '    $display("gate level: control outputs at the start: %b", control);',
        "  end",
        "",
        "endmodule",
    ]
    with open(target, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    mode = sys.argv[1] if len(sys.argv) > 1 else ""
    if mode == "units" and len(sys.argv) == 4:
        ports, wires, probes = read_top(sys.argv[2])
        lines = [f"  wire {wires[net]} {net} = u_netlist.{instance}.{port};"
                 for net, (instance, port) in sorted(probes.items())]
        write(sys.argv[3], ports, lines)
        return
    if mode != "flat" or len(sys.argv) < 7:
        sys.exit(__doc__)

    source, target, synth, routed = sys.argv[2:6]
    ports, wires, probes = read_top(source)
    inputs = set(name for kind, _, name in ports if kind == "input")
    outputs = set(name for kind, _, name in ports if kind == "output")

    def named_in(bench):
        text = strip_comments(open(bench).read())
        return set(re.findall(r"\bdut\.(\w+)\b(?!\s*\.)", text)) - inputs - outputs

    needed = named_in(sys.argv[6])
    named = set(needed)
    for bench in sys.argv[7:]:
        named.update(named_in(bench))
    synthesis = Synthesis(synth)
    synthesis.find_live(port_bit_names(synth, outputs))
    rebuild = Rebuild(synthesis, Routed(routed), inputs)

    lines = []
    problems = []
    tied = []
    for net in sorted(named):
        if net not in probes:
            if net in needed:
                problems.append(f"{net} is no unit output of the RTL top")
            continue
        bits = synthesis.connections.get(probes[net])
        if not bits:
            problems.append(f"{'.'.join(probes[net])} has no connection in the synthesis netlist")
            continue
        # a probe that cannot be rebuilt leaves no gates behind
        saved = (len(rebuild.lines), dict(rebuild.value))
        try:
            values = [rebuild.net(bit) for bit in bits]
            lines.append(f"  wire {wires[net]} {net} = {{{', '.join(values)}}};")
        except Missing as missing:
            del rebuild.lines[saved[0]:]
            rebuild.value = saved[1]
            if str(missing) in synthesis.gates and str(missing) not in synthesis.live:
                tied.append((net, "0", "no output depends on it, so the layout removed its registers"))
            elif net in MESSAGE_ONLY or net not in needed:
                tied.append((net, "'x", "not rebuilt, and the smoke test does not check it"))
            else:
                problems.append(f"{net} cannot be rebuilt, {missing} is not in the routed netlist")
    for problem in problems:
        print(f"make_wrapper: {problem}")
    if problems:
        sys.exit(1)

    body = ["  // probes rebuilt from the registers and macros of the routed netlist"]
    body += rebuild.lines + [""] + lines
    if tied:
        body += ["", "  // probes that cannot be rebuilt"]
        for net, value, reason in tied:
            body.append(f"  wire {wires[net]} {net} = {value};  // {reason}")
            print(f"make_wrapper: {net} tied to {value}, {reason}")
    print(f"make_wrapper: {len(lines)} probed wires rebuilt from {rebuild.gate_count} gates, "
          f"{len(tied)} tied off")
    write(target, ports, body)


if __name__ == "__main__":
    main()
