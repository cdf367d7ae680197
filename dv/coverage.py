#!/usr/bin/env python3
# ==========================================================================
# coverage.py : RTL line, branch and cover point figures
# ==========================================================================
"""Read a Verilator coverage file merged from every test run.

Lines are the source lines that Verilator's line coverage places in a block
or decision arm. A line is hit when any point on it was hit in any instance.
Branches are the decision arms: every point of type branch (an if without an
else, a conditional operator) and every line point that is an arm of an if,
else or case. An arm is hit when it was hit in any instance.
"""

import argparse
import collections
import re
import sys

# --------------------------------------------------------------------------
# Units by file name
# --------------------------------------------------------------------------

UNITS = [
    ("rtl/common/", "common"),
    ("rtl/core/jsn_bufmgr", "bufmgr"),
    ("rtl/core/jsn_dram_rd", "dram_rd"),
    ("rtl/core/jsn_framer", "framer"),
    ("rtl/core/jsn_template_ram", "framer"),
    ("rtl/core/jsn_ingest", "ingest"),
    ("rtl/core/jsn_pacer", "pacer"),
    ("rtl/core/jsn_gf_mul", "parity"),
    ("rtl/core/jsn_parity", "parity"),
    ("rtl/core/jsn_pathrate", "pathrate"),
    ("rtl/core/jsn_port_guard", "port_guard"),
    ("rtl/core/jsn_regs", "regs"),
    ("rtl/core/jsn_timebase", "regs"),
    ("rtl/core/jsn_report_", "report_rx"),
    ("rtl/core/jsn_retx", "retx"),
    ("rtl/core/jsn_stats", "stats"),
    ("rtl/core/", "top"),
]

ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def unit_of(path):
    for prefix, unit in UNITS:
        if path.startswith(prefix):
            return unit
    return None


def read_points(path):
    """Yield the fields and count of every point of a coverage data file."""
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                sys.exit(f"FAIL coverage: unparsed line {number} of {path}")
            fields = {}
            for item in match.group(1).split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            yield fields, int(match.group(2))


def span(fields):
    """Source lines of a point, from its S field or else its own line."""
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, document):
    """Rows of file, first-last line and reason, each also in the document."""
    with open(document, encoding="utf-8") as text:
        listed = text.read()
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            if text.startswith("#") or not text.strip():
                continue
            columns = text.rstrip("\n").split("\t")
            if len(columns) != 3 or not re.fullmatch(r"\d+(-\d+)?", columns[1]):
                sys.exit(f"FAIL coverage: unparsed exclusion on line {number} of {path}")
            source, lines, reason = columns
            if f"``{source}``" not in listed or lines not in listed:
                sys.exit(f"FAIL coverage: exclusion {source} {lines} is not listed in {document}")
            first, _, last = lines.partition("-")
            rows.append((source, int(first), int(last or first), reason))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--document", required=True)
    parser.add_argument("--cover-file", required=True, help="source of the test plan's cover points")
    parser.add_argument("--unhit", required=True, help="list of unhit lines and arms written here")
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions, args.document)

    def excluded(source, line):
        return any(source == f and first <= line <= last for f, first, last, _ in exclusions)

    # ----------------------------------------------------------------------
    # Merge over instances
    # ----------------------------------------------------------------------

    lines = collections.defaultdict(int)
    arms = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    skipped = 0
    for fields, count in read_points(args.data):
        source = fields.get("f", "")
        kind = fields.get("t", "")
        if source == args.cover_file and kind in ("user", "covergroup"):
            name = fields.get("o", "") if kind == "user" else fields.get("h", "")
            covers[name] += count
            continue
        if not source.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        if excluded(source, int(fields["l"])):
            skipped += 1
            continue
        for line in span(fields):
            key = (source, line)
            lines[key] = max(lines[key], count)
        if kind == "branch" or fields.get("o") in ARMS:
            key = (source, int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            arms[key] += count

    if not lines:
        sys.exit(f"FAIL coverage: no RTL points in {args.data}")

    # ----------------------------------------------------------------------
    # Table per unit
    # ----------------------------------------------------------------------

    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in lines.items():
        unit = unit_of(source)
        totals[unit][0] += count > 0
        totals[unit][1] += 1
    for (source, *_), count in arms.items():
        unit = unit_of(source)
        totals[unit][2] += count > 0
        totals[unit][3] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'Unit':<12} {'Lines':>15} {'%':>6} {'Branches':>15} {'%':>6}")
    all_counts = [0, 0, 0, 0]
    for unit in sorted(totals):
        counts = totals[unit]
        all_counts = [a + b for a, b in zip(all_counts, counts)]
        print(f"{unit:<12} {counts[0]:>7} / {counts[1]:<5} {percent(counts[0], counts[1]):>6.1f} "
              f"{counts[2]:>7} / {counts[3]:<5} {percent(counts[2], counts[3]):>6.1f}")
    line_figure = percent(all_counts[0], all_counts[1])
    branch_figure = percent(all_counts[2], all_counts[3])
    print(f"{'total':<12} {all_counts[0]:>7} / {all_counts[1]:<5} {line_figure:>6.1f} "
          f"{all_counts[2]:>7} / {all_counts[3]:<5} {branch_figure:>6.1f}")
    print(f"excluded points: {skipped} in {len(exclusions)} ranges")

    with open(args.unhit, "w", encoding="utf-8") as unhit:
        for source, line in sorted(key for key, count in lines.items() if count == 0):
            unhit.write(f"line   {source}:{line}\n")
        for source, line, column, arm in sorted(key for key, count in arms.items() if count == 0):
            unhit.write(f"branch {source}:{line}:{column} {arm}\n")

    # ----------------------------------------------------------------------
    # Cover points and verdicts
    # ----------------------------------------------------------------------

    failed = False
    if not covers:
        print(f"FAIL coverage_points: no cover points of {args.cover_file} in {args.data}")
        failed = True
    for name in sorted(covers):
        verdict = "PASS" if covers[name] > 0 else "FAIL"
        failed |= covers[name] == 0
        print(f"{verdict} cover {name}: {covers[name]} hits")

    for label, figure in (("line", line_figure), ("branch", branch_figure)):
        if figure < args.minimum:
            print(f"FAIL coverage_{label}: {figure:.1f}% is below {args.minimum:.0f}%")
            failed = True
        else:
            print(f"PASS coverage_{label}: {figure:.1f}%")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
