#!/usr/bin/env python3
# ==========================================================================
# cell_kinds.py : library cells of a synthesized netlist by unit and kind
# ==========================================================================
"""Counts the library cells of a hierarchical Yosys netlist.

Usage: cell_kinds.py NETLIST [--min-cells N] [--depth 1|2|3]

Every module of the netlist is named after its instance path
(``\\jsn_pacer$jsn_top.u_pacer``), so each cell is counted under the first
level of that path below the top, or under the first two or three levels
with --depth. Kinds drop the drive strength (``sg13g2_dfrbp_1`` is
``dfrbp``) and macros count as ``macro``. A line of the netlist that starts
a cell but cannot be read fails the run.
"""

import argparse
import collections
import re
import sys

MODULE = re.compile(r"^module\s+(\S+)\s*\(")
CELL = re.compile(r"^\s+(sg13g2_\w+|RM_IHPSG13_\w+)\s+(\S+)\s*\(")
CELL_START = re.compile(r"^\s+(sg13g2_|RM_IHPSG13_)")

# Kinds grouped for the summary line
GROUPS = [
    ("flops", ("dfrbp", "dfrbpq", "sdfbbp", "sdfrbp", "sdfrbpq")),
    ("latches", ("dlhq", "dlhr", "dlhrq", "dllr", "dllrq", "lgcp", "slgcp")),
    ("mux", ("mux2", "mux4")),
    ("xor", ("xor2", "xnor2")),
    ("and-or", ("a21o", "a21oi", "a221oi", "a22oi", "o21ai")),
    ("simple", ("and2", "and3", "and4", "nand2", "nand2b", "nand3", "nand3b", "nand4",
                "nor2", "nor2b", "nor3", "nor4", "or2", "or3", "or4")),
    ("inv-buf", ("inv", "buf", "ebufn", "einvn", "dlygate4sd1", "dlygate4sd2",
                 "dlygate4sd3")),
    ("tie", ("tiehi", "tielo")),
    ("macro", ("macro",)),
]


def kind_of(reference):
    if reference.startswith("RM_IHPSG13_"):
        return "macro"
    kind = reference[len("sg13g2_"):]
    return re.sub(r"_\d+$", "", kind)


def unit_of(module, top, depth):
    if "$" not in module:
        return "(top)"
    path = module.split("$", 1)[1].split(".")
    if path and path[0] == top:
        path = path[1:]
    # The reduced configuration wraps jsn_top in u_top
    if path and path[0] == "u_top":
        path = path[1:]
    if not path:
        return "(top)"
    return ".".join(path[:depth])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("--min-cells", type=int, default=0)
    parser.add_argument("--depth", type=int, default=1, choices=(1, 2, 3))
    args = parser.parse_args()

    counts = collections.defaultdict(collections.Counter)
    top = None
    module = None
    with open(args.netlist) as netlist:
        for number, line in enumerate(netlist, start=1):
            match = MODULE.match(line)
            if match:
                module = match.group(1).lstrip("\\")
                if "$" in module and top is None:
                    top = module.split("$", 1)[1].split(".")[0]
                continue
            if not CELL_START.match(line):
                continue
            match = CELL.match(line)
            if not match or module is None:
                sys.exit(f"cell_kinds: line {number} not read: {line.strip()}")
            counts[module][kind_of(match.group(1))] += 1

    if not counts:
        sys.exit("cell_kinds: no library cells in the netlist")

    units = collections.defaultdict(collections.Counter)
    for name, kinds in counts.items():
        units[unit_of(name, top, args.depth)].update(kinds)

    known = {kind for _, kinds in GROUPS for kind in kinds}
    for unit in sorted(units, key=lambda name: -sum(units[name].values())):
        kinds = units[unit]
        total = sum(kinds.values())
        if total < args.min_cells:
            continue
        groups = [(group, sum(kinds[kind] for kind in members)) for group, members in GROUPS]
        other = sum(count for kind, count in kinds.items() if kind not in known)
        summary = " ".join(f"{group}={count}" for group, count in groups if count)
        if other:
            summary += f" other={other}"
        print(f"{unit}\t{total}\t{summary}")
        detail = " ".join(f"{kind}={count}" for kind, count in kinds.most_common())
        print(f"\t{detail}")


if __name__ == "__main__":
    main()
