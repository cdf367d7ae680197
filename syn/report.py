#!/usr/bin/env python3
# ==========================================================================
# report.py : per-unit cells, slack and routing of synthesis and layout
# ==========================================================================

import json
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


# ==========================================================================
# Layout
# ==========================================================================

PNR_SECTIONS = ("[timing]", "[end]")
PNR_HEADER_KEYS = {
    "design": str,
    "period": float,
    "cells": int,
    "macros": int,
    "area": float,
    "core_area": float,
    "routed_nets": int,
    "unrouted_nets": int,
}
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
DRC_METRIC = "detailedroute__route__drc_errors"


def only_file(folder, pattern):
    found = sorted(folder.glob(pattern))
    if len(found) != 1:
        raise ReportError(f"{folder}: expected one {pattern}, found {len(found)}")
    return found[0]


def parse_pnr(work):
    summary = only_file(work, "reports/*/*/base/6_units.rpt")
    lines = summary.read_text().splitlines()
    if not lines or lines[0] != "jsn-pnr-summary 1":
        raise ReportError(f"{summary}: not a layout summary from syn/pnr_report.tcl")

    positions = []
    for section in PNR_SECTIONS:
        if lines.count(section) != 1:
            raise ReportError(f"{summary}: section {section} missing or repeated")
        positions.append(lines.index(section))
    if positions != sorted(positions) or positions[-1] != len(lines) - 1:
        raise ReportError(f"{summary}: sections out of order or text after [end]")

    header = {}
    for number, line in enumerate(lines[1:positions[0]], start=2):
        try:
            key, value = line.split("\t")
            header[key] = PNR_HEADER_KEYS[key](value)
        except (KeyError, ValueError):
            raise ReportError(f"{summary}:{number}: cannot parse header line: {line!r}")
    for key in PNR_HEADER_KEYS:
        if key not in header:
            raise ReportError(f"{summary}: header has no {key}")

    timing = {}
    for number in range(positions[0] + 1, positions[1]):
        line = lines[number]
        try:
            corner, check, worst, total, startpoint, endpoint = line.split("\t")
            timing[corner, check] = (float(worst), float(total), startpoint, endpoint)
        except ValueError:
            raise ReportError(f"{summary}:{number + 1}: cannot parse timing line: {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in timing:
                raise ReportError(f"{summary}: no {check} timing at the {corner} corner")

    route_log = only_file(work, "logs/*/*/base/5_2_route.json")
    try:
        drc = int(json.loads(route_log.read_text())[DRC_METRIC])
    except (KeyError, ValueError) as error:
        raise ReportError(f"{route_log}: no readable {DRC_METRIC} ({error})")
    return header, timing, drc


def pnr_main(arguments):
    title = (f"{'Unit':<18} {'Size':<5} {'Cells':>7} {'Macros':>6} {'Area um2':>10} {'Util':>5} "
             + " ".join(f"{corner + ' ' + check:>17}" for corner in CORNERS for check in CHECKS)
             + f" {'DRC':>5} {'Routed':>6}")
    print("Layout per unit, WNS / TNS in ns")
    print(title)
    print("-" * len(title))

    errors = []
    findings = []
    for argument in arguments:
        try:
            unit, size, folder = argument.split(":", 2)
        except ValueError:
            print(f"FAIL pnr report: cannot parse argument {argument!r}")
            return 2
        try:
            header, timing, drc = parse_pnr(Path(folder))
        except ReportError as error:
            print(f"{unit:<18} {size:<5} no report")
            errors.append(str(error))
            continue

        routed = header["unrouted_nets"] == 0 and header["routed_nets"] > 0
        slacks = " ".join(f"{timing[corner, check][0]:>8.3f}/{timing[corner, check][1]:<8.3f}"
                          for corner in CORNERS for check in CHECKS)
        print(f"{unit:<18} {size:<5} {header['cells']:>7} {header['macros']:>6} "
              f"{header['area']:>10.0f} {100 * header['area'] / header['core_area']:>4.0f}% "
              f"{slacks} {drc:>5} {'yes' if routed else 'no':>6}")

        for corner in CORNERS:
            for check in CHECKS:
                worst, _, startpoint, endpoint = timing[corner, check]
                if worst < 0:
                    findings.append(f"{unit}: {check} at {corner} {worst:.3f} ns, "
                                    f"{startpoint} -> {endpoint}")
        if drc:
            findings.append(f"{unit}: {drc} router DRC violations")
        if not routed:
            findings.append(f"{unit}: {header['unrouted_nets']} nets not routed")

    print("-" * len(title))
    for finding in findings:
        print(f"FAIL pnr: {finding}")
    for error in errors:
        print(f"FAIL pnr report: {error}")
    return 1 if findings or errors else 0


# ==========================================================================
# Synthesis
# ==========================================================================

def main():
    if len(sys.argv) > 2 and sys.argv[1] == "--pnr":
        return pnr_main(sys.argv[2:])
    if len(sys.argv) != 2:
        print("usage: report.py SUMMARY_RPT | report.py --pnr UNIT:SIZE:WORK_DIR ...",
              file=sys.stderr)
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
