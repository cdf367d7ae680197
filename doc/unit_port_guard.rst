===========================================
jsn_port_guard: port guard
===========================================

1 Design
========

``jsn_port_guard`` sits between the engine and the pins of the block and
keeps the protocols at the pins whole across an engine reset. The engine
reset ``rst_n`` resets the engine alone while the memory controller and the
MACs keep running, so a transfer cut by it would leave the neighbours
waiting for beats, responses or a frame end that never come. The guard is
reset only by the power-on reset ``por_n``. It watches every handshake at the
pins, and while the engine is in reset it drives the pins itself until every
owed transfer is complete. It then releases the engine reset.

In normal operation every channel passes through combinational multiplexers,
and the guard adds no cycle. Its only backpressure holds an engine W beat
until the burst it belongs to is open (section 3). The multiplexers switch
to the guard when the engine reset is asserted. Only the valid and ready
signals of the ingest and report ports pass the guard, and their data go
to the engine's port registers.

The engine side of the guard is registered in ``jsn_top`` (interface
specification, section 2.3). AW, W and AR reach the guard through a
fall-through skid buffer on the engine reset, so ``e_*_ready_o`` loads only
the buffer's pointers. The egress ports connect the framers directly. The B, R, ingest and report channels
leave the guard into registers on the engine reset. The guard itself stays
on the pins, so every rule of sections 4 to 6 holds at the pins.

2 Ports
=======

The ports are listed in the table below. Engine-side ports are prefixed
``e_``, pin-side ports ``m_`` for outputs of the block and ``s_`` for
ingress. The per-port vectors are indexed by the egress or report port.

======================= ===== ======================= ==============================================
Port                    Dir   Type                    Function
======================= ===== ======================= ==============================================
``clk``                 in    logic                   Clock
``por_n``               in    logic                   Power-on reset, asynchronous, active low
``rst_n``               in    logic                   Engine reset request, asynchronous, active low
``engine_rst_n_o``      out   logic                   Engine reset (section 5)
``engine_run_o``        out   logic                   Engine out of reset, a copy of the engine reset
                                                      flop for the APB response (section 5)
``por_sync_n_o``        out   logic                   Synchronized ``por_n`` for the APB input register
``e_aw_*``, ``m_aw_*``  both  ``axi_addr_t``          AXI write address, engine and pin side
``e_w_*``, ``m_w_*``    both  ``axi_wdata_t``         AXI write data
``m_b_*``, ``e_b_*``    both  ``axi_bresp_t``         AXI write response
``e_ar_*``, ``m_ar_*``  both  ``axi_addr_t``          AXI read address
``m_r_*``, ``e_r_*``    both  ``axi_rdata_t``         AXI read data
``e_t*``, ``m_t*``      both  2 x 256-bit stream      Egress ports (valid, ready, data, keep, last, user)
``s_ingest_t*``         both  logic                   Ingest port valid, ready and last at the pins
``e_ingest_t*``         both  logic                   Ingest port valid and ready to the engine
``s_report_t*``         both  2 x logic               Report ports valid, ready and last at the pins
``e_report_t*``         both  2 x logic               Report ports valid and ready to the engine
``count_o``             out   14 x 32-bit             Guard counters (section 8)
======================= ===== ======================= ==============================================

3 Normal operation
==================

While the engine is out of reset, the guard follows the handshakes at the
pins and keeps the state in the table below.

===================== =========================== =====================================================
State                 Size                        Meaning
===================== =========================== =====================================================
AW pending            1 bit and ``axi_addr_t``    AWVALID high and AWREADY low at the last edge, with
                                                  the request
AR pending            1 bit and ``axi_addr_t``    The same for AR
Open bursts           8 x 4-bit lengths, FIFO     Bursts presented on AW whose WLAST beat is not yet
                                                  taken, with the beat count of the head burst
Write responses       8-bit count                 AW handshakes less B handshakes
Read IDs              16 bits                     One bit per ID from the AR handshake to the RLAST beat
Egress open           1 bit per port              First beat taken and the TLAST beat not yet taken
W stalled             1 bit and ``axi_wdata_t``   Engine WVALID high and WREADY low at the last edge,
                                                  with a copy of the beat
Egress stalled        1 bit and a beat per port   Engine TVALID high and TREADY low at the last edge,
                                                  with a copy of TDATA, TKEEP, TLAST and TUSER
Ingress open          1 bit per ingress port      Beat taken without TLAST
===================== =========================== =====================================================

A burst enters the open-burst FIFO in the first cycle its AW is valid, not
at the AW handshake, because the engine may send W beats before AWREADY. The
skid buffer in front of AW can hold a request back while the W buffer
passes the beats of that burst, so an engine W beat is neither presented nor
taken while no burst is open. The guard checks that each W beat it presents
has its burst open (``a_aw_before_w``) and that the engine's WLAST falls
where the burst length puts it (``a_wlast_position``). The ingest unit has at most five bursts open
and 160 write responses outstanding, so the FIFO depth of 8 and the 8-bit
count leave margin.

The AR, W and egress capture registers load in every cycle in which the
engine presents a request or beat and none waits, and the AW register in the
first cycle of each request. Once a request or beat waits, the engine holds
it stable (``a_engine_*_stable``) and the register holds what the pins show
without loading again. No ready input reaches a load enable.

4 Engine reset
==============

The engine reset is asserted on the third ``clk`` edge after ``rst_n`` falls
(section 5). The guard takes the pins at that edge and completes each owed
transfer as in the table below. The engine
sees no valid and no ready while it is in reset.

=================== ==================================================================
Channel             Action while the engine is in reset
=================== ==================================================================
AW, AR              A pending request is held valid and stable until it is accepted.
W                   A beat pending at the reset is held unchanged until it is accepted.
                    Every beat still due after it on the open bursts is sent with WSTRB
                    zero and WDATA zero, with WLAST on the last beat of each burst.
B                   BREADY is high while a write response is outstanding. Responses are
                    discarded.
R                   RREADY is high while a read ID is busy. Data are discarded up to the
                    RLAST beat of each busy ID.
Egress              A beat pending at the reset is held unchanged until it is accepted.
                    A frame still open after it is ended by one beat with TLAST and
                    TUSER set, TKEEP 1 and TDATA zero. The MAC discards the frame.
Ingest, report      A port with a transfer in progress has TREADY high, and its beats
                    are discarded up to TLAST (section 6).
=================== ==================================================================

A beat is pending at the reset when VALID is high and READY low at the edge
at which the engine reset is asserted. The engine must present that beat
again in the next cycle, but its outputs are reset with it, so the guard
shows its copy instead. A held W beat is counted as one beat of its burst. A
held egress beat with TLAST completes its frame, and the frame is neither
aborted nor counted as an abort.

Every other valid and ready output to the pins is low while the engine is in
reset. A burst whose AW was accepted before the reset therefore receives
exactly its beats and its response is taken, and no read data or write
response from before the reset reaches the engine afterwards.

5 Release
=========

``rst_n`` is sampled by ``jsn_reset_sync`` with ``SyncAssert`` set, a
two-stage synchronizer for both edges whose stages are cleared by ``por_n``.
Its output is the D input of the engine reset flop, which is reset by the
guard's synchronized ``por_n`` only. The flop clears on the third ``clk``
edge after ``rst_n`` falls. It sets on the first edge at which the
synchronizer is high and nothing is owed on the AXI channels and the egress
ports. With nothing owed, ``engine_rst_n_o`` rises on the third ``clk`` edge
after ``rst_n`` rises. Otherwise it rises on the edge after the last owed
handshake, which depends on the neighbours' ready and response latency.

The multiplexers are selected by a second flop with the same inputs
(``select_q``), which also drives ``engine_run_o``. The engine reset net is
taken out of timing in ``make synth``, and the copy keeps the select paths
timed. Both flops change only at ``clk`` edges, so the pins, the guard's
bookkeeping and the engine reset switch at one edge. Every AXI and egress
channel passes the engine's signals from the first cycle after the release,
and the engine can have a transfer accepted in that cycle.

6 Ingest and report ports
=========================

A transfer is in progress from the handshake of its first beat to the
handshake of its TLAST beat. A transfer offered at the reset whose first beat
has not been taken waits with TREADY low and goes to the engine whole after
the release. A transfer in progress at the ingest port or a report port does
not hold the engine in reset. The port stays with the guard until the TLAST beat of that
transfer has been taken, also after the engine has been released, and is
then handed to the engine. The engine therefore never sees the middle of a
transfer, and the next transfer reaches it whole. A port with no transfer in
progress has TREADY low while the engine is in reset.

7 Power-on reset
================

``por_n`` low resets the guard, through its own ``jsn_reset_sync``, and the
engine. The synchronized reset also leaves on ``por_sync_n_o``. Every valid and ready output to the pins is then low. Nothing is
completed, because the memory controller and the MACs are expected to be in
reset at the same time.

8 Counters
==========

The guard counts every request and beat that it holds, completes or
discards, in the fourteen 32-bit counters of the table below. The counters
are reset by ``por_n`` only and wrap. The register unit reads them as
``GUARD_COUNT[n]`` (interface specification, section 8.8). A counter
changes at the clock edge that completes the handshake it counts.

====== ======================== ====================================================
n      Counter                  Counts
====== ======================== ====================================================
0      ``GuardResets``          Edges at which the engine reset is low after a high one
1      ``GuardAwHeld``          AW handshakes in reset (a pending request)
2      ``GuardArHeld``          AR handshakes in reset
3      ``GuardWHeld``           W handshakes in reset of the held engine beat
4      ``GuardWZero``           W handshakes in reset of zero-strobe beats
5      ``GuardBDrained``        B handshakes in reset
6      ``GuardRDrained``        R handshakes in reset
7, 8   ``GuardEgressHeld0/1``   Egress handshakes in reset of the held engine beat
9, 10  ``GuardAbort0/1``        Egress handshakes in reset of abort beats
11     ``GuardIngestDrop``      Ingest beats taken and discarded, also after the release
12, 13 ``GuardReportDrop0/1``   Report beats taken and discarded, also after the release
====== ======================== ====================================================

A pulse of ``rst_n`` that stays low across at least two rising edges resets
the engine and counts once. A shorter pulse can be missed by the
synchronizer. A second pulse while
the engine is still held counts no second reset. A power-on reset clears
the counters and counts nothing.

9 Limitations
=============

* The engine keeps running for two cycles after ``rst_n`` falls, until the
  synchronized request reaches the engine reset flop.
* The guard relies on the engine to hold a pending AW, AR, W or egress beat
  stable and on at most 8 bursts open.
  Assertions check each of these. A beat changed by the engine while it
  waits would leave the copy stale, and the pins would show the first value
  after a reset.
* A write response or read beat with nothing outstanding is not counted by
  the guard. While the engine runs it reaches the engine, which counts it as
  stray. While the guard drains, ``a_write_underflow`` or
  ``a_read_underflow`` flags it in simulation. It comes only from a faulty
  memory controller.

10 Implementation notes
=======================

The storage of the unit is listed in the table below.

================================= ========= ===========================================
Item                              Flops     Reset
================================= ========= ===========================================
AW and AR capture registers       2 x 52    None, loaded on the first waiting cycle
W capture register                577       None, loaded on the first waiting cycle
Egress capture registers          2 x 290   None, loaded on the first waiting cycle
Open-burst lengths                8 x 4     None, loaded when a burst is presented
Counters                          14 x 32   ``por_n`` through ``jsn_reset_sync``
Pointers, counts and flags        52        ``por_n`` through ``jsn_reset_sync``
Engine reset and select flops     2         ``por_n`` through ``jsn_reset_sync``
Reset synchronizers               2 x 2     ``por_n``, and ``rst_n`` sampled with ``por_n`` clear
================================= ========= ===========================================

The W and egress capture registers load with every beat that the engine
presents while none waits. Their enables are functions of flops and of the
engine's valid, so ``m_w_ready_i`` and ``m_tready_i`` reach only the stall
flags, the burst and frame tracking and the guard counters. In the netlist of
section 10 the ready inputs end at 76 flop inputs for W, 66 for each egress
port, 41 for AW and 49 for AR, of which 64, 64, 32 and 32 are counter bits. The price is power. The registers toggle
with every beat, at about 60% of cycles on W at full load, where loading only
under backpressure would have needed the ready input on the enables of 577
or 290 flops. The registers have no reset, because the stall flags decide
whether their contents are shown.

The guard side of every multiplexer and the select are driven from flops, so
no path from ``rst_n`` reaches the pins or the guard's flops. ``rst_n`` ends
at the first synchronizer stage, and ``syn/constraints.sdc`` takes that
input out of timing.

The remaining logic is multiplexers, small comparisons and the counter
incrementers. The unit was synthesized alone at full size with the flow's
configuration (``syn/config.mk`` with ``JSN_UNIT=jsn_port_guard``, stopped
after synthesis, 8,208 cells) and its netlist timed with ``sta`` at the slow
corner as ``syn/synth.mk`` does, before placement and with the 4.0 ns port
delays of ``syn/constraints.sdc``. Every path meets timing. The worst has
6.66 ns of slack and runs from ``e_aw_i`` through the head burst length and
the WLAST comparison to ``m_w_o``. The worst path to a flop ends at a guard
counter with 9.2 ns of slack, and the worst from ``m_w_ready_i`` has 9.3 ns.

``make synth-unit UNIT=jsn_port_guard`` times the select with no exception on
its paths, because ``rst_n`` ends at the first synchronizer stage. On its
buffered netlist the worst path from the select flop to a pin (``m_ar_o``)
has 9.56 ns of slack and the worst to a guard flop (a counter) 12.84 ns, by
``report_checks -from`` the select flop at the slow corner.

11 Assertions
=============

The concurrent assertions at the end of the module are listed in the table
below. They are compiled when ``SYNTHESIS`` is not defined and are disabled
while the guard is in power-on reset.

============================ =================================================================
Assertion                    Checks
============================ =================================================================
``a_aw_before_w``            A W beat at the pins has a burst open or presented in the same cycle
``a_wlast_position``         The engine's WLAST ends the burst of its AW
``a_aw_len``                 Bursts of at most 16 beats
``a_engine_aw_stable``       The engine holds a pending AW stable
``a_engine_ar_stable``       The engine holds a pending AR stable
``a_engine_w_stable``        The engine holds a pending W beat stable
``a_engine_egress_stable``   The engine holds a pending egress beat stable, TUSER included
``a_read_id_free``           No AR on a busy ID
``a_open_overflow``          At most 8 bursts open
``a_open_underflow``         No W beat without an open burst
``a_write_overflow``         The write response count does not wrap
``a_write_underflow``        No write response drained with none outstanding
``a_read_underflow``         No read beat drained on an idle ID
``a_reset_pins``             In reset, each pin valid and ready is high only for an owed item
``a_reset_engine_side``      In reset, the engine sees no valid and no ready
``a_guard_aw_stable``        The guard holds AW until accepted
``a_guard_ar_stable``        The guard holds AR until accepted
``a_guard_w_stable``         The guard holds its W beat, held or zero-strobe, until accepted
``a_guard_egress_stable``    The guard holds its egress beat, held or abort, until accepted
``a_release_drained``        The engine is released only with nothing owed and ``rst_n``
                             synchronized high
``a_drained_on_release``     Nothing is owed in the first cycle after the release
``a_select_is_reset``        The select flop equals the engine reset flop
``a_reset_at_edge``          The engine reset and the select keep, until just before each edge,
                             the value taken at the edge before
============================ =================================================================

12 Verification
===============

``make test-port_guard`` lints the unit with Verilator (``-Wall``,
``rtl/lint.vlt``) and slang, then builds ``dv/port_guard/tb_port_guard.sv``
with Verilator (``--assert``) and runs it for seeds 1, 2 and 3. The
testbench has an engine stand-in reset by ``engine_rst_n_o``, which issues
write bursts of 1 to 16 beats with W beats from the cycle of their AW and up
to four bursts open, reads on the lowest free ID or a random free one
across all 16 IDs, and egress frames with occasional gaps. The memory
controller model, the MAC sinks and the ingress sources are reset by
``por_n`` only and keep running across ``rst_n``. The controller has random
AWREADY, WREADY and ARREADY, write response latency of 1 to 20 cycles, read
latency of 3 cycles up to a test bound, and returns read beats in random
order and interleaved between IDs. ``rst_n`` falls between clock edges and
is held low across two to eight edges. From the fall to the edge at which
the engine enters reset the neighbours' ready outputs are held low, so the
state that a test resets on is still there at that edge.

The checks come from the models' own records of what was issued, not from
the guard. The controller matches every W beat to its burst in AW order and
requires the engine's data and strobes for beats taken while the engine runs
and for the beat pending at the reset, and WSTRB zero for every other beat
taken while the engine is in reset, with WLAST on the last beat. Each response carries the epoch (count of engine resets) of its
request, and a response of an earlier epoch taken by the engine is an error.
At each release the testbench requires that every burst has all its beats
and its response, that every read burst has returned, that a pending AW or
AR has been accepted, that the W and egress beats pending at the reset have
been accepted and that every egress frame still open has ended with the
abort beat. The MAC sinks check the data, TKEEP and TUSER of every engine
beat (the engine stand-in ends one frame in seven with TUSER) and take abort
beats only in reset and only after the held beat. The ingress checks
require that a beat discarded by the guard belongs to a transfer cut by the
reset and that the engine sees transfers from their first beat, in order.
The pins are checked at every edge for AXI and stream stability, including
the first edge after ``rst_n`` falls. The testbench counts the guard's
events from the pins, with its own view of the engine reset, and compares
all fourteen counters with ``count_o`` in the middle of every cycle. A test
fails on any error, an assertion message or the cycle watchdog, and also
when the case it aims at was not reached. The tests are listed in the table below.

=========================== ==================================================================
Test                        Content
=========================== ==================================================================
``pass_through``            4,000 cycles of traffic on every port without a reset
``reset_mid_write``         24 resets with an accepted burst part written and at least two
                            beats due
``reset_reads_outstanding`` 24 resets with six or more read bursts outstanding, read latency
                            up to 90 cycles, and reuse of their IDs after the release
``reset_mid_egress``        24 resets with a frame open on both egress ports, every frame open
                            at the reset edge ended in reset and at least 24 of them
``reset_mid_ingress``       24 resets with a transfer in progress on the ingest port and a
                            report port, including drops that end after the release
``reset_aw_ar_pending``     24 resets with AW and AR held pending by the controller and W
                            beats pending, AWREADY and ARREADY returned 2 to 12 cycles later
``reset_random``            72 resets at random times with random ready rates
``first_cycle_access``      8 releases with ready inputs high: an ingress beat is taken by the
                            engine in its first cycle, and AW, W, AR and egress beats issued
                            in the engine's first active cycle are accepted at once
``reset_edge``              24 resets in traffic with ``rst_n`` falling anywhere in a cycle,
                            one in four 1 ns before an edge: the engine reset and the select
                            fall on the third edge after the fall, and the engine is not
                            released before the third edge after the rise
``por_only``                8 power-on resets in traffic, half of them during a drain, with
                            the pins checked idle, then traffic and one engine reset
``reset_w_stalled``         24 resets in the cycle after an edge at which a W beat waited,
                            WREADY returned 1 to 20 cycles later, with held beats both last
                            and not last in their burst
``reset_egress_stalled``    24 resets in the cycle after an edge at which an egress beat
                            waited, TREADY returned 1 to 20 cycles later, with held beats
                            with and without TLAST and with TUSER
``counters``                Every one of the fourteen counters has counted since the last
                            power-on reset, with the cycle-by-cycle comparison of all tests
=========================== ==================================================================

The tests run in the order of the table, except that ``reset_edge`` runs
after ``first_cycle_access`` and ``por_only`` runs last. All thirteen tests
pass for seeds 1, 2 and 3 (``make test-port_guard``, 41 PASS lines with the
two lint lines) on the guard with the engine-reset request synchronized for
both edges. For seed 1 the run counted 282 engine resets, 65 AW and 97 AR
requests completed by the guard, 5,572 W beats sent with zero strobes, 366
abort beats, 570 discarded transfers (41 of them ending after the release),
212 held W beats (28 of them last in their burst) and 431 held egress beats
(87 with TLAST, 10 with TUSER). The counters were compared in 63,244 cycles.
``a_reset_at_edge``, added to a copy of the previous guard whose select
fell with ``rst_n``, fails at the first engine reset of seed 1. The ``cover`` lines of
the log give these per seed. The testbench's engine stand-in presents each
AW in the cycle of its first W beat, so the W hold for an open burst is not
exercised here. At the top level the skid buffer in front of AW can hold a
request back, but no test checks that this case occurs.

The stalled-beat tests and the strict stability checks were first run
against the guard that replaced a pending beat: 10 of the 11 tests of that
build failed for seed 1, every one on a W or egress beat that changed
before its ready.

``make mutants-port_guard`` runs ``dv/port_guard/mutants.sh``, which applies
the deliberate test bugs in the table below to copies of the module and runs
seed 1 with the guard's assertions compiled out. They are test bugs, never
switches in the product. For this revision of the guard the script was not
run whole. Every row marked killed ran on this revision, some of them with
the testbench before its last change, which added the quiet AXI channels and
the TREADY hold to ``reset_egress_stalled``. ``no_pending_egress`` lived
before that change and was killed after it. The rows marked not run were
killed on the previous revision of the guard only. The script was not run
on the revision that synchronizes the engine-reset request.

======================= ===================================================== =======
Mutant                  Change                                                Result
======================= ===================================================== =======
``no_drain``            Engine released without waiting for the drain         killed
``wlast_always``        WLAST on every guard beat                             killed
``no_bready``           BREADY low in reset                                   killed
``abort_no_tuser``      Abort beat without TUSER                              killed
``no_late_drop``        Ingress drop ends at the release                      killed
``no_aw_hold``          Pending AW dropped at reset                           killed
``reads_ignored``       Release without waiting for read bursts               killed
``no_pending_egress``   Release without waiting for a held egress beat        killed
``no_commit_bypass``    No length for a burst presented while none is open    not run
``strobes_kept``        Engine W beat passed through in reset                 not run
``ingress_leak``        Engine sees the rest of a cut ingress transfer        not run
``commit_on_take``      Burst counted at the AW handshake, not when presented not run
``w_hold_lost``         Held W beat replaced by a zero-strobe beat            killed
``egress_hold_lost``    Held egress beat replaced by the abort beat           killed
``w_hold_one_cycle``    W beat held for one cycle of the reset only           killed
``resets_every_cycle``  Every cycle in reset counted as an engine reset       killed
``late_drop_uncounted`` Ingest drops after the release not counted            killed
``held_as_zero``        Held W beat also counted as a zero-strobe beat        killed
======================= ===================================================== =======

Not run: formal proofs, coverage collection and gate-level simulation. The
counter wrap at 2^32 is not simulated.
