#!/usr/bin/env python3
"""Write the gate-level stand-in for mnt_top: make_wrapper.py TOP.v OUT.v.

The stand-in has the ports of the RTL top, instantiates the netlist as mnt_top_netlist and gives
every wire of the RTL top that a unit output drives, read from the kept unit's port, because the
testbench probes these wires by name.
"""

import re
import sys

UNITS = ("u_cmd", "u_dma", "u_act", "u_wgt", "u_array", "u_rck", "u_acc", "u_out")


def main():
    source, target = sys.argv[1:3]
    text = open(source).read()
    text = re.sub(r"//[^\n]*", "", text)

    header = re.search(r"module\s+mnt_top\s*#\((.*?)\)\s*\((.*?)\);", text, re.S)
    if not header:
        sys.exit("make_wrapper: no mnt_top header")
    ports = re.findall(r"(input|output)\s+wire\s*(\[[^\]]*\])?\s*(\w+)", header.group(2))
    if not ports:
        sys.exit("make_wrapper: no ports")

    wires = dict(
        (name, width or "") for width, name in re.findall(r"^\s*wire\s*(\[[^\]]*\])?\s*(\w+)\s*;", text, re.M))

    # unit outputs that drive a whole wire
    probes = []
    for instance, body in re.findall(r"\)\s*(u_\w+)\s*\((.*?)\);", text, re.S):
        if instance not in UNITS:
            continue
        for port, net in re.findall(r"\.(\w+_n?o)\s*\(\s*(\w+)\s*\)", body):
            if net in wires:
                probes.append((net, instance, port))
    if not probes:
        sys.exit("make_wrapper: no unit outputs found")

    lines = ["module mnt_top #(", "    parameter integer N = 8", ") ("]
    lines.append(",\n".join(f"    {kind} wire {width} {name}" for kind, width, name in ports))
    lines += [");", "", '  `include "mnt_params.vh"', '  `include "mnt_regs.vh"', ""]
    lines.append("  mnt_top_netlist u_netlist (")
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in ports))
    lines += ["  );", ""]
    for net, instance, port in sorted(set(probes)):
        lines.append(f"  wire {wires[net]} {net} = u_netlist.{instance}.{port};")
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


if __name__ == "__main__":
    main()
