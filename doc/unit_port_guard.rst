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
and the guard adds no cycle and no backpressure. The multiplexers switch to
the guard when the engine reset is asserted. Only the valid and ready signals
of the ingest and report ports pass the guard, and their data go straight to
the engine.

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
Egress pending        1 bit per port              TVALID high and TREADY low at the last edge
Ingress open          1 bit per ingress port      Beat taken without TLAST
===================== =========================== =====================================================

A burst enters the open-burst FIFO in the first cycle its AW is valid, not
at the AW handshake, because the engine may send W beats before AWREADY. The
engine presents each AW no later than its first W beat (``a_aw_before_w``),
and the guard checks that the engine's WLAST falls where the burst length
puts it (``a_wlast_position``). The ingest unit has at most five bursts open
and 160 write responses outstanding, so the FIFO depth of 8 and the 8-bit
count leave margin.

The AW and AR capture registers load only in the first cycle that a request
waits for ready. The request is stable from then on, so the register holds
the request shown at the pins without loading again.

4 Engine reset
==============

When the engine reset is asserted, the guard takes the pins in the same
instant and completes each owed transfer as in the table below. The engine
sees no valid and no ready while it is in reset.

=================== ==================================================================
Channel             Action while the engine is in reset
=================== ==================================================================
AW, AR              A pending request is held valid and stable until it is accepted.
W                   Every beat still due on the open bursts is sent with WSTRB zero and
                    WDATA zero, with WLAST on the last beat of each burst.
B                   BREADY is high while a write response is outstanding. Responses are
                    discarded.
R                   RREADY is high while a read ID is busy. Data are discarded up to the
                    RLAST beat of each busy ID.
Egress              An open frame or a pending beat is ended by one beat with TLAST and
                    TUSER set, TKEEP 1 and TDATA zero. The MAC discards the frame.
Ingest, report      A port with a transfer in progress has TREADY high, and its beats
                    are discarded up to TLAST (section 6).
=================== ==================================================================

Every other valid and ready output to the pins is low while the engine is in
reset. A burst whose AW was accepted before the reset therefore receives
exactly its beats and its response is taken, and no read data or write
response from before the reset reaches the engine afterwards.

5 Release
=========

``rst_n`` and ``por_n`` are combined and pass through ``jsn_reset_sync``. Its
output resets the engine reset flop asynchronously, so ``engine_rst_n_o``
falls with either input without a clock. The flop sets on the first edge at
which the synchronizer has released and nothing is owed on the AXI channels
and the egress ports. With nothing owed, ``engine_rst_n_o`` rises on the
third ``clk`` edge after ``rst_n`` rises. Otherwise it rises on the edge after
the last owed handshake, which depends on the neighbours' ready and response
latency.

The multiplexers are selected by ``engine_rst_n_o`` itself, so every AXI and
egress channel passes the engine's signals from the first cycle after the
release. The engine can have a transfer accepted in that cycle.

6 Ingest and report ports
=========================

A transfer in progress at the ingest port or a report port does not hold the
engine in reset. The port stays with the guard until the TLAST beat of that
transfer has been taken, also after the engine has been released, and is
then handed to the engine. The engine therefore never sees the middle of a
transfer, and the next transfer reaches it whole. A port with no transfer in
progress has TREADY low while the engine is in reset.

7 Power-on reset
================

``por_n`` low resets the guard, through its own ``jsn_reset_sync``, and the
engine. Every valid and ready output to the pins is then low. Nothing is
completed, because the memory controller and the MACs are expected to be in
reset at the same time.

8 Limitations
=============

* A W beat that is pending (WVALID high, WREADY low) when the engine reset
  is asserted is replaced by the guard's beat for the same position, with
  WSTRB and WDATA zero. Its data and strobes change while WVALID is high,
  which breaks the AXI rule that they stay stable. A protocol checker at the
  pins that is reset with the memory controller flags it (in the ARM AXI4
  checker, ``AXI4_ERRM_WDATA_STABLE`` and ``AXI4_ERRM_WSTRB_STABLE``). A
  controller that latches data only on the handshake writes nothing for the
  beat. Capturing the W beat (577 bits) would avoid this and was left out
  for area.
* A pending egress beat is replaced by the abort beat in the same way, so
  TDATA, TKEEP and TUSER change while TVALID is high, and TLAST may rise. An
  AXI4-Stream checker at the pins flags the TDATA, TKEEP and TUSER stability
  rules. When the replaced beat was a frame's TLAST beat, that complete frame
  is aborted.
* When ``rst_n`` falls, the pins switch from the engine to the guard
  asynchronously, through the reset synchronizer and the engine reset flop.
  The multiplexer select has a fanout of about 1,400 and must settle before
  the next edge, so the path from ``rst_n`` to the pin outputs needs a
  maximum-delay constraint. The AW and AR values are equal on both sides, so
  only the W and egress beats of the two items above can change in that
  cycle.
* The guard relies on the engine to hold a pending AW or AR stable, on AW no
  later than its W beats and on at most 8 bursts open. Assertions check
  each of these.
* A write response or read beat with nothing outstanding is not counted by
  the guard. While the engine runs it reaches the engine, which counts it as
  stray. While the guard drains, ``a_write_underflow`` or
  ``a_read_underflow`` flags it in simulation. It comes only from a faulty
  memory controller.

9 Implementation notes
======================

The storage of the unit is listed in the table below.

================================= ========= ===========================================
Item                              Flops     Reset
================================= ========= ===========================================
AW and AR capture registers       2 x 52    None, loaded on the first waiting cycle
Open-burst lengths                8 x 4     None, loaded when a burst is presented
Pointers, counts and flags        50        ``por_n`` through ``jsn_reset_sync``
Engine reset flop                 1         Synchronized ``rst_n`` and ``por_n``
Reset synchronizers               2 x 2     ``por_n``, and ``rst_n`` with ``por_n``
================================= ========= ===========================================

The logic is multiplexers and small comparisons. The longest paths are from
the open-burst FIFO head through the WLAST comparison to ``m_w_o``, and from
``m_b_ready_i``, ``m_r_ready_i`` and the ready inputs through the counters,
which are short for a 64 MHz cycle. A Yosys run by hand (``read_slang``,
``proc``, ``check -assert``, generic ``synth``) reported no latch and no problem and
1,807 generic cells with 191 flops. No timing analysis in IHP SG13G2 has
been run on the unit.

10 Assertions
=============

The concurrent assertions at the end of the module are listed in the table
below. They are compiled when ``SYNTHESIS`` is not defined and are disabled
while the guard is in power-on reset.

============================ =================================================================
Assertion                    Checks
============================ =================================================================
``a_aw_before_w``            An engine W beat has a burst open or presented in the same cycle
``a_wlast_position``         The engine's WLAST ends the burst of its AW
``a_aw_len``                 Bursts of at most 16 beats
``a_engine_aw_stable``       The engine holds a pending AW stable
``a_engine_ar_stable``       The engine holds a pending AR stable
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
``a_guard_w_stable``         The guard holds its W beat until accepted
``a_guard_egress_stable``    The guard holds its abort beat until accepted
``a_release_drained``        The engine is released only with nothing owed and ``rst_n``
                             synchronized high
``a_drained_on_release``     Nothing is owed in the first cycle after the release
============================ =================================================================

11 Verification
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
is held low for a fraction of a cycle up to eight cycles.

The checks come from the models' own records of what was issued, not from
the guard. The controller matches every W beat to its burst in AW order and
requires the engine's data and strobes for beats taken while the engine runs
and WSTRB zero for beats taken while it is in reset, with WLAST on the last
beat. Each response carries the epoch (count of engine resets) of its
request, and a response of an earlier epoch taken by the engine is an error.
At each release the testbench requires that every burst has all its beats
and its response, that every read burst has returned, that a pending AW or
AR has been accepted and that every egress frame open or pending at the
reset has ended with the abort beat. The MAC sinks check frame contents and
take abort beats only in reset. The ingress checks require that a beat
discarded by the guard belongs to a transfer cut by the reset and that the
engine sees transfers from their first beat, in order. The pins are checked
for AXI and stream stability, with the replacement of a pending W or egress
beat at the reset counted apart (section 8). A test fails on any error, an
assertion message or the cycle watchdog, and also when the case it aims at
was not reached. The tests are listed in the table below.

=========================== ==================================================================
Test                        Content
=========================== ==================================================================
``pass_through``            4,000 cycles of traffic on every port without a reset
``reset_mid_write``         24 resets with an accepted burst part written and at least two
                            beats due
``reset_reads_outstanding`` 24 resets with six or more read bursts outstanding, read latency
                            up to 90 cycles, and reuse of their IDs after the release
``reset_mid_egress``        24 resets with a frame open on both egress ports
``reset_mid_ingress``       24 resets with a transfer in progress on the ingest port and a
                            report port, including drops that end after the release
``reset_aw_ar_pending``     24 resets with AW and AR held pending by the controller and W
                            beats pending, AWREADY and ARREADY returned 2 to 12 cycles later
``reset_random``            72 resets at random times with random ready rates
``first_cycle_access``      8 releases with ready inputs high: an ingress beat is taken by the
                            engine in its first cycle, and AW, W, AR and egress beats issued
                            in the engine's first active cycle are accepted at once
``por_only``                8 power-on resets in traffic, half of them during a drain, with
                            the pins checked idle, then traffic and one engine reset
=========================== ==================================================================

All nine tests pass for seeds 1, 2 and 3 (``make test-port_guard``). Seeds 4
to 11 were run by hand on the same binary and also pass. For seed 1 the run
counted 209 engine resets, 35 AW and 46 AR requests completed by the guard,
about 4,300 W beats sent with zero strobes, 291 abort beats, 421 discarded
transfers (38 of them ending after the release), 55 replaced W beats and 93
replaced egress beats. The ``cover`` lines of the log give these per seed.

``make mutants-port_guard`` runs ``dv/port_guard/mutants.sh``, which applies
the deliberate test bugs in the table below to copies of the module and runs
seed 1 with the guard's assertions compiled out. They are test bugs, never
switches in the product.

===================== ========================================================= ======
Mutant                Change                                                    Result
===================== ========================================================= ======
``no_drain``          Engine released without waiting for the drain             killed
``wlast_always``      WLAST on every guard beat                                 killed
``no_bready``         BREADY low in reset                                       killed
``abort_no_tuser``    Abort beat without TUSER                                  killed
``no_late_drop``      Ingress drop ends at the release                          killed
``no_aw_hold``        Pending AW dropped at reset                               killed
``reads_ignored``     Release without waiting for read bursts                   killed
``no_pending_egress`` A pending beat without an open frame is not ended         killed
``no_commit_bypass``  No length for a burst presented while none is open        killed
``strobes_kept``      Engine W beat passed through in reset                     killed
``ingress_leak``      Engine sees the rest of a cut ingress transfer            killed
``commit_on_take``    Burst counted at the AW handshake, not when presented     killed
===================== ========================================================= ======

Not run: formal proofs, coverage collection, gate-level simulation, and the
guard inside ``jsn_top`` with the real engine units, which waits for the top
level to instantiate it.
