===========================
Synthesis and static timing
===========================

1 Design flow
=============

The full-size design (``jsn_top`` with ``JsnCfgFull``) is synthesized by the
stock OpenROAD flow for IHP SG13G2 and its netlist is timed by OpenSTA at the
slow corner against the 64 MHz clock. ``make synth`` runs both steps and then
``syn/report.py``, which prints the table of section 3 and the paths of
section 4. ``make synth-small`` does the same for the reduced configuration
(``JsnCfgSmall``) through the synthesis wrapper ``syn/jsn_synth_small.sv``.
Either target fails when the flow, OpenSTA or the report reader fails, or
when a report or one of its sections is missing. A negative slack is printed
in the table and does not fail the target.

The files are listed in the table below.

============================ ===================================================
File                         Content
============================ ===================================================
``syn/config.mk``            Flow configuration, shared with ``make pnr``
``syn/constraints.sdc``      Clock and port delays
``syn/synth.mk``             Targets ``synth``, ``synth-small`` and ``synth-unit``, OpenSTA script
``syn/unit_timing.tcl``      Buffering and timing of one unit for ``synth-unit``
``syn/report.py``            Reader of the OpenSTA summary
``syn/cell_kinds.py``        Cells of a netlist by unit and by kind
``syn/jsn_synth_small.sv``   Wrapper that selects ``JsnCfgSmall``
``syn/pnr.mk`` and others    Layout unit by unit (``doc/layout.rst``)
============================ ===================================================

The flow settings are listed in the table below.

======================== ========================================================
Setting                  Value
======================== ========================================================
Front end                slang (``SYNTH_HDL_FRONTEND``), define ``JSN_SRAM_MACROS``
Synthesis                ``SYNTH_ARGS = -noabc``, every module kept (``SYNTH_HIERARCHICAL``)
Memories                 Arrays over 4,096 bits are SRAM macros behind ``jsn_ram_sp`` and ``jsn_ram_1r1w``, smaller arrays are flops
Timing corner            Slow, 1.08 V and 125 C, standard cells and macros
Clock                    ``clk``, 15.625 ns, ideal
Wires                    None (no parasitics and no wire load model)
Cores                    ``NUM_CORES = 4``
Build folder             ``build/synth/`` (reports in ``build/synth/sta_full/``)
======================== ========================================================

Synthesis of the full size takes about 27 minutes and 1.3 GB in Yosys, and
the timing run about 2 minutes.

``make synth-unit UNIT=<module>`` synthesizes one unit under ``jsn_top`` on
its own, at full size or with ``UNIT_SIZE=small`` in the reduced
configuration, with the flow settings above. OpenROAD then reads the netlist
in the unit's floorplan from ``syn/config.mk``, buffers it with
``repair_design`` and times it at the slow corner (``syn/unit_timing.tcl``).
The unit's ports carry the delays of section 2, and the reset is taken out
of setup timing. Buffering places no cell, so wire delay is still left out.
The target prints the report ``build/synth_unit/<unit>_<size>/unit.rpt``,
whose lines are listed in the table below, and writes the ten worst paths
after buffering to ``paths.rpt`` beside it. It fails when the flow or
OpenROAD fails or when a line of the report is missing.

======================= ===================================================
Line                    Content
======================= ===================================================
``cells``               Standard cells and macros of the unit
``flops``               Edge-triggered registers
``macros``              SRAM macros
``area``                Cell and macro area in um2
``[kinds]``             Count and area of each library cell, drive strength
                        dropped (``dfrbp``, ``mux2``, ``xor2``, ``a21oi``)
``wns_unbuffered``      Worst setup slack of the netlist as synthesized
``wns_buffered``        Worst setup slack after ``repair_design``
``tns_buffered``        Total negative slack after ``repair_design``
``failing_endpoints``   Endpoints with negative slack after ``repair_design``
======================= ===================================================

``syn/cell_kinds.py <netlist>`` counts the library cells of the netlist of
``make synth`` (``build/synth/results/ihp-sg13g2/jsn_top/base/1_2_yosys.v``)
by unit and by kind, in the groups flops, latches, multiplexers, XOR and
XNOR gates, AND-OR gates, simple gates, inverters and buffers, and macros.
``--depth 2`` or ``--depth 3`` counts the modules inside each unit. Adders,
comparators and XOR trees all map to XOR, XNOR and AND-OR gates, so the
module that holds them tells them apart.

2 Constraints
=============

Every port except ``clk`` carries separate minimum and maximum delays, the
reset inputs included. Both sides of every interface are taken to be
registers in the neighbouring blocks, and for a unit laid out on its own the
reset comes from the register of the reset synchronizer. The values are listed in the table below.

============== ========= ========= ===============================================
Ports          Min (ns)  Max (ns)  Reason
============== ========= ========= ===============================================
Inputs         0.1       4.0       Max covers the driving register's clock-to-output at the slow corner and a route of a few millimetres. Min is that register's fastest clock-to-output with no route credited.
Outputs        -0.1      4.0       Max covers the route to the receiving register and its setup time. Min holds the old value 0.1 ns past the edge for the receiver's hold time.
============== ========= ========= ===============================================

Inputs are driven by ``sg13g2_buf_4`` and every output carries 6 fF.

The reset is not timed before placement. The synchronized reset is one
unbuffered net of about 30,000 loads until placement, with a transition of
hundreds of nanoseconds that would spread into every gate it reaches. The
synthesis timing run therefore takes the reset synchronizer out of timing,
which makes the reset ideal, and turns recovery and removal checks off. The
endpoints that the reset reaches through logic are counted first and the
count is printed (section 3).

3 Results per unit
==================

3.1 Full size on this release
-----------------------------

``make synth`` was run on the RTL of commit e3702b7, the start of this
release. The registered port inputs, the retransmit scheduler's load stage,
the statistics counter RAMs, the buffer manager split and the pacer changes
came later and are not in these figures (section 3.3 gives the units
synthesized alone after them). The netlist is not buffered before
placement, so a net of high fanout gives a slack far below what a placed
design shows (46,336 pins exceed the Liberty slew limit), and 33,144
endpoints reached from the reset synchronizer through logic are not timed.
The figures are listed in the table below, with the setup slack at the slow
corner and 64 MHz.

======================= ========= ============ ======== ======== ========== ===========
Unit                    Cells     Area (um2)   Flops    Macros   WNS (ns)   Failing
======================= ========= ============ ======== ======== ========== ===========
(top)                   169       2,099        0        0        8.692      0
13 clock gates          13        403          0        0        -5.133     1
g_port[0].u_framer      125,701   33,810,185   13,431   72       4.850      0
g_port[1].u_framer      125,588   33,811,945   13,431   72       4.469      0
g_report[0].u_report_rx 21,388    1,245,838    4,976    8        4.321      0
g_report[1].u_report_rx 21,151    1,244,647    4,976    8        4.028      0
u_bufmgr                68,942    4,128,704    8,230    32       2.799      0
u_count_merge           140       2,693        28       0        14.864     0
u_dram_rd               60,600    7,464,927    13,508   64       4.711      0
u_ingest                49,201    1,733,640    9,123    16       -73.811    1,157
u_pacer                 264,428   4,922,814    21,102   17       -27.543    5,361
u_pathrate              200,495   2,667,759    17,806   0        -38.168    1,477
u_port_guard            8,226     157,790      1,798    0        9.187      0
u_regs                  59,255    1,570,345    12,490   2        7.262      0
u_report_fifo           8,748     1,339,539    1,948    12       8.048      0
u_retx                  101,960   6,180,217    13,779   29       -31.586    2,179
u_stats                 150,040   3,525,015    15,661   12       -92.107    441
u_template_ram          828       846,231      12       9        4.076      0
u_timebase              474       11,295       161      0        10.052     0
Total                   1,267,347 104,666,082  152,460  353      -92.107    10,616
======================= ========= ============ ======== ======== ========== ===========

The failing clock gate is that of one unit (``g_gate[3]``), whose enable
arrives 5.1 ns late before buffering. The ingest segmenter's worst path is
the unregistered ``tkeep`` input, which the registered inputs remove
(``make synth-unit UNIT=jsn_ingest`` gives +2.04 ns after buffering). The
statistics unit's worst paths run through the 128-way selections of its
merged event counts, which the counter RAMs replace (section 3.3).

The units above 50,000 cells are broken down by library cell kind in the
table below, counted by ``syn/cell_kinds.py`` from the same netlist. Buffers
are those that Yosys and ABC place on nets of high fanout and between the
bits of wide assignments. Multiplexers are ``mux2`` and ``mux4`` cells. The
last column names the RTL structures that hold most of the flops and
multiplexers, read from the RTL and the array list of section 3.2. The
netlist was not traced cell by cell.

============= ========= ======== ======== ======== ======== =========================================
Unit          Cells     Buffers  Flops    Muxes    XOR      Largest structures
============= ========= ======== ======== ======== ======== =========================================
u_pacer       264,428   92,411   21,085   24,250   11,154   Per-stream tables of the wheel, ready lists
                                                            and counts with 128-way reads, deadline
                                                            and key comparators
u_pathrate    200,495   110,297  17,806   21,146   4,140    32 path buckets and rate laws in flops,
                                                            64-way bucket select, multipliers of the
                                                            rate law
u_stats       150,040   66,015   15,649   12,787   1,384    Merged event counts of 128 streams and 32
                                                            paths in flops (replaced by counter RAMs)
each framer   125,701   19,143   13,359   16,310   15,500   Header and checksum adder trees, payload
                                                            realignment shifter, 128 GF(2^8)
                                                            multipliers of the parity encoder
u_retx        101,960   18,219   13,750   20,403   1,341    N and wait arrays (4,096 bits each) and
                                                            the per-stream summary flops with their
                                                            selections
u_bufmgr      68,942    13,543   8,198    6,371    5,603    Holding registers, group table, address
                                                            arithmetic
u_dram_rd     60,600    8,362    13,444   15,076   1,237    Per-ID request state and beat routing
                                                            of 16 outstanding reads
u_regs        59,255    15,098   12,488   12,797   953      Shadow copies of the stream modes and the
                                                            path register copy with their read mux
============= ========= ======== ======== ======== ======== =========================================

3.2 Per-stream and per-path arrays
----------------------------------

The per-stream and per-path arrays were counted from the full-size RTL of
commit e3702b7, elaborated by Yosys with the slang front end up to ``proc``,
with every flop counted under the variable that it holds. No single
per-stream or per-path array kept in flops exceeds 4,096 bits. Every RAM
wrapper above 4,096 bits maps to macros, and the four wrappers of exactly
4,096 bits (the rate RAM of ``u_pacer/u_recip``, the ``N`` and wait RAMs of
``u_retx`` and the path bank of ``u_stats``) are built from flops inside the
wrapper. The modules whose per-stream and per-path arrays add up to more
than 4,096 bits of flops are listed in the table below.

=========================== ====== =================================================== =========================
Module                      Bits   Arrays, entries x bits                              Outcome
=========================== ====== =================================================== =========================
``jsn_stats_merge``         8,608  ``reclaim_q`` 128 x 26, ``drop_q`` 128 x 21,        Unchanged, other owner
                                   ``unrec_q`` and ``protocol_q`` 128 x 9,
                                   ``decrease_q`` 32 x 9
``jsn_pathrate``            8,512  ``level`` 64 x 58, ``last`` 64 x 32, ``depth``      Kept in flops
                                   and ``retx_rate`` 32 x 32, ``fraction`` 32 x 16,    (``unit_pathrate.rst``)
                                   six flags 32 x 1
``jsn_pathrate_law``        8,000  ``FLOOR``, ``CEILING``, ``RTT_LIMIT``, ``STEP``,    Kept in flops
                                   ``RATE_NOW``, ``SRTT``, last change 32 x 32,        (``unit_pathrate.rst``)
                                   ``LOSS_LIMIT`` 32 x 16, n and g 32 x 4, two
                                   flags 32 x 1
``jsn_regs_path``           7,456  ``RATE``, ``DEPTH``, ``FLOOR``, ``CEILING``,        Kept in flops in this
                                   ``RTT_LIMIT``, ``STEP`` 32 x 32,                    release (known issues)
                                   ``RETX_FRACTION``, ``LOSS_LIMIT`` 32 x 16, n and
                                   g 32 x 4, ``PORT`` 32 x 1
``jsn_pacer``               6,272  ``count`` 128 x 17, ``segment`` 128 x 8,            Unchanged, other owner
                                   ``path`` and ``path_b`` 128 x 5, ``state``
                                   128 x 3, ``age`` 128 x 2, nine flags 128 x 1
=========================== ====== =================================================== =========================

The per-stream arrays of every other module stay below 4,096 bits together,
the largest being ``jsn_bufmgr_group`` (``outstanding_q`` 128 x 2 x 6 and two
128 x 2 flags, 2,048 bits), ``jsn_retx`` (``segment_q``, ``path_a_q`` and
``layout_q``, 1,920 bits), each framer (``session_q`` 128 x 8 and
``path_seq_q`` 32 x 16, 1,536 bits), each parity encoder (``csum_q``
32 x 4 x 16 and the row metadata, 2,624 bits), each report parser
(``stream_session_q`` and ``stream_enable_q``, 1,152 bits), ``jsn_ingest``
(1,152 bits) and ``jsn_dram_rd`` (``segment_q``, 1,024 bits).

A 32-entry table fills an eighth of the shallowest two-port macro, so a
per-path table moved behind ``jsn_ram_1r1w`` takes more area than its flops
unless many fields share one row. The path copy of the register unit is read
and written only by APB accesses, so one single-port macro of 256 x 32 could
hold it. A version with that macro was built, but it looked the register up
in the APB setup phase, which the registered APB inputs of this release no
longer allow, so it is not in this release.

3.3 Units on their own
----------------------

``make synth-unit`` was run on the units in the table below, the framer and
the pacer in the reduced configuration (``UNIT_SIZE=small``) and the others
at full size. Cells and flops are those of the netlist before buffering, and
the slack is the worst setup slack at the slow corner. The target also
writes every failing endpoint after buffering, with the start of its worst
path, to ``endpoints.rpt`` beside ``unit.rpt``, and the groups of failing
endpoints below are counted from it. Commit 7dcb1b6 holds the RTL before
the changes described below, and the RTL of the statistics unit on 99a22e7
and of the register file on 10f7f84 is still that of 7dcb1b6.

================== ======= ======== ========== ====== ====== ========== ========== ========
Unit               Commit  Cells    Area (um2) Flops  Macros WNS unbuf. WNS buf.   Failing
================== ======= ======== ========== ====== ====== ========== ========== ========
``jsn_pacer``      7dcb1b6 113,889  1,623,693  9,398  0      -4.180     -4.285     1,104
``jsn_pacer``      10f7f84 117,351  1,626,390  9,398  0      -2.108     -2.368     625
``jsn_pacer``      d94dc84 117,537  1,620,337  9,215  0      -2.916     -3.037     696
``jsn_pacer``      30ea188 117,056  1,572,281  9,284  0      -0.812     -0.953     61
``jsn_pathrate``   7dcb1b6 197,577  2,592,846  17,809 0      -24.758    -22.880    748
``jsn_pathrate``   10f7f84 189,023  2,527,970  17,809 0      -25.370    -16.485    634
``jsn_pathrate``   da4c3a6 189,621  2,551,959  17,809 0      -23.960    -17.098    622
``jsn_pathrate``   873d343 215,118  2,688,940  18,468 0      -6.904     -2.144     163
``jsn_pathrate``   f30e390 229,595  2,783,339  18,435 0      -4.983     -4.067     2,476
``jsn_stats``      99a22e7 85,670   3,372,521  9,683  20     0.964      0.964      0
``jsn_regs``       10f7f84 114,105  1,906,725  12,547 2      -98.215    6.007      0
================== ======= ======== ========== ====== ====== ========== ========== ========

The statistics unit and the register file meet timing after buffering. The
worst path of the statistics unit runs from a counter RAM of the departure
bank through the 64-bit addition into its last-word register
(``last_word_q``), and that of the register file from the stream copy RAM to
``prdata_o``. The unbuffered figure of the register file was not broken
down.

On 7dcb1b6 the pacer's worst paths (43 endpoints) ran from ``path_tokens_i``
through the bucket cover of the heads, two additions and a compare to
``retx_path_tokens_o``. A first change formed only the two remainders of
the eligible choice in parallel, and the worst path moved to
``path_port_i`` through the pick (-4.305 ns buffered, 706 endpoints, not
committed). On 10f7f84 all four remainders are formed in parallel and the
late pick and eligible bits only select one. That path then misses by
0.191 ns (12 endpoints), as an input-to-output path that the port delays
leave 7.6 ns for. The worst paths are now those from ``time_i``
into the node flops and head registers of the ready lists (``u_ready``, 572
endpoints, -2.368 ns), followed by ``desc_i`` into the fetch-ahead
reservations and byte counts (26 endpoints, -1.838 ns).

On d94dc84, with the 17-bit tokens, the pacer misses by 3.037 ns after
buffering. Every register-to-register path meets timing (worst +0.846 ns in
the phase search), and the failing endpoints all start at input ports, as
in the table below.

============================================== ========== =========
Start and end                                  Endpoints  Slack
============================================== ========== =========
``desc_i`` to the reservations and byte counts 45         -3.037
``time_i`` to the ready lists and node RAM     572        -1.908
``time_i`` to the grant request queue          16         -1.118
``path_tokens_i`` to ``retx_path_tokens_o``    53         -0.546
``time_i`` to the fetch-ahead, wheel and       10         -0.373
``active_o``
============================================== ========== =========

The descriptor path ran from the stream match through the entry select and
a chain of 16-bit additions, one per event of the cycle, into the sums. The
counter reached the ready lists through the wheel's release of an insert
into an empty wheel, the release decisions and the compare of a push with
the head. The remainders for the retransmit scheduler were formed four
times, but synthesis shared the four subtractions behind their mux and put
the eligible compare in front of the shared one.

Two attempts were made. The first registered the release before the ready
lists and the descriptor before the budgets (not committed). It gave -0.723
ns, but both registers move events by a cycle. The drift case then had 32
departures beyond 260 cycles instead of 28, and four unit tests failed
their cycle-by-cycle budget check. The second, on 30ea188, changes no
cycle. Each entry forms its header bytes less its reserved length ahead of
the match, the one-hot match selects by AND-OR, and the pick is added last
through an AND-OR of the sums with and without it. The insert register
records whether its bucket has come by the next cycle, the due detach is an
equality with the last bucket detached, the deadline takes the counter
registered with the group winners, and the remainders and the halves of
each subtraction are selected by AND-OR. Every ``time_i`` group is gone. 57
endpoints still fail from ``path_tokens_i`` to ``retx_path_tokens_o`` and
``active_o`` (-0.953 ns), an input-to-output path with 7.6 ns, and 4 from
``desc_i`` to the reservations and byte counts of the last two bits
(-0.507 ns). The same RTL with the halves of each subtraction joined by a
mux gave -1.022 ns on the remainders, so that variant was not kept.
``make test-pacer`` gives the figures of section 12 of ``unit_pacer.rst``
unchanged on 30ea188.

On 7dcb1b6 the path rate controller had three groups of failing endpoints,
as in the table below. In the first and the third most of the slack is
lost on one net, because ``repair_design`` left the path bits of
``rate_sample_i`` (2,002 loads, a transition of 29 ns) and the bank select
``stage3_retx`` (931 loads) on one driver each. The last column gives the
logic from the first cell behind that net to the endpoint. With a buffer
tree of about 1.5 ns on the net, an estimate that was not run, the hold-off
path would end at about the period and the level select would meet timing.

============================================== ========== ========= =======================================
Start and end                                  Endpoints  Slack     Logic behind the high-fanout net
============================================== ========== ========= =======================================
``rate_sample_i`` to the law's ``entry``       238        -22.880   32-way select and 32-bit subtraction
                                                                    of the hold-off time, 9.6 ns
``retx_claim_i`` to ``path_tokens_o``          448        -9.624    None, decode of the claim path into
                                                                    every held sum and 34-bit subtraction
``stage3_retx`` to ``stage4_level``            58         -5.856    64-way select, 1.9 ns
============================================== ========== ========= =======================================

On 10f7f84 the hold-off time is formed in stage 2 of the law, and the claim
is taken from a remainder of 15 bits. The ``rate_sample_i`` group keeps 238
endpoints at -16.485 ns, now the loss compare, with 3.3 ns from the first
cell behind the port net. ``stage3_retx`` is unchanged (-6.163 ns), and the
tokens path now starts at the hold registers (``hold_bytes`` to
``path_tokens_o``, 336 endpoints, -2.357 ns) through the held sum and the
34-bit subtraction.

On da4c3a6 the held bytes are taken from the low 18 bits of the level only.
The failing endpoints of the tokens path fall to 308 from ``hold_bytes``
(-1.255 ns) and 14 from ``retx_claim_i`` (-0.341 ns). The ``rate_sample_i``
group (-17.098 ns, 3.9 ns from the first cell behind the port net) and the
``stage3_retx`` group (-5.456 ns) are those of the nets above.

A rerun on 4685c13, whose path rate RTL is that of da4c3a6, gave the
figures of da4c3a6 again. On 873d343 the law registers the sample with
eight one-hot copies of its path, kept apart in synthesis, and picks the
path state in stage 2. The level select of stage 3 takes a one-hot register
of the bucket, and the bytes left on every path bucket are registered ahead
of ``path_tokens_o``. The ``rate_sample_i`` and ``stage3_retx`` groups are
gone, the TNS after buffering falls from -4,037.2 ns to -134.0 ns, and the
three groups in the table below fail.

============================================== ========== =========
Start and end                                  Endpoints  Slack
============================================== ========== =========
``retx_claim_i`` to ``path_tokens_o``          56         -2.144
``retx_claim_i`` to the token register         103        -1.054
``stage2`` to ``ceiling_less``                 4          -0.683
============================================== ========== =========

Both claim groups end in a ripple subtraction of the claim bytes, 6.6 ns of
the first path. On f30e390 both subtractions were formed in 4-bit blocks
for both borrows, the bytes ahead of the claim were first cut to 16 bits,
and ``ceiling_less`` was taken from the stage 3 registers. The claim path
to ``path_tokens_o`` improved to -1.285 ns (66 endpoints), but the held
bytes into the token register fell to -4.067 ns (419 endpoints) through the
cut and the blocks, and the stage 1 paths from the debit queues into
``last`` and ``stage2_multiplier``, which had not changed, missed by up to
1.775 ns. That commit was reverted, so the RTL is that of 873d343. After
these two attempts the path rate controller still misses timing on its own
by 2.144 ns.

The claim of ``jsn_retx`` passes from its register through the claim
subtraction of ``jsn_pathrate``, the eligible compare and the remainders of
the pacer and ``retx_path_tokens_o`` into the budget compare of
``jsn_retx``, with no register in ``jsn_top``. A unit on its own gives each
of its three parts the port delays of section 2, so no run above times it
whole. The bucket levels and holds reach ``path_tokens_o`` only through the
token register.

The full-size pacer and framer and the reduced statistics unit and register
file were not run, and ``make synth`` was not run on these commits.

The earlier runs of the other units are listed in the table below.

================== ======== ========== ====== ======= ============ ========== ========
Unit               Cells    Area (um2) Flops  Macros  WNS unbuf.   WNS buf.   Failing
================== ======== ========== ====== ======= ============ ========== ========
``jsn_report_rx``  29,248   1,318,365  4,973  8       3.832        3.832      0
``jsn_framer``     196,116  7,022,318  12,163 32      -75.238      -31.066    9,660
``jsn_ingest``     82,120   2,011,098  n/a    16      -6.670       2.040      0
``jsn_bufmgr``     n/a      4,470,077  8,093  32      -2.629       0.602      0
``jsn_retx`` (1)   169,925  n/a        13,793 29      -11.5        -1.6       780
``jsn_retx`` (2)   173,688  n/a        13,798 33      -102.581     -96.395    995
``jsn_port_guard`` 8,529    n/a        n/a    0       n/a          5.384      0
================== ======== ========== ====== ======= ============ ========== ========

The report parser and the framer were run on commit 4b6be02, before
``syn/unit_timing.tcl`` buffered the ports and capped the fanout. The
report parser meets timing with 3.8 ns to spare, from its UDP checksum tree
to the length FIFO of the software queue. The later rows were run on the
registered inputs (ingest), the split buffer manager, and two versions of
the retransmit scheduler: (1) with the load stage and the registered
selection inputs (commit 3800629) and (2) with the window RAM in two banks
and the sequence number built without an adder (merged RTL, ports buffered
and fanout capped at 24). Figures marked n/a were not recorded. The worst
path of (2) is a 1,096-load select net of the wait array's read
multiplexer, which ``repair_design`` left unbuffered, so the best figure of
the scheduler is that of (1), from the window RAM through the pending
search to the check's sequence number. The buffer manager's worst path
runs from the timeout walk's tick RAM through the due comparison to the
walk's stream registers.

The port guard was run with the engine reset synchronized for both edges.
No timing exception applies to the path from its select register
(``select_q``) through the select to the output pins and to the guard's
own registers; only ``rst_n`` itself is a false path, because it reaches the
first synchronizer stage alone. ``report_checks`` from ``select_q`` on the
buffered netlist gave a worst slack of 9.555 ns to the pins and 12.836 ns to
the guard's registers, with a hold slack of 0.345 ns.

Without placement every cell sits at one point, so ``repair_design`` builds
buffer chains instead of trees and leaves some nets of high fanout alone.
The buffered figures are therefore a rough guide.

The ten worst paths of the reduced framer start at the parity encoder's
write target register (``u_parity/u_parity/s2_target``), which drives 1,541
loads, and end in the context metadata RAM (``u_meta``), which the reduced
configuration (4 contexts, 2,048 bits) builds from flops. A gate behind the
register drives the 514 write enables of that RAM. ``repair_design`` left
both nets unbuffered, with transitions of 21 ns and 30 ns. At full size the
metadata RAM (32 x 512) is a macro, so these paths do not exist there. Of
the 196,116 cells, 106,297 are ``buf`` cells of the synthesized netlist,
12,131 flops (the report's 12,163 counts the 32 macros as registers),
14,609 ``xor2`` and ``xnor2`` (the Galois-field multipliers
of the parity encoder and the checksum trees), 6,487 ``mux2`` and ``mux4``
(payload realignment and header assembly) and the rest NAND, NOR and AND-OR
gates.

3.4 Earlier releases
--------------------

The figures below were measured by ``make synth`` on the RTL of commit
7ca691b. A unit is the first instance level under ``jsn_top``. The area
contains the macros. Slack is the worst setup slack of the endpoints inside
the unit, and the ports count under ``(top)``.

==================== ======== ============ ======= ======== ========= ========== =========
Unit                 Cells    Area (um2)   Flops   Macros   Endpoints WNS (ns)   Failing
==================== ======== ============ ======= ======== ========= ========== =========
(top)                61       622          0       0        1,298     6.201      0
g_port[0].u_framer   28,219   468,439      3,971   0        3,971     7.941      0
g_port[1].u_framer   28,415   470,687      3,971   0        3,971     7.941      0
u_bufmgr             40,309   2,703,833    4,169   22       5,807     0.029      0
u_dram_rd            37,457   6,825,663    6,516   64       9,396     7.556      0
u_ingest             24,045   2,236,148    5,053   18       5,827     6.459      0
u_pacer              101,292  2,664,548    14,099  14       14,665    3.803      0
u_pathrate           83,299   1,360,026    9,877   0        9,876     4.005      0
u_regs               20,459   830,500      6,287   2        6,375     7.579      0
u_reset_sync         4        123          2       0        0         not timed  0
u_template_ram       827      846,180      12      9        1,190     4.266      0
u_timebase           449      11,200       161     0        161       11.424     0
Total                364,836  18,417,970   54,118  129      62,537    0.029      0
==================== ======== ============ ======= ======== ========= ========== =========

The 129 macros are 108 of RM_IHPSG13_2P_256x32, 8 of RM_IHPSG13_2P_256x16,
2 of RM_IHPSG13_2P_512x8, 9 of RM_IHPSG13_1P_256x64 and 2 of
RM_IHPSG13_1P_1024x32, together 12.1 mm2. The standard cells take 6.3 mm2.

The run also reported the figures below.

================================================================ ==========
Figure                                                           Value
================================================================ ==========
Endpoints reached from the reset synchronizer through logic      2,966
Pins over the Liberty slew limit                                 4,153
Pins over the Liberty capacitance limit                          11
Unconstrained endpoints, each behind the reset synchronizer      5
================================================================ ==========

``make synth-small`` gave 222,457 cells, 14.4 mm2 with 109 macros, 35,277
flops and a worst setup slack of 4.126 ns on that commit.

``make synth-small`` on the RTL of commit 943df12, with the clock gates, the
statistics counter RAM and every unit of this release, gave the figures in
the table below. The full-size design was not synthesized on this commit.

======================= ======== ============ ======= ======== ========= ==========
Unit                    Cells    Area (um2)   Flops   Macros   Endpoints WNS (ns)
======================= ======== ============ ======= ======== ========= ==========
(top)                   169      2,099        0       0        1,305     8.894
13 clock gates          13       403          0       0        13        7.848
g_port[0].u_framer      108,935  6,517,108    12,207  32       14,607    4.788
g_port[1].u_framer      108,464  6,511,411    12,207  32       14,607    4.581
g_report[0].u_report_rx 19,981   1,175,827    3,896   8        4,272     4.439
g_report[1].u_report_rx 17,761   1,156,637    3,896   8        4,272     4.748
u_bufmgr                59,187   3,016,408    8,109   21       9,570     0.016
u_count_merge           140      2,693        28      0        2         14.864
u_dram_rd               60,700   7,387,240    12,548  64       15,492    5.096
u_ingest                34,733   1,527,532    7,397   16       9,572     -73.704
u_pacer                 66,721   1,159,765    9,623   0        9,623     2.388
u_pathrate              20,695   365,757      3,222   0        3,221     8.010
u_port_guard            2,585    32,614       191     0        187       10.214
u_regs                  43,175   868,860      9,083   0        9,083     8.899
u_report_fifo           8,748    1,339,539    1,948   12       2,437     9.843
u_retx                  38,474   2,636,607    3,170   22       4,971     -7.857
u_stats                 42,200   911,711      9,244   0        9,244     2.092
u_template_ram          828      846,231      12      9        1,190     3.968
u_timebase              474      11,295       161     0        161       11.424
Total                   633,983  35,469,733   96,942  224      113,829   -73.704
======================= ======== ============ ======= ======== ========= ==========

The two failing units have 2,132 failing endpoints. The worst path
(-73.7 ns, 22 levels) runs from the ingest port's ``s_ingest_tkeep[63]``
through the beat checks to the bit mask of the staging RAM, because an
unbuffered input of several hundred loads has a transition far beyond the
Liberty limit before placement. The retransmit scheduler's paths (-7.9 ns at
worst, up to 89 levels) start at the report FIFO's read pointer and end in
the window's records and stream state. The run also counted 26,850
endpoints that the engine reset reaches through logic, 22,606 pins over the
slew limit and 89 over the capacitance limit, all before buffering.

4 Worst paths
=============

The 20 worst setup paths of ``make synth`` are listed in the table below. Each
register, RAM or port appears once, with the worst of its bits and replicas.
Levels count the cells between the launching register and the endpoint, and
register names are given without the suffix that synthesis adds.

======== ====== ================================================= ===============================================================
Slack    Levels Start                                             End
======== ====== ================================================= ===============================================================
0.029    15     u_bufmgr/s3_stream_q[6]                           u_bufmgr/u_cfg/u_ram (2P_256x32 macro) B_ADDR[6]
0.029    15     u_bufmgr/s3_stream_q[6]                           u_bufmgr/u_table (2P_256x32 macro) B_ADDR[6]
3.775    28     u_bufmgr/s3_stream_q[6]                           u_bufmgr/alloc_blocked_q
3.803    39     u_pacer/u_sched/u_table (macro) B_DOUT[5]         u_pacer/u_sched/stage2_product[58]
3.993    26     u_bufmgr/s3_stream_q[6]                           u_bufmgr/u_cfg/queue_entry[0][76]
4.005    79     u_pathrate/stage3_retx                            u_pathrate/level[3419]
4.106    25     u_bufmgr/s3_stream_q[6]                           u_bufmgr/u_cfg/written_q[105]
4.266    2      u_regs/cfg_wr_o[35]                               u_template_ram/u_ram (1P_256x64 macro) A_BM[32]
4.719    21     u_bufmgr/s3_stream_q[6]                           u_bufmgr/u_cfg/queue_level[0]
5.002    57     u_pacer/u_place/port                              u_pacer/u_place/place[33]
5.311    19     u_bufmgr/s3_stream_q[6]                           u_bufmgr/s1_written_q
5.436    74     u_pathrate/u_retx_fifo/g_fall_through.rd_ptr[0]   u_pathrate/stage2_multiplier[14]
5.463    68     u_pathrate/stage2_multiplier[11]                  u_pathrate/stage3_product[46]
5.568    17     u_bufmgr/s3_stream_q[6]                           u_bufmgr/u_cfg/read_written_q
5.630    16     u_bufmgr/s3_stream_q[6]                           u_bufmgr/s1_q[149]
5.798    27     u_bufmgr/u_cfg/u_ram (macro) B_DOUT[5]            u_bufmgr/s2_victim_q[31]
6.009    48     u_pacer/u_port/group_reg[31]                      u_pacer/u_ready/head_frame_o[100]
6.009    48     u_pacer/u_port/group_reg[31]                      u_pacer/u_ready/head_key_o[102]
6.009    48     u_pacer/u_port/group_reg[31]                      u_pacer/u_ready/head_stream_o[0]
6.060    58     u_pathrate/stage2[14]                             u_pathrate/ceiling_less[55]
======== ====== ================================================= ===============================================================

5 Paths at risk
===============

No unit has negative setup slack in this run. The paths below have the least
margin, and wire delay after placement will eat into it.

5.1 Buffer manager read address
-------------------------------

The stage-3 stream register (``s3_stream_q``) feeds the arbiter's busy
check, which compares every requester's stream with the streams in stages
1 to 3. The priority pick then selects the issuing stream, which goes
without a register to the read address (``B_ADDR``) of the stream table
(``u_table``, 18 macros) and of the configuration RAM (``u_cfg/u_ram``, 4
macros). The path has 15 cells. The launching flop drives 23 loads (1.4 ns),
the compare and the pick take 2.7 ns, and the last gate (``sg13g2_a221oi_1``)
drives 28 loads unbuffered, among them the address pins of all 22 macros. It
takes 4.7 ns and leaves a transition of 8.4 ns. The macro's setup time is
characterized up to 0.595 ns of transition only, and its extrapolation gives
6.75 ns. Buffering at placement is expected to remove most of the last two
figures. This was not measured. If the margin is still short after placement, a register on the
issued stream ahead of the RAM address removes the pick from the path.

5.2 Pacing table multiply
-------------------------

The reciprocal read from the pacing table (``u_pacer/u_sched/u_table``) is
multiplied by the frame length (``product`` in ``jsn_pacer_sched``) in the
cycle after the read. The path has 39 cells and 3.8 ns of slack. A register
on the RAM output, or a multiplier split over two cycles, would give it room.

5.3 Path bucket update
----------------------

On commit 7ca691b the token bucket update in ``jsn_pathrate`` selected the
level of one of the 64 buckets, added the refill product, compared the sum
with the ceiling, subtracted the charge and wrote the result back in one
stage, with 79 cells and 4.0 ns of slack. The selected level now has its own
register after the 64-way select, with the update of the same bucket in the
last stage forwarded into it, so the select and the adders sit in different
cycles (``unit_pathrate.rst`` section 10).

6 Not run
=========

The items below were not run by ``make synth``.

* Placement, clock tree, routing and every check of ``make pnr``, which
  are described in ``doc/layout.rst``.
* Hold checks, and every check at the fast and typical corners.
* Recovery and removal checks, and the 2,966 endpoints that the reset
  reaches through logic.
* Wire delay. Every slack above is taken before placement, with ideal clocks
  and unbuffered nets.
* Gate-level simulation and equivalence checking of the netlist.
* Power analysis.

7 Known issues
==============

* Both configurations are far past 40,000 cells (364,836 full and 222,457
  reduced), so ``make pnr`` must take the design unit by unit.
* The hierarchical netlist is read by OpenROAD with ``link_design -hier``,
  which warns that its hierarchical mode is still in development (ORD-0011).
* The buffer manager's read address has 0.029 ns of setup slack before
  placement (section 5.1).
* The figures of section 3.1 are those of commit ef19dea. A ``make synth``
  of commit e3702b7 had not finished when this release was committed, so
  the cells of the eight units above 50,000 cells are not yet broken down
  by kind (``syn/cell_kinds.py`` does this from the netlist), and no unit
  of this release has full-size figures.
* ``make synth-unit`` has not been run on ``jsn_regs`` of this release or on
  the full-size ``jsn_framer``, so their slack after buffering is not known.
* The reduced ``jsn_framer`` misses timing by 31.1 ns after buffering
  (section 3.3), on nets of 514 and 1,541 loads that ``repair_design``
  left unbuffered.
* ``jsn_pathrate`` misses timing by 23.4 ns after buffering (section 3.3),
  on paths from the unbuffered ``rate_sample_i`` port. Its law's stage 1 was
  shortened afterwards and not measured again.

8 Macro count of the ingest staging buffer
==========================================

The ingest staging buffer was reorganized as a FIFO on a single-port RAM of
two beats per word. Its macros and area before and after, from the macro
Liberty files and ``make area-ingest`` (Yosys area of the standard cells of
``jsn_ingest`` alone), are given in the table below. The rest of this
document describes the previous release. ``make synth`` of the current
release did not finish (README), so no unit has new timing or area figures.

======================== =============================== ==============================
Item                     Before                          After
======================== =============================== ==============================
Macros                   18 two-port 256 x 32            16 single-port 64 x 64
Macro area               1,732,799 um2                   807,826 um2
Standard cells           444,665 um2                     691,536 um2
Unit total               2,177,464 um2                   1,499,362 um2
Buffer depth             32 beats (2 KB)                 128 beats (8 KB)
======================== =============================== ==============================

9 Gate-level simulation
=======================

The netlist of ``make synth-small`` (``JsnCfgSmall`` under
``jsn_synth_small``) is simulated with the PDK's standard cell models and
the project's models of the SRAM macros. ``GLS_SIZE=full`` takes the netlist
of ``make synth`` instead. The targets are listed in the table below. Each
prints the wall time and the peak memory of its build and run.

============== ============== ==========================================================
Target         Simulator      Content
============== ============== ==========================================================
``gls-sram``   Icarus and     SRAM models against the PDK's behavioural cores
               Verilator
``gls-reset``  Icarus         Reset from unknown state (``syn/gls_reset_tb.sv``)
``gls-test``   Verilator      One top-level test on the netlist (``GLS_CASE``), with
                              its pcap check
============== ============== ==========================================================

9.1 SRAM models
---------------

``dv/gls/jsn_gls_sram.sv`` holds one module for each macro shape with a bit
mask, under the macro's library name and with its ports, on two port models
(``jsn_gls_sram_1p`` and ``jsn_gls_sram_2p``). The behaviour is listed in
the table below. The models run in Icarus and Verilator.

========================== ==================================================
Case                       Behaviour
========================== ==================================================
Read (``MEN``, ``REN``)    ``DOUT`` gives the word at the rising edge, one cycle after the address, and holds until the next read
Write (``MEN``, ``WEN``)   Bits with ``BM`` set take ``DIN``. With ``REN`` also high, ``DOUT`` gives the written word.
Unwritten word             Unknown in Icarus
Unknown enable or address  In Icarus, ``DOUT`` becomes unknown, and so does the word written (every word when the address is unknown)
``BIST_EN`` not low        Treated as an unknown enable, because BIST mode is not modelled
Read and write of one word Old data on the read port. The macro leaves it undefined, and ``jsn_ram_1r1w`` asserts that it never occurs.
========================== ==================================================

``make gls-sram`` drives a 256 x 64 single-port model and a 256 x 32
two-port model, written on port A and read on port B as ``jsn_ram_1r1w``
does, with 20,000 cycles of random accesses on 24 words, and compares their
outputs with the PDK's behavioural cores cycle by cycle. Both simulators
pass, and Icarus read unknown data from unwritten words 115 times, as the
cores did.

9.2 Reset from unknown state
----------------------------

``make gls-reset`` compiles the netlist in Icarus (``-gno-specify``) with
the PDK's cell models, read where they lie, and ``dv/gls/jsn_gls_sram.sv``,
and runs ``syn/gls_reset_tb.sv``. Every register starts unknown. ``por_n``
and then ``rst_n`` are held low for 32 cycles each with every input idle.
While the engine is still in reset, ``pready`` and ``pslverr`` must be high
and ``irq`` low. The first cycle after the engine leaves reset starts an APB
read of ``ID``, which must return ``0x4A530100`` without an error. From the
release of ``rst_n`` the testbench checks for 200 cycles that every control
output is known: ``s_ingest_tready``, every AXI VALID and READY, both egress
VALIDs, both report READYs, ``pready``, ``pslverr`` and ``irq``. An unknown
output is printed by name with the first cycle at which it was unknown.

``make gls-reset`` passes on the netlist of ``make synth-small`` of commit
19e4599 (647,177 cells, 223 macros). Every control output was known in each
of the 200 cycles, and ``ID`` read back ``0x4A530100``. The figures of the
run are listed in the table below.

=========================== ============= =============
Step                        Wall time     Peak memory
=========================== ============= =============
Icarus compile              62 s          6.5 GB
Run (264 cycles)            56 s          2.3 GB
=========================== ============= =============

The check reads the control outputs at the pins only. A register that stays
unknown behind an output which a known signal masks is not reported, and
the data outputs are not checked.

9.3 Top-level test on the netlist
---------------------------------

``make gls-test`` builds ``dv/top/tb_top.sv`` with Verilator and the define
``JSN_GLS``, under which the testbench instantiates
``dv/gls/jsn_gls_top.sv`` in place of ``jsn_top``. The wrapper has the ports
of ``jsn_top`` and holds the netlist's top module (``jsn_synth_small``, or
``jsn_top`` for ``GLS_SIZE=full``). The RTL build does not read the define
and is unchanged. The gate-level build leaves out the coverage binds of
``dv/top/jsn_tb_cover.sv``, which reach inside ``jsn_top``, and the port
monitor of the retransmit collision tests, which reads the struct ports of
``jsn_retx``, so those tests do not run on the netlist. The power probes
find no RAM wrapper or clock gate by name in the netlist and stay unbound,
so ``idle_gates`` does not run there either.

Verilator ignores specify blocks, which leaves the delayed pins of the PDK's
register models undriven. ``dv/gls/verilator_cells.py`` therefore writes a
copy of the cell models into the build folder with the specify blocks
removed and each delayed pin tied to its pin, as Icarus does with
``-gno-specify``. The primitives of ``sg13g2_udp.v`` are read unchanged.
Verilator simulates two states, so the gate-level test checks function and
not reset from unknown values, which ``make gls-reset`` covers.

``GLS_CASE`` names the test (``depart_basic`` by default), which runs with
its seed from ``dv/tests/cases/top_tests.txt`` and is followed by the pcap
check over its frames. The C++ is compiled with ``-O0`` (``GLS_CPP_OPT``)
to bound the compile time.

The converted cell models were checked by hand on the routed netlist of
``jsn_count_merge``. 3,000 cycles of random inputs gave the same outputs in
Verilator with the converted models and in Icarus with the PDK's models,
and both matched a model of the unit's merge rule written for the check.

``make gls-test`` has not completed on the reduced netlist. Its Verilator
build waited for a build slot and was then stopped after 39 minutes of
Verilator time, still converting the netlist before any C++ was written,
with a peak of 6.6 GB. The C++ compile and the run would not have ended in
the time left, so no run time of ``depart_basic`` on the netlist is known.
How long the whole build takes is not known.
