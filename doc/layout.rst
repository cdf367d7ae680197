======
Layout
======

1 Design flow
=============

The design is laid out unit by unit. A unit is a module at the first
instance level under ``jsn_top``, and each is taken on its own through the
stock OpenROAD flow for IHP SG13G2, from synthesis to the final report, with
the SRAM macros, both timing corners and the clock of 64 MHz. ``make pnr``
runs every unit of the table in ``syn/pnr.mk`` in turn and then
``syn/report.py``, which prints one line per unit. ``make pnr UNITS="..."``
runs a subset. Each run uses ``nproc`` cores unless ``PNR_CORES`` is given.

A unit passes when every signal net is routed, the router reports no DRC
violation, and neither setup nor hold slack is negative at the slow or the
fast corner. The target fails when a unit does not pass, when the flow of a
unit fails, or when a report or one of its sections is missing.

The files are listed in the table below.

============================ ===================================================
File                         Content
============================ ===================================================
``syn/pnr.mk``               Target ``pnr``, with the table of units and their sizes
``syn/config.mk``            Flow configuration shared with ``make synth``, and the floorplan of each unit
``syn/constraints.sdc``      Clock and port delays, shared with ``make synth``
``syn/pdn.tcl``              Power grid with the SRAM macro straps
``syn/pnr_repair.tcl``       Buffer limit of the flow's timing repair
``syn/pnr_report.tcl``       Per-corner summary, written by the flow's final report step
``syn/report.py``            Reader of the summaries and of the router's DRC count
============================ ===================================================

Each unit is built in ``$(BUILD)/pnr/<unit>``, with the flow's log in
``flow.log`` there, and the table of the last run is kept in
``$(BUILD)/pnr/units.txt``.

2 Units and sizes
=================

A unit is selected by ``JSN_UNIT`` in ``syn/config.mk``, which makes the
module the flow's top and flattens it. A unit past 40,000 cells at full size
is laid out with ``JsnCfgSmall``. For such a unit ``JSN_SIZE=small`` passes
``JsnCfgSmall`` to the unit's ``Cfg`` parameter (``VERILOG_TOP_PARAMS``), as
``jsn_top`` does in the reduced configuration. Every other parameter of a
unit keeps its default, the package type that ``jsn_top`` also uses. The
framers and the report receivers are laid out once, as port 0, because
``PortIndex`` only changes constants. The 13 clock gates are single library
cells and are not laid out on their own.

The units and their sizes are listed in the table below. A cell count is
that of the unit at full size, except where the row gives the reduced count
because no full-size count exists.

================ ======= ====================== ===============================
Unit             Size    Cells at full size     Source of the cell count
================ ======= ====================== ===============================
jsn_template_ram Full    641 and 9 macros       Flow synthesis of the unit
jsn_timebase     Full    About 470              ``make synth-small``
jsn_count_merge  Full    About 140              ``make synth-small``
jsn_report_fifo  Full    9,977 and 12 macros    Flow synthesis of the unit
jsn_stats        Full    85,670 and 20 macros   Flow synthesis of the unit
jsn_regs         Reduced 102,957 and 2 macros   Flow synthesis of the unit
jsn_pathrate     Reduced 83,299                 ``make synth``, earlier release
jsn_report_rx    Full    31,161 and 8 macros    Flow synthesis of the unit
jsn_framer       Reduced 108,935 at reduced     ``make synth-small``
jsn_port_guard   Full    About 2,600            ``make synth-small``
jsn_ingest       Full    83,713                 Flow synthesis of the unit
jsn_bufmgr       Reduced 59,187 at reduced      ``make synth-small``
jsn_dram_rd      Reduced 60,700 at reduced      ``make synth-small``
jsn_pacer        Reduced 101,292                ``make synth``, earlier release
jsn_retx         Full    Not counted            None
================ ======= ====================== ===============================

3 Flow settings
===============

The settings beyond those of synthesis (``doc/synthesis.rst``, section 1) are
listed in the table below.

======================== ========================================================
Setting                  Value
======================== ========================================================
Corners                  Slow (1.08 V, 125 C) and fast (1.32 V), standard cells and macros
Hold margin              0.2 ns (``HOLD_SLACK_MARGIN``)
Placement density        0.60
Macro placement          The flow's macro placer, with the halo of section 4
Parasitics               OpenRCX with the platform's rules, on the routed unit
Timing repair            Buffers up to 60 % of the instances (``syn/pnr_repair.tcl``)
Cores                    ``nproc``, or ``PNR_CORES``
======================== ========================================================

The flow's timing repair stops by default once its buffers reach 20 % of the
instances. The time-of-day input of ``jsn_timebase`` goes straight to 64
registers, and each bit needs hold buffers to wait out the insertion delay of
the clock tree, which takes the small unit past that limit. The limit is
raised for every unit, and the hold target is unchanged.

Every port of a unit carries the minimum and maximum delays of
``doc/synthesis.rst``, section 2, including ``rst_n``, which inside
``jsn_top`` comes from the reset synchronizer's register.

4 Floorplan and power grid
==========================

Each unit has a fixed die, with the core 20 um inside it for the power ring.
The SRAM pins lie along one long edge of the macro in Metal2, and a signal
cannot cross a macro on Metal2 to Metal4. Over a macro only Metal5 is free
for signals, and a third of it is taken by the straps of the macro grid.
Routes can pass a macro vertically only beside it, so the macros stand in
two columns at the left and right edges of the core with a band between
them for the logic and the vertical routes.

The macros of ``jsn_template_ram`` and ``jsn_report_fifo`` are placed by
``syn/place_macros.tcl`` on a grid given in ``syn/config.mk``
(``jsn_macro_grid``). Every macro is in R0, with its pins on its lower
edge, so the channel under a macro holds its own pins only and opens onto
the band at one end. The flow's macro placer then finds no macro to place.
For the other units the macro placer places the macros with the halo of
the floorplan table, and it may flip macros so that two rows of pins face
each other in one channel.

The floorplans of the units that have been laid out, and of
``jsn_stats``, are listed in the table below. The other units are sized in
``syn/config.mk`` from the synthesis area of the whole design, and their
floorplans have not been tried.

==================== ============= ============= ===============
Unit                 Die (um)      Core (um)     Halo (um)
==================== ============= ============= ===============
jsn_template_ram     1900 x 1800   1860 x 1760   Not used
jsn_timebase         200 x 200     160 x 160     20 x 20
jsn_count_merge      160 x 160     120 x 120     20 x 20
jsn_report_fifo      2200 x 2000   2160 x 1960   Not used
jsn_stats            2300 x 2100   2260 x 2060   20 x 60
==================== ============= ============= ===============

The macro grids are listed in the table below. The x positions are those
of the lower left corners of the two columns, and the channel is the space
under each row of pins. The left column is filled from the bottom first, in
the order of the macros' column indices, then the right column.

================ ============ =========== ===== ===== ======= ======== =========
Unit             Macro        Column x    Row y Pitch Channel Left,    Above the
                              (um)        (um)  (um)  (um)    right    top row
================ ============ =========== ===== ===== ======= ======== =========
jsn_template_ram 1P 256x64    40, 1076    123   359.1 240     5, 4     102 um
jsn_report_fifo  2P 256x32    41, 1457    182   298.6 162     6, 6     168 um
================ ============ =========== ===== ===== ======= ======== =========

The standard cell grid is that of the platform, with Metal1 rails, TopMetal1
and TopMetal2 stripes and a ring on both. The macro supply pins ``VDD!`` and
``VDDARRAY!`` are joined to ``VDD`` and ``VSS!`` to ``VSS``. Over each macro,
Metal5 straps 2 um wide at a pitch of 12 um cross its vertical Metal4 supply
bars, and vias join them down to the bars and up to the TopMetal1 stripes.

5 Results per unit
==================

The layouts below were run on a copy of the RTL of commit 8445ef8 with the
``syn/`` files of this release, by ``make pnr UNITS=<unit> PNR_CORES=3`` on a
machine shared with other builds. The routed units are listed in the table
below, as printed by ``syn/report.py``. Slack is in ns, given as the worst
slack and the total negative slack, from the extracted parasitics of the
routed unit. Cells exclude fill, tap and decap cells, and the utilization is
the cell and macro area over the core area.

========================= ================ ================
Figure                    jsn_timebase     jsn_count_merge
========================= ================ ================
Size                      Full             Full
Cells                     911              346
Macros                    0                0
Area (um2)                17,128           5,249
Utilization               69 %             37 %
Slow setup WNS / TNS      7.170 / 0.000    6.461 / 0.000
Slow hold WNS / TNS       0.399 / 0.000    0.768 / 0.000
Fast setup WNS / TNS      9.835 / 0.000    7.152 / 0.000
Fast hold WNS / TNS       0.193 / 0.000    0.257 / 0.000
Router DRC violations     0                0
Every net routed          Yes (1,013 nets) Yes (404 nets)
========================= ================ ================

``jsn_count_merge`` was laid out by ``make pnr UNITS="jsn_count_merge
jsn_report_fifo" PNR_CORES=3`` on a copy of commit 4bd4a7c, and its figures
were read by ``syn/report.py --pnr``. It passes, with its worst setup path
from the port ``port1_i`` to ``merged_o``.

``jsn_port_guard`` was laid out by ``make pnr UNITS=jsn_port_guard
PNR_CORES=2`` on a copy of commit 7dcb1b6, with the engine reset
synchronized for both edges and the guard's select register, beside other
builds, and its figures were read by ``syn/report.py --pnr``. It passes, as
in the table below. The guard's RTL has not changed since that commit.

========================= ================
Figure                    jsn_port_guard
========================= ================
Size                      Full
Cells                     16,473
Macros                    0
Area (um2)                259,842
Utilization               28 %
Slow setup WNS / TNS      3.665 / 0.000
Slow hold WNS / TNS       0.466 / 0.000
Fast setup WNS / TNS      6.035 / 0.000
Fast hold WNS / TNS       0.191 / 0.000
Router DRC violations     0
Every net routed          Yes
========================= ================

``jsn_report_rx`` was laid out by ``make pnr UNITS=jsn_report_rx
PNR_CORES=2`` on a copy of commit d94dc84, beside other builds, and its
figures were read by ``syn/report.py --pnr``. It passes, as in the table
below. The receiver's RTL has not changed since that commit. Its first
detailed routing ended without violations, and the routing after the
flow's antenna repair ended without violations as well.

========================= ================
Figure                    jsn_report_rx
========================= ================
Size                      Full
Cells                     31,161
Macros                    8
Area (um2)                1,343,872
Utilization               44 %
Slow setup WNS / TNS      0.785 / 0.000
Slow hold WNS / TNS       0.224 / 0.000
Fast setup WNS / TNS      5.992 / 0.000
Fast hold WNS / TNS       0.091 / 0.000
Router DRC violations     0
Every net routed          Yes
========================= ================

``jsn_timebase`` passes. Its worst setup path runs from the port
``cfg_wr_i`` to the tick divider's count (``remaining_q``), and
its worst hold path at the fast corner is the cycle counter's own feedback
(``cycle_q[30]``). The flow added 164 hold buffers at the clock tree step.

``jsn_template_ram`` was laid out by ``make pnr UNITS=jsn_template_ram
PNR_CORES=2`` on a copy of commit e4de154 with the macro grid of section 4,
beside other builds, and its figures were read by ``syn/report.py --pnr``.
It is routed without violations but does not pass, because its worst setup
slack at the slow corner is negative, as in the table below.

========================= ================
Figure                    jsn_template_ram
========================= ================
Size                      Full
Cells                     3,766
Macros                    9
Area (um2)                871,963
Utilization               27 %
Slow setup WNS / TNS      -0.233 / -0.233
Slow hold WNS / TNS       0.487 / 0.000
Fast setup WNS / TNS      6.084 / 0.000
Fast hold WNS / TNS       0.201 / 0.000
Router DRC violations     0
Every net routed          Yes (4,379 nets)
========================= ================

Its first detailed routing had 2,533 violations after iteration 0 and none
after iteration 7, and the two routings after the flow's antenna repair
ended without violations. The flow took 35 minutes, 14 of them in detailed
routing. The failing path runs from the port ``cfg_wr_valid_i`` through the
write decode and the address multiplexer to ``A_ADDR[6]`` of the macro of
column 4, the top left one. It holds eight hold delay cells
(``sg13g2_dlygate4sd3_1``) from the clock tree step, and two of them drive
the address wires across the die with slews of 1.4 and 1.8 ns. The repair
after global routing is skipped for this unit (section 9), so nothing
resized them once the wires were known.

The units in the table below had not finished when this document was
written. Their figures are the flow's own metrics after the stage named,
worst over both corners, and are not results.

==================== ============================================================
Unit                 State
==================== ============================================================
jsn_ingest           On a copy of commit de0534c with the incremental repair skipped as for ``jsn_template_ram`` (``syn/config.mk``), die 2000 x 2200 um at 50 % utilization: global routing without overflow, then 69,781, 38,948 and 36,259 violations after the first three detailed routing iterations (about four hours), on 2 cores beside other builds, still running when this was written. The first attempt stopped with GRT-0183 in the incremental global route after the repair of the routed unit.
jsn_stats            Not run this time. On a copy of commit de0534c the macro placer stopped with MPL-0065 (the cells do not fit the placement area). Its floorplan of section 4 was sized for about 39,000 cells, and the unit has 85,670 cells (1.32 mm2 after the floorplan step, 2.2 mm2 at the density of 0.60) and 20 macros (4 of 2P 512x32 and 16 of 2P 256x32, 2.14 mm2), against a core of 4.66 mm2. A die that fits has not been chosen or tried.
jsn_report_fifo      Macro grid of section 4, on a copy of commit e4de154, 2 cores beside other builds. Global routing without overflow after 17 extra iterations, then 18,118 detailed routing violations after iteration 0 (Metal2 shorts 7,237 and spacing 5,916, Metal3 shorts 2,362), about 21 minutes an iteration. The machine's disk filled during iteration 1, the stage log could not be written, and the route stage stopped with an error. The violations were not located, because the router writes its first DRC report at iteration 5. A first attempt with 32 um above the top row stopped with GRT-0116 (24 overflows above the top right macro).
==================== ============================================================

``make pnr`` over the whole table has not been run, so the release does not
yet pass it.

6 Units not laid out
====================

The units in the table below were not laid out in this release.

==================== ===============================================================
Unit                 Reason
==================== ===============================================================
jsn_retx             Being redesigned for timing and retransmission
jsn_bufmgr           Being changed
jsn_regs             Not reached, floorplan not tried
jsn_pathrate         Not reached, floorplan not tried
jsn_framer           Not reached, floorplan not tried
jsn_count_merge      Not reached, floorplan not tried
jsn_dram_rd          Not reached, floorplan not tried
jsn_pacer            Not reached, floorplan not tried
==================== ===============================================================

7 Gate-level simulation
=======================

The gate-level targets run on the netlists of synthesis and are described
in ``doc/synthesis.rst``, section 9.

8 Power
=======

Power is measured unit by unit on the routed layouts, because the design
is laid out unit by unit and each routed unit is flattened. The activity of
a unit comes from the top-level testbench. ``make power-trace`` builds the
RTL testbench once more with ``dv/gls/jsn_power_trace.sv``, which is bound
into ``jsn_top`` and into each routed unit and writes the values at its
inputs at every clock edge. It runs ``measure_throughput`` for full load and
``idle_gates`` for idle, whose idle window has the streams enabled without
traffic, reports or APB accesses.

``make power`` (``dv/gls/power_replay.py``) then replays each unit's trace
into its routed netlist (``6_final.v``) in Icarus from the first cycle, so
that the reset is replayed too, and dumps a VCD of the netlist over a window
of 4,096 cycles (``POWER_WINDOW``). The windows are chosen from the trace of
``jsn_top``, as listed in the table below.

======== ====================== ===================================================
Load     Test                   Window
======== ====================== ===================================================
Full     ``measure_throughput`` Centred in the span in which either egress port sends
Idle     ``idle_gates``         Ends 1,000 cycles before the end of the longest run
                                without APB access, ingest, report, egress or AXI
                                request
======== ====================== ===================================================

OpenSTA reads the unit's netlist, SDC and SPEF of the routed layout, the
typical-corner Liberty files (1.20 V, 25 C) of the cells and macros, and
the VCD (``read_vcd``), and ``report_power`` gives the total of each unit
and load. The routed layouts are read from ``PNR_RESULTS``. A unit without a
routed layout, a trace or a power report is printed as not measured and
fails the target, and it never counts as zero. The traces are taken from the
RTL, so the replay sees the same inputs as the netlist would at every clock
edge but not the glitches of the logic that drives them.

The trace is sampled on the unit's own clock. This is exact for the units
on the free-running clock (``jsn_timebase``, ``jsn_count_merge``,
``jsn_regs`` and ``jsn_port_guard``), and only ``jsn_timebase`` and
``jsn_count_merge`` have a bind so far. A unit behind a clock gate needs
the edges that its gate passes recorded on the free-running clock and
replayed on a gated clock, which has not been written, because the idle
power of such a unit is mostly that of its gated clock.

Idle and full-load power have not been measured in this release. ``make
power-trace`` was not run, because the machine's build slots were taken,
so no unit has traces. The replay and the OpenSTA step of ``make power``
were run on hand-made random traces of ``jsn_count_merge`` only, to check
the flow (974 pins annotated from the VCD), and those figures are not
results. Every unit is therefore not measured, as listed in the table
below.

==================== ====================================================
Unit                 State
==================== ====================================================
jsn_count_merge      Routed, bind written, no trace recorded
jsn_timebase         Bind written, no routed layout under ``PNR_RESULTS`` when this was written
jsn_report_fifo      Not routed, behind a clock gate (see above)
jsn_report_rx        Routed, behind a clock gate, no bind yet
jsn_port_guard       Routed, no bind yet
Every other unit     Not laid out (section 6)
==================== ====================================================

9 Known issues
==============

* Four units pass (section 5). ``make pnr`` over the whole table has not
  been run.
* ``jsn_template_ram`` is routed without violations but fails setup at the
  slow corner by 0.233 ns (section 5). Its earlier floorplans, placed by the
  macro placer, overflowed in global routing (halo of 20 um, die 1900 x
  1100 um), left no tiling (1900 x 1500 um, halo 20 x 150 um), or routed
  globally (1900 x 1800 um, halo 20 x 100 um) and then held at 3 detailed
  routing violations from iteration 21 on a copy of commit e4de154. Those
  3 sat at the lower left corner of the macro of column 6, a Metal2 short
  to the via stack of the ``VDD`` TopMetal1 stripe at x = 1054 um and two
  Metal5 shorts over the macro, where the channel that it shared with the
  facing pins of column 5 opened onto the band. The macro grid of section
  4 removes that channel. The incremental global route after the repair of
  that floorplan stopped with ``GRT-0183``, so ``syn/config.mk`` skips the
  repair for this unit and for ``jsn_ingest``, and the failing path is one
  that the repair would resize. Whether ``GRT-0183`` recurs on the macro
  grid has not been tried.
* ``jsn_report_fifo`` has not finished detailed routing on the macro grid
  (section 5). Its 2P macros have pins down to 0.51 um apart on the Metal2
  pitch of 0.48 um, and 3,192 of its 5,103 tie cells sit within 15 um of a
  pin edge, which may explain the Metal2 shorts. This has not been checked
  against a DRC report.
* Pin access in detailed routing took about 25 minutes for 425 cell patterns
  of ``jsn_timebase`` on the shared machine.
* The floorplans of every unit except those that were laid out are untried
  estimates.
