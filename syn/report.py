#!/usr/bin/env python3
# ==========================================================================
# report.py : per-unit cells and setup slack from OpenSTA
# ==========================================================================

import re
import sys
from pathlib import Path

SECTIONS = ("[units]", "[endpoints]", "[end]")
HEADER_KEYS = {
    "design": str,
    "corner": str,
    "period": float,
    "reset_endpoints": int,
    "slew_violations": int,
    "capacitance_violations": int,
}
WORST_PATHS = 20
INDEX = re.compile(r"\[\d+\]")


class ReportError(Exception):
    pass


def unit_of(pin):
    parts = pin.split("/")
    return parts[0] if len(parts) > 2 else "(top)"


def parse(path):
    if not path.is_file():
        raise ReportError(f"{path}: no such report")
    lines = path.read_text().splitlines()
    if not lines or lines[0] != "jsn-sta-summary 1":
        raise ReportError(f"{path}: not an OpenSTA summary from syn/synth.mk")

    # Sections in order
    positions = []
    for section in SECTIONS:
        if lines.count(section) != 1:
            raise ReportError(f"{path}: section {section} missing or repeated")
        positions.append(lines.index(section))
    if positions != sorted(positions) or positions[-1] != len(lines) - 1:
        raise ReportError(f"{path}: sections out of order or text after [end]")

    header = {}
    for number, line in enumerate(lines[1:positions[0]], start=2):
        fields = line.split("\t")
        try:
            key, value = fields
            header[key] = HEADER_KEYS[key](value)
        except (KeyError, ValueError):
            raise ReportError(f"{path}:{number}: cannot parse header line: {line!r}")
    for key in HEADER_KEYS:
        if key not in header:
            raise ReportError(f"{path}: header has no {key}")

    units = {}
    for number in range(positions[0] + 1, positions[1]):
        line = lines[number]
        fields = line.split("\t")
        try:
            name, cells, area, flops, macros = fields
            units[name] = {
                "cells": int(cells),
                "area": float(area),
                "flops": int(flops),
                "macros": int(macros),
            }
        except ValueError:
            raise ReportError(f"{path}:{number + 1}: cannot parse unit line: {line!r}")

    endpoints = []
    for number in range(positions[1] + 1, positions[2]):
        line = lines[number]
        fields = line.split("\t")
        try:
            slack, levels, endpoint, startpoint = fields
            endpoints.append((float(slack), int(levels), endpoint, startpoint))
        except ValueError:
            raise ReportError(f"{path}:{number + 1}: cannot parse endpoint line: {line!r}")

    if not units:
        raise ReportError(f"{path}: no cells reported")
    if not endpoints:
        raise ReportError(f"{path}: no timed endpoint, so nothing was checked")
    return header, units, endpoints


def main():
    if len(sys.argv) != 2:
        print("usage: report.py SUMMARY_RPT", file=sys.stderr)
        return 2
    try:
        header, units, endpoints = parse(Path(sys.argv[1]))
    except ReportError as error:
        print(f"FAIL synth report: {error}")
        return 1

    # Slack per endpoint unit
    timing = {}
    for name in units:
        timing[name] = {"wns": None, "tns": 0.0, "failing": 0, "endpoints": 0}
    for slack, _, endpoint, _ in endpoints:
        unit = unit_of(endpoint)
        if unit not in timing:
            timing[unit] = {"wns": None, "tns": 0.0, "failing": 0, "endpoints": 0}
        entry = timing[unit]
        entry["endpoints"] += 1
        if entry["wns"] is None or slack < entry["wns"]:
            entry["wns"] = slack
        if slack < 0:
            entry["tns"] += slack
            entry["failing"] += 1

    empty = {"cells": 0, "area": 0.0, "flops": 0, "macros": 0}
    title = (f"{'Unit':<22} {'Cells':>8} {'Area um2':>12} {'Flops':>7} {'Macros':>6} "
             f"{'Endpoints':>9} {'WNS ns':>8} {'TNS ns':>10} {'Failing':>7}")
    print(f"Setup at the {header['corner']} corner, clock period {header['period']:.3f} ns, "
          f"design {header['design']}")
    print(title)
    print("-" * len(title))
    for name in sorted(timing):
        cells = units.get(name, empty)
        entry = timing[name]
        wns = "-" if entry["wns"] is None else f"{entry['wns']:.3f}"
        print(f"{name:<22} {cells['cells']:>8} {cells['area']:>12.0f} {cells['flops']:>7} "
              f"{cells['macros']:>6} {entry['endpoints']:>9} {wns:>8} {entry['tns']:>10.3f} "
              f"{entry['failing']:>7}")
    print("-" * len(title))
    worst = min(slack for slack, _, _, _ in endpoints)
    print(f"{'total':<22} {sum(u['cells'] for u in units.values()):>8} "
          f"{sum(u['area'] for u in units.values()):>12.0f} "
          f"{sum(u['flops'] for u in units.values()):>7} "
          f"{sum(u['macros'] for u in units.values()):>6} {len(endpoints):>9} {worst:>8.3f} "
          f"{sum(t['tns'] for t in timing.values()):>10.3f} "
          f"{sum(t['failing'] for t in timing.values()):>7}")

    print(f"\n{header['reset_endpoints']} endpoints reached from the reset synchronizer "
          "through logic are not timed before placement.")
    print(f"{header['slew_violations']} pins exceed the Liberty slew limit and "
          f"{header['capacitance_violations']} the capacitance limit, because the netlist "
          "is not buffered before placement.")

    # Worst paths, each bit and each replica of a register, RAM or port once
    print(f"\nWorst {WORST_PATHS} setup paths, one per register, RAM or port")
    shown = set()
    for slack, levels, endpoint, startpoint in sorted(endpoints):
        group = INDEX.sub("", endpoint.rsplit("/", 1)[0] if "/" in endpoint else endpoint)
        if group in shown:
            continue
        shown.add(group)
        print(f"{slack:>8.3f} ns {levels:>3} levels  {startpoint}  ->  {endpoint}")
        if len(shown) == WORST_PATHS:
            break
    return 0


if __name__ == "__main__":
    sys.exit(main())
