#!/usr/bin/env python3
"""Write a recorder for every synthesized module, bound into the RTL module of the same name."""

import argparse
import re

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", re.M)


def ports(path):
    with open(path) as handle:
        text = handle.read()
    module = re.search(r"^module\s+(\w+)", text, re.M).group(1)
    found = []
    for direction, high, low, name in PORT.findall(text[:text.find(";", text.find("module")) + 200000]):
        width = int(high) - int(low) + 1 if high else 1
        found.append((direction, name, width))
    return module, found


def recorder(module, found):
    names = [name for _, name, _ in found]
    header = " ".join(f"{direction}:{name}:{width}" for direction, name, width in found)
    lines = [f"module mnt_fs_rec_{module} ("]
    lines.append(",\n".join(f"    input wire [{width - 1}:0] {name}" for _, name, width in found))
    lines.append(");")
    lines.append("")
    lines.append("  integer fd = 0;")
    lines.append("  string dir;")
    lines.append("")
    lines.append("  initial begin")
    lines.append("    if ($value$plusargs(\"FS_TRACE=%s\", dir)) begin")
    lines.append(f"      fd = $fopen({{dir, \"/{module}.trace\"}}, \"w\");")
    lines.append(f"      $fwrite(fd, \"# {header}\\n\");")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("  // inputs settle before the falling edge, so that each line is one clock cycle")
    lines.append("  always @(negedge clk_i) begin")
    lines.append("    if (fd != 0) begin")
    lines.append("      $fwrite(fd, \"" + " ".join(["%h"] * len(names)) + "\\n\",")
    lines.append(",\n".join(f"              {name}" for name in names) + ");")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("  final begin")
    lines.append("    if (fd != 0) $fclose(fd);")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    lines.append("")
    lines.append(f"bind {module} mnt_fs_rec_{module} u_fs_rec (.*);")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("netlists", nargs="+")
    args = parser.parse_args()
    with open(args.out, "w") as out:
        for path in args.netlists:
            module, found = ports(path)
            if not any(name == "clk_i" for _, name, _ in found):
                raise SystemExit(f"{path}: no clk_i port")
            out.write(recorder(module, found))


if __name__ == "__main__":
    main()
