#!/usr/bin/env python3
# ==========================================================================
# draw.py : draw mutant lines with shuf and pick their faults
# ==========================================================================
"""Draw the mutant lines of one unit and append them to mutants.tsv.

The 30 mutants are shared between the units by the table SHARE. A unit's
rows are drawn once, when its own tests first pass, and later draws only add
rows for other units. Units added to the design after the first draw (the
rate law, parity groups, the parity feed and the parity pacing) take one row
each on top of the 30, and the statistics counter RAM takes two. Lines are drawn with shuf from a fixed random source,
half from control lines and half from datapath lines, and each line gets the
first operator of OPERATORS that applies to it.
"""

import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")

SHARE = {
    "ingest": 3, "bufmgr": 4, "dram_rd": 3, "regs": 2, "timebase": 1,
    "pacer": 3, "pathrate": 1, "framer": 3, "report_rx": 2, "retx": 3,
    "parity": 4, "gf_mul": 1,
    "pathrate_law": 1, "bufmgr_group": 1, "framer_parity": 1, "pacer_parity": 1,
    "stats": 2,
}

# Unit name: (file glob under rtl/core, make target that runs its tests)
UNITS = {
    "ingest":   ("jsn_ingest*.sv", "test-ingest"),
    "bufmgr":   ("jsn_bufmgr*.sv", "test-bufmgr"),
    "dram_rd":  ("jsn_dram_rd*.sv", "test-dram_rd"),
    "regs":     ("jsn_regs*.sv", "test-regs"),
    "timebase": ("jsn_timebase.sv", "test-regs"),
    "pacer":    ("jsn_pacer*.sv", "test-pacer"),
    "pathrate": ("jsn_pathrate*.sv", "test-pacer"),
    "framer":   ("jsn_framer*.sv", "test-framer"),
    "report_rx": ("jsn_report_*.sv", "test-report_rx"),
    "retx":     ("jsn_retx*.sv", "test-retx"),
    "parity":   ("jsn_parity*.sv", "test-parity"),
    "gf_mul":   ("jsn_gf_mul.sv", "test-parity"),
    "pathrate_law":  ("jsn_pathrate_law.sv", "test-pathrate"),
    "bufmgr_group":  ("jsn_bufmgr_group.sv", "test-bufmgr"),
    "framer_parity": ("jsn_framer_parity.sv", "test-framer"),
    "pacer_parity":  ("jsn_pacer_parity.sv", "test-pacer"),
    "stats":         ("jsn_stats*.sv", "test-stats"),
}

# Fault operators, tried in this order: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne",    r"==",              "!="),
    ("ne-to-eq",    r"!=",              "=="),
    ("le-to-lt",    None,               "<"),
    ("lt-to-le",    r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt",    r">=",              ">"),
    ("and-to-or",   r"&&",              "||"),
    ("or-to-and",   r"\|\|",            "&&"),
    ("drop-not",    r"!(?!=)",          ""),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1",            "1'b0"),
    ("zero-to-one", r"1'b0",            "1'b1"),
    ("bitand-to-or", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-and", r"(?<![|])\|(?![|])", "&"),
]

CONTROL = re.compile(r"\b(if|else|case|valid|ready|state|full|empty|wait|stall|grant)\b")
SKIP = re.compile(r"^\s*(//|\*|`|assert|assume|cover|else \$|\$error|\$fatal|localparam|parameter|typedef|input|output|logic|import|module|endmodule|function|endfunction|begin|end\b)")
# Reset branches and elaboration-time checks are boilerplate, not logic
BOILERPLATE = re.compile(r"rst_n\b|:\s*g_\w+\s*$|\$fatal|\$error")


def comparison_le(code):
    """Index of the first <= inside parentheses, where it is a comparison."""
    depth = 0
    for index, char in enumerate(code):
        if char == "(":
            depth += 1
        elif char == ")":
            depth -= 1
        elif code.startswith("<=", index) and depth > 0:
            return index
    return -1


def applies(name, pattern, code):
    if name == "le-to-lt":
        return comparison_le(code) >= 0
    return re.search(pattern, code) is not None


def mutate(name, pattern, replacement, code):
    if name == "le-to-lt":
        index = comparison_le(code)
        return code[:index] + "<" + code[index + 2:]
    return re.sub(pattern, replacement, code, count=1)


def candidate_lines(unit):
    pattern, _ = UNITS[unit]
    lines = []
    for path in sorted((ROOT / "rtl" / "core").glob(pattern)):
        in_asserts = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if "ifndef SYNTHESIS" in text:
                in_asserts = True
            if in_asserts:
                if "endif" in text:
                    in_asserts = False
                continue
            if SKIP.match(text) or BOILERPLATE.search(text) or not text.strip():
                continue
            code = text.split("//")[0]
            usable = [op for op in OPERATORS if applies(op[0], op[1], code)]
            if usable:
                kind = "control" if CONTROL.search(text) else "data"
                lines.append((str(path.relative_to(ROOT)), number, kind, text))
    return lines


def shuf(items, seed):
    source = ROOT / "build" / "mutants" / f"seed_{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((f"jacksnipe-{seed}-" * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items)))
    out = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                         capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def main():
    unit = sys.argv[1]
    rows = TABLE.read_text().splitlines() if TABLE.exists() else []
    header = "id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\tcase\tresult"
    if not rows:
        rows = [header]
    drawn = [r.split("\t") for r in rows[1:] if r.split("\t")[1] == unit]
    lines = candidate_lines(unit)
    control = shuf([line for line in lines if line[2] == "control"], f"{unit}-control")
    data = shuf([line for line in lines if line[2] == "data"], f"{unit}-data")
    if len(sys.argv) > 2 and sys.argv[1:3] and sys.argv[2] == "--replace":
        # Rows whose line is gone left the table. Their places are taken by
        # the next lines of the same draw, of the same kind.
        gone = [kind for kind in sys.argv[3:]]
        taken = {(r[2], r[6]) for r in drawn}
        picked = []
        for kind in gone:
            pool = control if kind == "control" else data
            for line in pool:
                if (line[0], line[3].strip()) not in taken and line not in picked:
                    picked.append(line)
                    break
    else:
        if drawn:
            sys.exit(f"draw.py: {unit} already drawn")
        count = SHARE[unit]
        # Half control, half datapath; a unit short of one kind takes the other
        control_count = min(len(control), (count + 1) // 2)
        data_count = min(len(data), count - control_count)
        control_count = min(len(control), count - data_count)
        picked = control[:control_count] + data[:data_count]
    next_id = 1 + max(int(r.split("\t")[0][1:]) for r in rows[1:]) if rows[1:] else 1
    for path, number, kind, text in picked:
        code = text.split("//")[0]
        for name, pattern, replacement in OPERATORS:
            if applies(name, pattern, code):
                new = text.replace(code, mutate(name, pattern, replacement, code))
                break
        rows.append("\t".join([f"M{next_id:02d}", unit, path, str(number), kind,
                               name, text.strip(), new.strip(), UNITS[unit][1], "-", "not run"]))
        next_id += 1
    TABLE.write_text("\n".join(rows) + "\n")


if __name__ == "__main__":
    main()
