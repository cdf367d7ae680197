===================================================
jsn_report_rx report parser and jsn_report_fifo
===================================================

1 Design
========

``jsn_report_rx`` takes the frames of one report ingress port, one 256-bit
beat per cycle, and decides for each frame whether it is an accepted
receiver report (interface specification, section 7.2). An accepted report
leaves as a ``report_t`` on a one-cycle pulse. Every other frame is kept in
the port's software receive queue, or dropped and counted when it does not
fit. The top level has one parser per port, and ``jsn_report_fifo`` merges
their reports into the report FIFO read by the retransmit scheduler.

The parser never stalls the port. Header fields are taken from the beats as
they pass, with a small multiplexer per header layout, and the two checksums
are summed beat by beat. The decision for a frame is made in the cycle after
its ``tlast`` beat. Every beat is also written into the software queue
buffer one cycle late, so that the decision for a frame is known before the
first beat of the next frame is written, and the write pointer of a frame
that is not kept is simply not advanced.

The unit is built from the modules in the table below.

======================== ================================================================
Module                   Contents
======================== ================================================================
``jsn_report_rx``        Configuration copy, beat counter, layout decode, header checks,
                         report body register, two checksum trees, decision, counters
``jsn_report_rx_swq``    Beat delay, frame writer with rollback, frame buffer, length
                         FIFO, read port
``jsn_report_fifo``      Arrival order of both ports, report FIFO, drop counter
======================== ================================================================

The datapath of one port is shown below. The numbers in brackets are the
cycles, counted from the ``tlast`` cycle T, in which each step acts on the
last beat of a frame.

.. code-block:: text

   s_t* --> beat counter, layout (T) --> header checks (T) --> end flags (T+1) --+
        |                          \--> body register (T)  --> stream lookup --+-> decision (T+1)
        |                           \-> word masks (T) --> checksum trees ----/        |
        |                                                   + accumulators (T+1)       |
        +--> beat delay (T+1) --> frame writer (T+1) <---- keep or roll back ----------+
                                        |                                              |
                                   frame buffer, length FIFO          report_valid_o, count_o (T+2)
                                        |
                         swq_read_i --> read port --> swq_data_o (2 cycles)

2 Ports
=======

2.1 jsn_report_rx
-----------------

The ports are listed in the table below. Types are those of ``jsn_pkg``.

==================== ===== ================= =====================================================
Port                 Dir   Type              Function
==================== ===== ================= =====================================================
``clk``              in    logic             Clock
``rst_n``            in    logic             Reset, asserted asynchronously, released synchronously
``cfg_wr_valid_i``   in    logic             Configuration write
``cfg_wr_i``         in    cfg_write_t       ``REPORT_PORT`` and ``CTRL`` of every stream are decoded
``s_tvalid_i``       in    logic             Report ingress AXI4-Stream
``s_tready_o``       out   logic             Equal to ``rst_n``
``s_tdata_i``        in    256 bits
``s_tkeep_i``        in    32 bits
``s_tlast_i``        in    logic
``s_tuser_i``        in    logic             Receive error, used on the ``tlast`` beat only
``report_valid_o``   out   logic             One-cycle pulse per accepted report, no backpressure
``report_o``         out   report_t          Held from the pulse until the next accepted report
``swq_status_o``     out   swq_status_t      Frames queued, length and error flag of the oldest
``swq_read_i``       in    logic             Read of one 32-bit word of the oldest frame
``swq_word_i``       in    10 bits           Word index ``w``, bytes ``4w`` to ``4w + 3``
``swq_data_valid_o`` out   logic             Read answer, exactly two cycles after ``swq_read_i``
``swq_data_o``       out   32 bits           Byte ``4w`` in bits 7:0, zero beyond the frame
``swq_pop_i``        in    logic             Removes the oldest frame, no effect when empty
``count_o``          out   count_pulse_t     ``REPORTS_ACCEPTED``, ``REPORTS_REJECTED``,
                                             ``SW_FRAMES`` and ``SW_DROPS`` of port ``PortIndex``
``active_o``         out   logic             Clock gate enable (section 9), combinational
==================== ===== ================= =====================================================

The parameters are ``Cfg`` (``jsn_cfg_t``), ``PortIndex`` (0 or 1, which
fills ``report_o.port`` and selects the counters), ``report_t`` and
``swq_status_t``.

2.2 jsn_report_fifo
-------------------

The ports are listed in the table below.

=============== ===== ============================ ==============================================
Port            Dir   Type                         Function
=============== ===== ============================ ==============================================
``clk``         in    logic                        Clock
``rst_n``       in    logic                        Reset
``in_valid_i``  in    ``[Cfg.num_ports-1:0]``      Report pulse of each parser
``in_i``        in    ``report_t [Cfg.num_ports]`` Report of each parser
``out_valid_o`` out   logic                        Oldest report present
``out_ready_i`` in    logic                        Oldest report taken
``out_o``       out   report_t                     Oldest report, held until taken
``count_o``     out   count_pulse_t                ``REPORT_FIFO_DROPS``
``active_o``    out   logic                        Clock gate enable (section 9), combinational
=============== ===== ============================ ==============================================

In ``jsn_top`` each report port reaches ``s_t*`` of ``jsn_report_rx`` through a register
(interface specification, section 2.3), which adds one cycle from the pins
to every figure of this unit counted from a beat's handshake.

3 Parsing pipeline
==================

3.1 Layouts
-----------

The EtherType at bytes 12 and 13, and at bytes 16 and 17 after a tag of
0x8100, gives one of four layouts in the first beat. The layout is
registered for the later beats of the frame. The offsets of each layout are
in the table below, in bytes from the start of the frame.

================ ===== ===== ====== ========= =========================
Layout           IP    UDP   Report Frame end Beat and bytes of the end
================ ===== ===== ====== ========= =========================
IPv4             14    34    42     106       Beat 3, 10 bytes
IPv4, 802.1Q     18    38    46     110       Beat 3, 14 bytes
IPv6             14    54    62     126       Beat 3, 30 bytes
IPv6, 802.1Q     18    58    66     130       Beat 4, 2 bytes
================ ===== ===== ====== ========= =========================

Every field is taken at a fixed beat and byte position of its layout, and
the positions are computed at elaboration from the layout offsets. The IP
header lies in beat 0. The UDP port and length lie in beat 1 for every
layout, and the UDP checksum field in beat 1 or, with IPv6 and a tag, in
beat 2. The report starts in beat 1 or 2.

3.2 Checks per beat
-------------------

A running flag holds whether the frame can still be a report. It is cleared
by any of the checks below, each made in the cycle its beat arrives.

======== ============================================================================
Beat     Check
======== ============================================================================
0        EtherType IPv4 or IPv6. IPv4: first byte 0x45, total length 92, MF and
         fragment offset zero, protocol 17. IPv6: version 6, payload length 72,
         next header 17
1        UDP destination port equal to the copy of ``REPORT_PORT``, UDP length 72
Not last ``tkeep`` all ones
Last     Beat index and ``tkeep`` equal to the end of the layout (section 3.1)
======== ============================================================================

The zero test of the UDP checksum field is registered at its beat.

3.3 Report body
---------------

The report bytes are captured into a 50-byte body register as their beats
pass. Each body byte has its own load enable, set in the beat that holds
that byte for the frame's layout, and a four-way multiplexer on the byte
position. The zero fields at report bytes 14, 15 and 20 to 31 are not
stored. The body loads only while the running flag is set, so frames that
fail the beat 0 checks leave it idle.

The body of a frame is complete at the end of its ``tlast`` cycle and is
overwritten no earlier than by the second beat of the next frame, which
leaves the cycle after ``tlast`` for the decision.

3.4 Checksums
-------------

Two ``jsn_csum_tree`` instances of 16 words, with their input register and
no further pipeline, sum the big-endian 16-bit words of each beat that lie
in a layout's range. The word masks are a constant table indexed by layout
and beat number (beats 0 to 4, zero from beat 5).

================= =========================== ===================================
Sum               Range                       Start value
================= =========================== ===================================
IPv4 header       The 20 header bytes         0
UDP               Source address to the end   0x0059 (protocol 17 plus length 72)
                  of the report
================= =========================== ===================================

The UDP range starts at the source address because the addresses are
directly followed by the UDP header in both IP versions. The words outside
the ranges, and all words of a frame that has already failed, are fed as
zero. An accumulator per tree adds the sums of the earlier beats, and
returns to its start value after a frame's last beat. The final sums are
formed in the cycle after ``tlast`` and compared with 0xFFFF.

3.5 Decision
------------

In the cycle after ``tlast`` the frame is an accepted report when the
registered end flags (running flag, ``tuser`` low), the report type byte,
the stream range, the stream's enable and session in the configuration copy
and both checksums are correct. ``report_o`` and ``report_valid_o`` are
registered from this decision, so the report pulse is two cycles after the
``tlast`` cycle. The same cycle tells the software queue whether to keep the
frame. Because an accepted report has at least four beats, two report pulses
of one port are at least four cycles apart.

4 Acceptance rules as built
===========================

The rules of section 7.2 of the specification are applied as in the table
below. A frame that fails any of them is not a report.

=========================================== ============================================================
Rule                                        As built
=========================================== ============================================================
``tuser`` low on the ``tlast`` beat         ``tuser`` on other beats is ignored
Ethernet II, optional 802.1Q                Only TPID 0x8100 is a tag, and only one. Other EtherTypes,
                                            0x88A8 included, are not IP
IPv4 header                                 Byte 0x45 (so IHL 5), MF clear, offset zero, DF and the
                                            reserved flag ignored, protocol 17, header sum 0xFFFF
IPv6 header                                 Version 6, next header 17. Traffic class, flow label and
                                            hop limit ignored
Lengths                                     IPv4 total length 92 or IPv6 payload length 72, UDP length
                                            72, and the frame ends exactly at the end of the report
Ethernet padding                            Never applies to a report, whose shortest frame is 106
                                            bytes. A byte after the report rejects the frame
UDP destination port                        Equal to ``REPORT_PORT``, which resets to 0x4A53
UDP checksum                                Sum 0xFFFF over the pseudo-header, the UDP header and the
                                            report. A zero field is accepted without a sum over IPv4
                                            and rejected over IPv6
Type byte                                   0x30
Stream                                      Report byte 2 below ``Cfg.num_streams``, enabled in
                                            ``CTRL``, session in report byte 1 equal to ``CTRL`` bits
                                            15:8
Beats                                       Every beat before the last has ``tkeep`` all ones
=========================================== ============================================================

The path byte is passed as its low five bits and is not checked, because
section 7.2 has no rule for it. The zero fields of the report are not
checked.

A frame that is not accepted but whose UDP destination port equals
``REPORT_PORT`` pulses ``REPORTS_REJECTED`` of its port once, in the cycle
after the decision, together with ``SW_FRAMES`` or ``SW_DROPS``. The port is
looked for in every frame whose header carries UDP, as in the table below.
It is compared only when both of its bytes are in the frame, so a frame that
ends before them is not counted. The field lies in beat 1 or beat 2.

================= ===================================================================
Header            UDP destination port
================= ===================================================================
IPv4              Version 4, IHL 5 to 15, fragment offset 0 (MF ignored), protocol
                  17. The port is at byte 2 after the header of 4 x IHL bytes
IPv6              Version 6, next header 17. The port is at byte 42 of the IP header.
                  Extension headers are not followed
Any other         Not UDP, never counted
================= ===================================================================

5 Software receive queue
========================

5.1 Storage
-----------

Each port has a frame buffer of ``Cfg.swq_bytes / 32`` beats (128 beats of
256 bits) in ``jsn_ram_1r1w``. Frames are stored whole and start on a beat
boundary, so a frame occupies its length rounded up to whole 32-byte beats,
and at least one beat. A frame fits when its beats are no more than the
free beats, so a 4,096-byte frame fits an empty queue and a longer frame
never fits. Since every frame takes at least one beat, at most 128 frames
are queued, below the 255 frames that the 8-bit count of ``SWQ_STATUS``
can show.

A length FIFO (``jsn_fifo``, 128 entries) holds for each queued frame its
length in bytes, its ``tuser`` flag and a flag for a last beat with no kept
byte, which still occupies a beat. The frame length is 32 bytes for every
beat before the last plus the number of ``tkeep`` bits of the last beat.
Other ``tkeep`` is not allowed at the port (interface section 7.2). A partial
beat before ``tlast`` would be stored and counted as 32 bytes, and a sparse
last beat would keep its bytes at their lanes.

5.2 Writing and rollback
------------------------

Every beat is registered and written one cycle after it arrives. The first
beat of a frame is written at the commit pointer, which marks the end of
the queued frames, and the following beats at consecutive addresses. A beat
is written only while the frame so far fits in the free space, and a frame
that missed one beat stays dropped even when a pop frees space later. At the
last beat, in the decision cycle of section 3.5:

* An accepted report is neither kept nor counted by the queue.
* Any other frame that fits is kept. The commit pointer moves past it, its
  length FIFO entry is pushed and ``SW_FRAMES`` counts it.
* Any other frame is dropped and counted in ``SW_DROPS``.

The beats of a frame that is not kept stay in the free space and are
overwritten by the next frame. The oldest frame appears in ``swq_status_o``
two cycles after the ``tlast`` cycle.

5.3 Read port
-------------

A read of word ``w`` reads beat ``w / 8`` of the oldest frame in the cycle
of ``swq_read_i`` and answers two cycles later. The bytes at or beyond the
frame length, and every byte when the queue is empty, read as zero. The
frame buffer is read only when the first byte of the word is inside the
frame. The byte mask is fixed when the read is issued, so a pop in the next
cycle does not change the answer.

5.4 Pop
-------

``swq_pop_i`` with a frame queued moves the head pointer past the oldest
frame, by its length in beats plus one for an empty last beat, and pops its
length FIFO entry. A pop of an empty queue has no effect. A pop and a frame
arriving in the same cycle act independently, and the new frame is queued
behind the others.

6 Report FIFO
=============

One report enters the FIFO per cycle. When reports arrive from both ports
in one cycle, port 0 enters and port 1 waits in a holding register of its
port for one cycle. Held reports enter ahead of new ones. Because a port
produces a report at most every four cycles, a holding register is free
whenever its port produces the next report (assertion ``a_held_room``). A
report whose turn comes while the FIFO holds ``Cfg.report_fifo_depth``
reports is dropped and counted in ``REPORT_FIFO_DROPS``.

The reports are stored in ``jsn_fifo_ram`` (16 entries of 381 bits, which
the RAM wrapper places in a macro), whose output prefetch presents the
oldest report from a register. While the FIFO is empty, the report whose
turn it is appears at the output in its pulse cycle and enters the FIFO
only when the retransmit scheduler does not take it in that cycle. It then
stays at the output unchanged from the prefetch register. A report of an
idle FIFO therefore costs no cycle, one held for a tie costs one, and the
output valid and data depend on the parsers' registered outputs through
the pick multiplexer.

7 Configuration and reset
=========================

Each parser keeps a copy of the enable bit and session number of every
stream (``CTRL`` bit 0 and bits 15:8) and of ``REPORT_PORT``, written from
the configuration bus. A write to ``CTRL`` of a stream at or beyond
``Cfg.num_streams`` is ignored. The copy is used when the decision is made.

Reset clears the copy (``REPORT_PORT`` returns to 0x4A53), the beat
counter, the software queue and the report FIFO. Queued frames and reports
are lost. A frame cut by a reset leaves no trace, but the beats of it that
arrive after the reset are taken as a new frame, which is never a report and
goes to the software queue. A frame may start in the first cycle after the
reset.

8 Power
=======

The frame buffer is enabled only for a written beat or a read inside a
frame. The body register loads a byte only in its beat and only for frames
that passed beat 0. The checksum words of frames that have failed are fed
as zero. ``report_o``, the holding registers of the report FIFO, the read
lane and mask, the read data and the last ``tkeep`` load only when their
data is used. The configuration copy loads only on its writes.

9 Clock gating
==============

Each parser with its software queue and the report FIFO run on their own
gated clocks (bits 7, 8 and 9 of ``CLOCK_ENABLE``). ``active_o`` is
combinational and is never registered, so an ingress beat, a configuration
write, a window read or a pop opens the gate in its own cycle. A parser is
active while any of the inputs below is high or any of its internal states
has to move: ``s_tvalid_i``, ``cfg_wr_valid_i``, ``swq_read_i``,
``swq_pop_i``, the checksum tree stages, the frame end flag, the report
pulse, a counter pulse, the held beat of the software queue and the two read
stages. A queue that holds frames but is neither read nor popped is not
active. The report FIFO is active while a report arrives or is held, while
its level is not zero, while a counter pulse is high, and while its input
ready is low. That ready is a register that is low in reset, so the first
cycle after reset is clocked once to raise it. With no input and everything
drained both units are inactive and their RAMs are not enabled.

10 Assertions
=============

The concurrent assertions at the end of the modules are listed in the table
below. They are compiled when ``SYNTHESIS`` is not defined.

=========================== ============ ================================================================
Assertion                   Module       Check
=========================== ============ ================================================================
(initial)                   parser       ``PortIndex`` below 2, UDP port and length in beat 1, report
                                         within beats 1 to 4 for every layout
``a_ready_out_of_reset``    parser       ``s_tready_o`` high whenever ``rst_n`` is high
``a_tree_aligned``          parser       Both trees valid together, frame end with the last beat's sums
``a_report_spacing``        parser       Two report pulses at least four cycles apart
``a_report_fields``         parser       Report port is ``PortIndex``, stream below ``Cfg.num_streams``
``a_report_or_queue``       parser       Every frame end has exactly one outcome: report, stored or dropped
``a_count_single``          parser       At most one of the three outcome counters per cycle
``a_rejected_queued``       parser       A rejected report is also stored or dropped
``a_active_inputs``         parser       ``active_o`` high with any input the parser takes
(initial)                   queue        Whole beats, at most 4 KB, frame count fits ``SWQ_STATUS``
``a_used_bound``            queue        Used beats at most the buffer size
``a_frames_with_space``     queue        No frames exactly when no beats are used
``a_write_in_free_space``   queue        Every write inside the free space after the queued frames
``a_no_collision``          queue        No read and write of one beat in one cycle
``a_entry_room``            queue        Length FIFO has room at every store
``a_pop_empty_no_change``   queue        A pop of an empty queue changes no pointer or count
``a_read_latency``          queue        Every read answered exactly two cycles later
``a_head_occupies``         queue        Oldest frame occupies at least one and at most the used beats
``a_ram_idle``              queue        No buffer read or write while the queue is inactive
``a_held_room``             FIFO         A port's report never arrives over its own held report
``a_drop_only_full``        FIFO         A report is dropped only with the FIFO full
``a_active_inputs``         FIFO         ``active_o`` high with any arriving report
``a_idle_empty``            FIFO         No output valid while inactive
``a_out_stable``            FIFO         Output held until taken
``a_through_order``         FIFO         A report passed straight to the output has no older report waiting
=========================== ============ ================================================================

The FIFO wrappers add their own overflow, underflow and level assertions.

11 Verification
===============

11.1 Testbench
--------------

``dv/report_rx/tb_report_rx.sv`` has two parsers (``PortIndex`` 0 and 1,
``JsnCfgSmall``) on one configuration bus and one report FIFO. Its frame
builder writes report frames of every layout from the specification,
computes the IPv4 header checksum and the UDP checksum itself, and can give
each frame one defect. A separate reference classifier applies the rules of
section 7.2 of the specification to the frame bytes one by one and gives
the expected report or a software queue entry. Every directed frame is also
checked against its intended outcome, which catches a builder error. The
software queue model counts space in beats as in section 5.1.

The monitors check every report against the classifier in order, the report
FIFO output against the parser reports in arrival order (port 0 first), each
counter pulse, ``s_tready_o`` against ``rst_n`` and every read answer, value
and latency. The software queues are emptied at the end of every test by
reading each frame whole, two words beyond it and word 1,023, then popping
it. Bytes beyond the frame in the last beat and the data of idle cycles are
random. A test passes with no error, and the run fails on any assertion
message.

Each parser and the report FIFO are clocked through their own
``jsn_clock_gate`` with ``en_i`` tied to the unit's ``active_o``, so every
test runs with the units gated. The gates are also held open while
``rst_n`` is low, because Verilator 5.052 evaluates ``disable iff`` only at
clock edges and an assertion attempt cut by a reset would otherwise fail at
the first edge after it. The define ``TB_UNGATED`` keeps the gates open. At
the end of every test, with all inputs idle and the queues drained, the
testbench checks that ``active_o`` of all three units is low. The reference
classifier also names every frame whose UDP destination port is
``REPORT_PORT``, from the frame bytes, and the testbench checks
``REPORTS_REJECTED`` of each port against it after every test.

``make test-report_rx`` builds with Verilator (``--binary --timing -Wall
--assert``) and runs seeds 1, 2 and 3. Each test prints ``PASS`` or
``FAIL`` with its name, tagged with the seed, and a seed that stops early
or misses its summary line fails as a whole.

11.2 Tests
----------

The tests are listed in the table below. Rejected frames are sent on
alternating ports, each followed by a good report.

======================================= =============================================================
Test                                    Content
======================================= =============================================================
``report_rx_accept_layouts``            A report in every layout on each port, IPv4 with a zero UDP
                                        checksum and with DF set
``report_rx_reject_ip_csum``            IPv4 header checksum off by one, both IPv4 layouts
``report_rx_reject_udp_csum``           Wrong UDP checksum in every layout, zero checksum over IPv6
``report_rx_reject_port``               One bit of the destination port changed, a report to the old
                                        port after a ``REPORT_PORT`` write
``report_rx_reject_type``               Type bytes 0x31, 0x20, 0x10 and 0x3F
``report_rx_reject_length``             UDP length 74, IP length one over, 1 to 40 bytes after the
                                        report, a consistent report of 62 and of 66 bytes
``report_rx_reject_session``            Session differing from the stream's
``report_rx_reject_disabled``           Disabled stream, then accepted once enabled
``report_rx_reject_stream_range``       Streams 8, 9, 128 and 255 after a ``CTRL`` write to stream 8
``report_rx_reject_tuser``              Good reports with ``tuser`` on the last beat
``report_rx_reject_fragment``           MF set, offsets 1 and 0x1000, IHL 6 with options, protocol 6
``report_rx_reject_next_header``        IPv6 next header 0, 6 and 44, EtherTypes 0x0806 and 0x88A8
``report_rx_reject_truncated``          1, 2, 31 and 64 bytes cut from the end of a report
``report_rx_back_to_back``              6 rounds of 40 frames per port with no idle cycle: 40% reports,
                                        30% reports with one random defect, 30% other frames of 1 to
                                        2,600 bytes, 5% to 10% with ``tuser``, report FIFO ready 90%
``report_rx_random_gaps``               The same with 30% idle cycles before beats
``report_rx_swq_fill_drop``             Four 1,000-byte frames fill the queue, the fifth and a short one
                                        drop, one pop makes room again, 4,096 bytes fit an empty queue,
                                        4,097 and up to 9,000 bytes never do
``report_rx_swq_read_beyond``           Frames of 1, 2, 3, 5, 33 and 64 bytes read to word 20, words 500
                                        to 502 and 1,023, reads of an empty queue
``report_rx_swq_frame_limit``           131 one-beat frames back to back, one of them empty: 128 kept
``report_rx_swq_pop_empty``             Pops of both empty queues, then frames stored and read
``report_rx_pop_during_arrival``        A pop from two cycles before to three cycles after a frame's
                                        ``tlast``
``report_rx_fifo_same_cycle``           12 pairs of reports ending in the same cycle on both ports
``report_rx_fifo_full_drop``            20 reports with the FIFO output stalled: 16 kept, 4 dropped
``report_rx_reset_mid_frame``           Reset with frames queued, a report in the FIFO and a frame half
                                        sent on each port, then reports after the reset
``report_rx_first_cycle_after_reset``   A frame on each port from the first cycle after reset
``report_rx_rejected_count``            Reports to ``REPORT_PORT`` with a bad UDP checksum, type 0x31,
                                        ``tuser`` and UDP length 74 in every layout, IHL 6 to 15, a
                                        first and a later fragment, other ports, protocol 6, ARP,
                                        frames ending inside and just after the port field, a changed
                                        ``REPORT_PORT``, 40 random frames
======================================= =============================================================

11.3 Results
------------

All 25 tests pass for seeds 1, 2 and 3 with the units gated
(``make test-report_rx``). With seed 1, ``report_rx_back_to_back`` and
``report_rx_random_gaps`` together send 425 accepted reports and 535 other
frames, of which 409 are queued and 126 dropped at a full queue. In the
seed 1 run the gate of parser 0 was closed in 21,188 of 45,022 cycles, that
of parser 1 in 23,018 and that of the report FIFO in 43,689. The tests keep
the ports busy, so these figures say nothing about an idle block.

``make lint-report_rx`` runs Verilator ``-Wall`` lint, slang and the Yosys
structural checks (no latch, no combinational loop, no undriven or multiply
driven net) on ``dv/report_rx/lint_report_rx.sv``, which holds both parsers
and the report FIFO in ``JsnCfgFull``. All three pass.

11.4 Planted test bugs
----------------------

The testbench was run with seed 1 against copies of the RTL, each with one
deliberate test bug from the table below. These bugs are not in the design.
A bug counts as caught when a test prints ``FAIL`` or the run stops on an
assertion.

=================== ===================================================== =================================
Test bug            Change                                                Result
=================== ===================================================== =================================
``v6_csum_ignored`` UDP checksum not checked over IPv6                    Caught, 22 test failures
``fifo_order``      Port 1 enters the report FIFO ahead of port 0         Caught, 4 test failures
``fits_strict``     A frame fits only with one beat to spare              Caught, 11 test failures
``read_no_mask``    Bytes beyond the frame not zeroed on reads            Caught, 23 test failures
``tuser_ignored``   ``tuser`` on the last beat ignored                    Caught, 15 test failures
``mf_ignored``      MF flag ignored                                       Caught, 14 test failures
``session_ignored`` Session number not compared                           Caught, 18 test failures
``tail_beat``       An empty last beat not counted at a pop               Caught by ``a_head_occupies``
``pulse_hold``      Report pulse and counter pulses left out of           Caught by ``a_held_room``
                    ``active_o``
``reject_no_port``  Every frame that is not a report counted as rejected  Caught, 22 test failures
=================== ===================================================== =================================

The last two were run with the units gated, the others before the clock
gates were added.

The failure counts include later tests that inherit the wrong queue
contents. The bug list is not part of ``make``.

12 Known issues
===============

The items in the table below differ from the specification or were not
checked.

=============================================== ===============================================================
Item                                            State
=============================================== ===============================================================
Software queue space                            Counted in 32-byte beats (section 5.1). Section 7.4 of the
                                                specification counts bytes, so a frame that would fit by
                                                bytes can be dropped, and at most 128 frames are queued
                                                where the specification allows 255. The transaction model
                                                in ``dv/tlm`` counts bytes and 255 frames
Path byte                                       Low five bits passed to ``report_o.path`` without a range check
Full-size configuration                         Linted and elaborated only, not simulated
Synthesis and timing                            Not run for these modules. The decision cycle holds the
                                                tree adders, the accumulator add, the compare and the
                                                software queue pointer update
Report FIFO model near full                     The testbench model is exact only while the FIFO output is
                                                stalled or the FIFO is not full, and the tests keep to that
``REPORTS_REJECTED`` over IPv6                  A UDP header behind IPv6 extension headers is not found, so
                                                such a frame to ``REPORT_PORT`` is not counted
Gates in reset in the testbench                 Held open while ``rst_n`` is low (section 11.1), so the
                                                gated runs do not cover a unit clocked by its activity
                                                alone during a reset
Report FIFO activity                            Any level keeps the gate open, also while the retransmit
                                                scheduler is not taking a report
=============================================== ===============================================================

