#!/usr/bin/env python3
# ==========================================================================
# check_feasible.py : port time needed by clusters of pacing windows
# ==========================================================================
"""Tells whether each late departure of a pacer run lies in a cluster that
no order of frames can serve in time.

The input is the departure log of tb_pacer (+DEPARTURE_LOG=file), one line
per data or parity departure: port, stream, ideal cycle, start cycle and
the cycles the frame holds the port. A frame may start within the bound of
its ideal cycle, so it must lie inside [ideal - bound, ideal + bound +
cycles]. An interval [a, b] is infeasible when the frames whose windows lie
inside it need more port cycles than b - a. Frames outside the log
(retransmissions, probes), MAC stalls and a frame still on the wire at a
are left out, which only ever makes an interval look feasible, so an
infeasible verdict holds for every schedule.
"""

import argparse
import bisect
import sys
from collections import defaultdict


def read_log(path):
    ports = defaultdict(list)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if len(fields) != 5:
                raise SystemExit(f"FAIL feasibility: {path}:{number}: unparsed line {line!r}")
            port, stream, ideal, start, cycles = (int(field) for field in fields)
            ports[port].append((ideal, start, cycles, stream))
    return ports


def worst_interval(frames, lows, highs, miss, bound, reach):
    """Largest excess of needed over available cycles among intervals that
    hold the window of frame miss, and that interval."""
    ideal, _, cycles, _ = frames[miss]
    miss_low = ideal - bound
    miss_high = ideal + bound + cycles
    first = bisect.bisect_left(lows, miss_low - reach)
    last = bisect.bisect_right(lows, miss_high + reach)
    near = range(first, last)
    starts = sorted({lows[i] for i in near if lows[i] <= miss_low})
    ends = sorted({highs[i] for i in near if highs[i] >= miss_high})
    best = None
    for a in starts:
        inside = sorted((highs[i], frames[i][2]) for i in near if lows[i] >= a)
        needed = 0
        position = 0
        for b in ends:
            while position < len(inside) and inside[position][0] <= b:
                needed += inside[position][1]
                position += 1
            excess = needed - (b - a)
            if best is None or excess > best[0]:
                best = (excess, a, b, needed)
    return best


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("log")
    parser.add_argument("--bound", type=int, default=260)
    parser.add_argument("--reach", type=int, default=4000,
                        help="cycles either side of a window searched for a cluster")
    arguments = parser.parse_args()

    ports = read_log(arguments.log)
    if not ports:
        print(f"FAIL feasibility: {arguments.log} holds no departures")
        return 1

    late = early = explained = 0
    unexplained = []
    worst_margin = None
    closest = None
    for port in sorted(ports):
        frames = sorted(ports[port])
        lows = [ideal - arguments.bound for ideal, _, _, _ in frames]
        highs = [ideal + arguments.bound + cycles for ideal, _, cycles, _ in frames]
        for index, (ideal, start, cycles, stream) in enumerate(frames):
            offset = start - ideal
            if offset < -arguments.bound:
                early += 1
                unexplained.append((port, stream, ideal, offset, "early"))
                continue
            if offset <= arguments.bound:
                continue
            late += 1
            best = worst_interval(frames, lows, highs, index, arguments.bound, arguments.reach)
            if best is not None and best[0] > 0:
                explained += 1
            else:
                unexplained.append((port, stream, ideal, offset,
                                    f"best interval short by {-best[0]} cycles" if best else "no interval"))
            if best is not None and (closest is None or best[0] > closest):
                closest = best[0]
            if best is not None and (worst_margin is None or best[0] < worst_margin[0]):
                worst_margin = (best[0], port, stream, ideal, offset, best[1], best[2], best[3])

    total = sum(len(frames) for frames in ports.values())
    print(f"feasibility: {total} departures, {late} late and {early} early beyond {arguments.bound} cycles")
    print(f"feasibility: {explained} of {late} late departures lie in an infeasible interval")
    if closest is not None:
        print(f"feasibility: largest excess of needed over available cycles around a late departure {closest}")
    if worst_margin is not None:
        excess, port, stream, ideal, offset, a, b, needed = worst_margin
        print(f"feasibility: smallest excess {excess} cycles (port {port}, stream {stream}, ideal {ideal}, "
              f"offset +{offset}, interval {a} to {b} needs {needed} of {b - a} cycles)")
    for port, stream, ideal, offset, reason in unexplained[:20]:
        print(f"unexplained: port {port} stream {stream} ideal {ideal} offset {offset:+d}, {reason}")
    if unexplained:
        print(f"FAIL feasibility: {len(unexplained)} departures beyond the bound are not explained by load")
        return 1
    print("PASS feasibility")
    return 0


if __name__ == "__main__":
    sys.exit(main())
