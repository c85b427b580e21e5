#!/usr/bin/env python3
"""Check that every clock, clear and set pin of a routed mnt_top comes from its source through
buffers and inverters alone, so that no logic can pulse it: check_controls.py ROUTED.v.

Clock pins must come from clk_i. Clear and set pins must come from a flop of the reset
synchronizer, from rst_ni (the synchronizer's own flops) or from a tie cell.
"""

import re
import sys

CELL = re.compile(r"^\s*(\w+)\s+(\\\S+|[\w$]+)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\s*\(\s*(\{[^}]*\}|\\\S+|[\w$\[\]]+|\d+'b[01])\s*\)")
OUTPUT_PINS = ("Y", "Q", "QN", "H", "L", "CON", "SN")
CLOCK_PINS = ("CLK", "clk", "rclk", "wclk")
CONTROL_PINS = ("RESETN", "SETN")
SYNCHRONIZER = "\\u_rst_sync."


def main():
    text = open(sys.argv[1]).read()
    top = re.search(r"^module\s+mnt_top\s*\(.*?\);(.*?)^endmodule", text, re.S | re.M)
    if not top:
        print("controls: no mnt_top in the routed netlist")
        return 1
    gates = {}
    driver = {}
    for kind, name, body in CELL.findall(top.group(1)):
        if kind in ("input", "output", "wire", "assign"):
            continue
        pins = dict(PIN.findall(body))
        gates[name] = (kind, pins)
        for pin, net in pins.items():
            if pin in OUTPUT_PINS:
                driver[net] = name

    def source(net):
        """The first gate before net that is no buffer or inverter, or the port or constant."""
        for _ in range(256):
            if re.fullmatch(r"\d+'b[01]", net) or net not in driver:
                return net
            kind, pins = gates[driver[net]]
            if not kind.startswith(("BUF", "INV", "CKINV", "HB")):
                return driver[net]
            net = pins["A"]
        return None

    problems = []
    clocks = 0
    controls = 0
    for name, (kind, pins) in gates.items():
        for pin, net in pins.items():
            if pin in CLOCK_PINS:
                clocks += 1
                start = source(net)
                if start != "clk_i":
                    problems.append(f"clock pin {name}/{pin} comes from {start}")
            elif pin in CONTROL_PINS:
                controls += 1
                start = source(net)
                if start is None:
                    problems.append(f"{name}/{pin} has no source")
                    continue
                tie = start in gates and gates[start][0].startswith(("TIEHI", "TIELO"))
                synchronizer = start.startswith(SYNCHRONIZER) and gates[start][0].startswith("DFF")
                port = start == "rst_ni" and name.startswith(SYNCHRONIZER)
                constant = bool(re.fullmatch(r"\d+'b[01]", start))
                if not (tie or synchronizer or port or constant):
                    problems.append(f"{name}/{pin} comes from {start}")
    for problem in problems[:20]:
        print(f"controls: {problem}")
    if clocks == 0 or controls == 0:
        problems.append("no clock or no clear pin found")
        print("controls: no clock or no clear pin found")
    print(f"controls: {clocks} clock pins, {controls} clear and set pins, "
          f"{len(problems)} not through buffers and inverters alone")
    print(f"controls: {'FAIL' if problems else 'PASS'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
