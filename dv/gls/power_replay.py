#!/usr/bin/env python3
# ==========================================================================
# power_replay.py : routed unit power from replayed input traces
# ==========================================================================
"""Replay recorded unit inputs into routed netlists and report their power.

For every unit and load, the trace that jsn_power_trace.sv wrote in the RTL
simulation drives the routed netlist in Icarus from the first cycle, so the
reset is replayed too, and a VCD of the netlist is dumped over one window.
OpenSTA then reads the netlist, its SDC and SPEF and the VCD, and
report_power gives the total. A unit without a routed layout, a trace, or
a power report is printed as not measured.
"""

import argparse
import glob
import os
import re
import subprocess
import sys

PERIOD_PS = 15625
QUIET_MARGIN = 1000


# --------------------------------------------------------------------------
# Traces
# --------------------------------------------------------------------------

def read_trace(path):
    with open(path, encoding="utf-8") as trace:
        header = trace.readline().split()
        if len(header) < 3 or header[0] != "#":
            raise ValueError(f"{path}: no header line")
        width = int(header[1])
        names = header[2:]
        lines = [line.strip() for line in trace if line.strip()]
    return width, names, lines


def top_flags(path):
    width, names, lines = read_trace(path)
    if width != len(names):
        raise ValueError(f"{path}: {width} bits for {len(names)} names")
    values = []
    for line in lines:
        if re.search(r"[xXzZ]", line):
            values.append(None)
        else:
            values.append(int(line, 16))
    return names, values


def full_window(names, values, length):
    """Middle of the span in which either egress port sends."""
    egress = 1 << (len(names) - 1 - names.index("m_egress_tvalid"))
    busy = [index for index, value in enumerate(values) if value is not None and value & egress]
    if not busy:
        raise ValueError("no egress traffic in the full-load trace")
    start = (busy[0] + busy[-1] - length) // 2
    if start < busy[0] or start + length > busy[-1]:
        raise ValueError("egress traffic spans fewer cycles than the window")
    return start


def idle_window(values, length):
    """End of the longest run without any traffic or APB access."""
    best_start, best_length, run_start = 0, 0, None
    for index, value in enumerate(values + [1]):
        quiet = value == 0
        if quiet and run_start is None:
            run_start = index
        if not quiet and run_start is not None:
            if index - run_start > best_length:
                best_start, best_length = run_start, index - run_start
            run_start = None
    if best_length < length + QUIET_MARGIN:
        raise ValueError(f"longest quiet run is {best_length} cycles")
    return best_start + best_length - QUIET_MARGIN - length


def activity(names, values, start, length):
    counts = {name: 0 for name in names}
    for value in values[start:start + length]:
        for bit, name in enumerate(names):
            if value is not None and value >> (len(names) - 1 - bit) & 1:
                counts[name] += 1
    return ", ".join(f"{name} {counts[name] / length:.2f}" for name in names)


# --------------------------------------------------------------------------
# Netlist ports
# --------------------------------------------------------------------------

def port_widths(netlist, unit):
    with open(netlist, encoding="utf-8") as source:
        text = source.read()
    match = re.search(rf"^module {re.escape(unit)}\b.*?^endmodule", text, re.S | re.M)
    if not match:
        raise ValueError(f"{netlist}: no module {unit}")
    widths = {}
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\?\S+?)\s*;", match.group(0), re.M):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        widths[name] = (direction, width)
    return widths


# --------------------------------------------------------------------------
# Replay testbench
# --------------------------------------------------------------------------

def write_replay(path, unit, widths, names, width, trace, vcd, start, length):
    connections, position = [], width
    for name in names:
        if name not in widths or widths[name][0] != "input":
            raise ValueError(f"{unit}: no input {name} in the routed netlist")
        size = widths[name][1]
        connections.append(f"      .{name}(values[{position - 1}:{position - size}])")
        position -= size
    if position != 0:
        raise ValueError(f"{unit}: the trace has {width} bits, the named inputs {width - position}")
    clocks = [name for name, (direction, _) in widths.items()
              if direction == "input" and name not in names]
    if clocks != ["clk"]:
        raise ValueError(f"{unit}: inputs without a trace: {' '.join(clocks)}")
    connections.insert(0, "      .clk(clk)")
    port_list = ",\n".join(connections)
    text = f"""// Written by dv/gls/power_replay.py
`timescale 1ps / 1ps

module power_replay;
  reg clk = 1'b0;
  reg [{width - 1}:0] values;
  reg [8*{max(width, 512) + 16}:1] line;
  integer file;
  integer status;
  integer cycle;

  initial forever begin
    #{PERIOD_PS // 2} clk = 1'b1;
    #{PERIOD_PS - PERIOD_PS // 2} clk = 1'b0;
  end

  {unit} u_unit (
{port_list}
  );

  // Each line holds the inputs that the clock edge of its cycle samples
  initial begin
    file = $fopen("{trace}", "r");
    status = $fgets(line, file);
    for (cycle = 0; cycle < {start + length}; cycle = cycle + 1) begin
      status = $fscanf(file, "%h\\n", values);
      if (status != 1) begin
        $display("FAIL replay: trace ends at cycle %0d", cycle);
        $finish;
      end
      if (cycle == {start}) begin
        $dumpfile("{vcd}");
        $dumpvars(0, u_unit);
      end
      @(posedge clk);
      #1000;
    end
    $display("PASS replay: %0d cycles from cycle {start}", {length});
    $finish;
  end
endmodule
"""
    with open(path, "w", encoding="utf-8") as output:
        output.write(text)


# --------------------------------------------------------------------------
# OpenSTA
# --------------------------------------------------------------------------

STA_SCRIPT = """\
foreach library {{{libraries}}} {{
  read_liberty $library
}}
read_verilog {netlist}
link_design {unit}
read_sdc {sdc}
read_spef {spef}
read_vcd -scope power_replay/u_unit {vcd}
report_power -digits 6
"""


def run(command, log):
    with open(log, "w", encoding="utf-8") as output:
        return subprocess.run(command, stdout=output, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL, check=False).returncode


def total_power(report):
    with open(report, encoding="utf-8") as text:
        for line in text:
            fields = line.split()
            if fields and fields[0] == "Total" and len(fields) >= 5:
                return float(fields[4])
    return None


def measure(arguments, unit, load, start, folder):
    results = glob.glob(os.path.join(arguments.pnr, unit, "results", "ihp-sg13g2", "*", "base"))
    if len(results) != 1:
        return None, "no routed layout"
    base = results[0]
    files = {kind: os.path.join(base, f"6_final.{kind}") for kind in ("v", "sdc", "spef")}
    missing = [path for path in files.values() if not os.path.exists(path)]
    if missing:
        return None, f"no {os.path.basename(missing[0])}"
    traces = glob.glob(os.path.join(arguments.traces, load, f"*.{unit_instance(unit)}.*trace"))
    if len(traces) != 1:
        return None, f"{len(traces)} traces of the unit"

    work = os.path.join(folder, unit, load)
    os.makedirs(work, exist_ok=True)
    width, names, _ = read_trace(traces[0])
    widths = port_widths(files["v"], unit)
    vcd = os.path.join(work, "activity.vcd")
    write_replay(os.path.join(work, "replay.v"), unit, widths, names, width, traces[0], vcd,
                 start, arguments.window)
    if run(["iverilog", "-g2012", "-gno-specify", "-o", os.path.join(work, "replay.vvp"),
            "-s", "power_replay", os.path.join(work, "replay.v"), files["v"],
            *arguments.models], os.path.join(work, "compile.log")) != 0:
        return None, f"replay compile failed, see {work}/compile.log"
    run(["vvp", "-n", os.path.join(work, "replay.vvp")], os.path.join(work, "replay.log"))
    with open(os.path.join(work, "replay.log"), encoding="utf-8") as log:
        if not any(line.startswith("PASS replay") for line in log):
            return None, f"replay failed, see {work}/replay.log"

    script = os.path.join(work, "power.tcl")
    with open(script, "w", encoding="utf-8") as output:
        output.write(STA_SCRIPT.format(libraries=" ".join(arguments.liberty), netlist=files["v"],
                                       unit=unit, sdc=files["sdc"], spef=files["spef"], vcd=vcd))
    report = os.path.join(work, "power.rpt")
    run(["sta", "-no_init", "-no_splash", "-exit", script], report)
    power = total_power(report)
    if power is None:
        return None, f"no total in {report}"
    return power, ""


def unit_instance(unit):
    """Instance name of the unit under jsn_top, as in the trace file name."""
    return "u_" + unit[len("jsn_"):]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--traces", required=True, help="folder with full/ and idle/")
    parser.add_argument("--pnr", required=True, help="folder of the routed units")
    parser.add_argument("--work", required=True)
    parser.add_argument("--window", type=int, default=4096)
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--models", nargs="+", required=True)
    parser.add_argument("--units", nargs="+", required=True)
    arguments = parser.parse_args()

    starts = {}
    for load, choose in (("full", full_window), ("idle", idle_window)):
        top = glob.glob(os.path.join(arguments.traces, load, "*.u_dut.u_power_trace.trace"))
        if len(top) != 1:
            sys.exit(f"FAIL power: {len(top)} traces of jsn_top in {arguments.traces}/{load}")
        names, values = top_flags(top[0])
        if load == "full":
            starts[load] = choose(names, values, arguments.window)
        else:
            starts[load] = choose(values, arguments.window)
        print(f"power: {load} window from cycle {starts[load]}, {arguments.window} cycles, "
              f"activity {activity(names, values, starts[load], arguments.window)}")

    print(f"{'Unit':<18} {'Full (mW)':>12} {'Idle (mW)':>12} {'Idle/full':>10}")
    failed = False
    for unit in arguments.units:
        figures, notes = {}, []
        for load in ("full", "idle"):
            power, note = measure(arguments, unit, load, starts[load], arguments.work)
            figures[load] = power
            if note:
                notes.append(f"{load}: {note}")
        if figures["full"] is None or figures["idle"] is None:
            failed = True
            print(f"{unit:<18} not measured ({'; '.join(notes)})")
            continue
        ratio = figures["idle"] / figures["full"]
        print(f"{unit:<18} {figures['full'] * 1e3:>12.4f} {figures['idle'] * 1e3:>12.4f} "
              f"{ratio:>9.1%}")
    if failed:
        print("FAIL power: some units not measured")
        sys.exit(1)
    print("PASS power: every unit measured")


if __name__ == "__main__":
    main()
