#!/usr/bin/env python3
"""Draw RTL lines with shuf and pick a fault for each from a fixed operator list."""

import argparse
import glob
import os
import re
import subprocess
import sys

UNITS = ["cmd", "dma", "act", "wgt", "rck", "array", "acc", "out"]

DATA_MODULES = {
    "mnt_array_cell", "mnt_array_ck_cell", "mnt_array_exit", "mnt_acc_lane", "mnt_acc_syn",
    "mnt_acc_cmp", "mnt_acc_vrd", "mnt_acc_fix", "mnt_out_lane", "mnt_out_param", "mnt_act_isum",
    "mnt_act_skew", "mnt_rck", "mnt_wgt_filt_tree", "mnt_wgt_filt_chain", "mnt_wgt_rowchk",
}

CONTROL = re.compile(
    r"valid|ready|state|count|_cnt|busy|idle|done|start|last|first|abort|grant|full|empty|ptr|pending|halt|retry|owner|free"
)
SKIP = re.compile(
    r"^\s*(//|`|module\b|endmodule|input\b|output\b|wire\b|reg\b|localparam\b|parameter\b|integer\b|genvar\b"
    r"|begin\b|end\b|end else|else\b|endcase|endgenerate|generate\b|default\s*:|\)|\.[a-z_0-9]+\s*\(|for\s*\()"
)

# fixed operator list, tried in this order
OPERATORS = [
    ("swap && and ||", r"&&", "||"),
    ("swap || and &&", r"\|\|", "&&"),
    ("equality inverted", r"(?<![=!<>])==(?!=)", "!="),
    ("inequality inverted", r"!=", "=="),
    ("less-or-equal to less", r"<=(?=\s*[^\s])(?<!\s<=)", "<"),
    ("greater-or-equal to greater", r">=", ">"),
    ("less to less-or-equal", r"(?<![<=])<(?![<=])", "<="),
    ("greater to greater-or-equal", r"(?<![>=-])>(?![>=])", ">="),
    ("plus to minus", r"(?<=[\w\)\]] )\+(?= )", "-"),
    ("minus to plus", r"(?<=[\w\)\]] )-(?= )", "+"),
    ("condition inverted", r"\bif \((.*)\)\s*begin", r"if (!(\1)) begin"),
    ("one to zero", r"1'b1", "1'b0"),
    ("zero to one", r"1'b0", "1'b1"),
    ("logical not dropped", r"!(?=[\w(])", ""),
    ("bitwise and to or", r"(?<=\s)&(?=\s)", "|"),
    ("bitwise or to and", r"(?<=\s)\|(?=\s)", "&"),
]


def candidate_lines():
    rows = []
    for unit in UNITS:
        for path in sorted(glob.glob(f"rtl/{unit}/*.v")):
            with open(path) as handle:
                reset_indent = None
                for number, text in enumerate(handle, 1):
                    stripped = text.strip()
                    indent = len(text) - len(text.lstrip())
                    # reset values and generate conditions are left out: the first are mostly
                    # reloaded before use, the second change the structure rather than the logic
                    if reset_indent is not None:
                        if indent <= reset_indent and stripped.startswith("end"):
                            reset_indent = None
                        continue
                    if re.match(r"if \(!rst_ni\)", stripped):
                        reset_indent = indent
                        continue
                    if not stripped or SKIP.match(text) or "rst_ni" in text or "begin : g" in text:
                        continue
                    if fault_for(text) is None:
                        continue
                    module = os.path.splitext(os.path.basename(path))[0]
                    data = module in DATA_MODULES and not CONTROL.search(stripped)
                    kind = "data" if data else "control"
                    rows.append((unit, kind, path, number, text.rstrip("\n")))
    return rows


def fault_for(text):
    code = text.split("//")[0]
    # a nonblocking assignment's <= is not a comparison
    assign_at = code.find("<=") if re.match(r"\s*[\w\[\]\.:+ ]+<=", code) else -1
    for name, pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            if assign_at >= 0 and match.start() <= assign_at + 1:
                continue
            new_code = code[: match.start()] + match.expand(replacement) + code[match.end():]
            if new_code != code:
                return name, new_code + text[len(code):]
    return None


def shuf(items, count, seed):
    source = os.path.join("build", "mutants", f"random-{seed}")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        state = seed
        for _ in range(1 << 16):
            state = (state * 6364136223846793005 + 1442695040888963407) & (2**64 - 1)
            handle.write(state.to_bytes(8, "little"))
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=lines, capture_output=True, text=True, check=True,
    )
    return [items[int(value)] for value in result.stdout.split()]


def add_rows(table, kinds, seed, first):
    """Append one row per kind in kinds, drawn from lines that no row names yet."""
    with open(table) as handle:
        handle.readline()
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    taken = {(row[3], row[6]) for row in rows}
    last = first - 1
    candidates = candidate_lines()
    added = []
    for offset, kind in enumerate(kinds):
        pool = [row for row in candidates if row[1] == kind and (row[2], row[4].strip()) not in taken]
        unit, kind, path, number, text = shuf(pool, 1, seed + offset)[0]
        taken.add((path, text.strip()))
        name, new_text = fault_for(text)
        last += 1
        added.append(f"M{last:02d}\t{unit}\t{kind}\t{path}\t{number}\t{name}\t{text.strip()}\t{new_text.strip()}\t-\t-\n")
    with open(table, "a") as handle:
        handle.writelines(added)
    print(f"added {len(added)} rows to {table}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--add", default="", help="kinds of rows to append to an existing table, for example control,data")
    parser.add_argument("--first", type=int, default=0, help="number of the first appended row, past every id used before")
    args = parser.parse_args()

    if args.add:
        if args.first <= 0:
            sys.exit("--add needs --first, past every row id used before")
        add_rows(args.table, args.add.split(","), args.seed, args.first)
        return
    if os.path.exists(args.table):
        sys.exit(f"{args.table} exists; later draws only add rows, with --add")

    rows = candidate_lines()
    control = [row for row in rows if row[1] == "control"]
    data = [row for row in rows if row[1] == "data"]
    half = args.count // 2
    drawn = shuf(control, half, args.seed) + shuf(data, args.count - half, args.seed + 1)

    with open(args.table, "w") as handle:
        handle.write("id\tunit\tkind\tfile\tline\toperator\told\tnew\ttest\twaiver\n")
        for index, (unit, kind, path, number, text) in enumerate(drawn, 1):
            name, new_text = fault_for(text)
            handle.write(
                f"M{index:02d}\t{unit}\t{kind}\t{path}\t{number}\t{name}\t{text.strip()}\t{new_text.strip()}\t-\t-\n"
            )
    print(f"wrote {len(drawn)} rows to {args.table}")


if __name__ == "__main__":
    main()
