===========================================
jsn_dram_rd: DRAM read engine
===========================================

1 Design
========

``jsn_dram_rd`` reads granted packets back from their ring slots in DRAM and
hands them to the framers. It owns the AXI read address and read data
channels. A read request from the buffer manager goes to one of four buffers, the
data buffer or the retransmit area of its port. Each buffer
plans the bursts of its frames, reserves space for a burst when the burst is
issued, lands the returned beats by ID at that space and presents the frames
in request order as frame descriptors and 256-bit payload beats. Because the
landing place of a beat is fixed at issue, the buffer is also the reorder
buffer, and read data may return in any order between IDs.

The unit is built from two modules, listed in the table below.

========================= ============================================================
Module                    Contents
========================= ============================================================
``jsn_dram_rd``           SEGMENT copy, request routing, burst selection, AR register,
                          rate counter, ID table, R input register, event merge
``jsn_dram_rd_buffer``    Frame table, burst planning, space reservation, landed
                          bitmap, payload RAM, beat reader, frame descriptor output
========================= ============================================================

``jsn_dram_rd_buffer`` is instantiated twice per port. The data buffer has
``Cfg.egress_buf_beats`` beats (128 beats, 8 KB) and three frame entries. The
retransmit area has ``Cfg.retx_area_beats`` beats (16 beats, 1 KB) and two
frame entries. Both keep their payload in ``jsn_ram_1r1w`` of 512-bit words.

2 Ports
=======

The ports are listed in the table below. The struct-typed per-port ports are
unpacked arrays ``[Cfg.num_ports]``, and the one-bit per-port ports are packed
vectors ``[Cfg.num_ports-1:0]``.

===================== ===== ================= =====================================================
Port                  Dir   Type              Function
===================== ===== ================= =====================================================
``clk``               in    logic             Clock
``rst_n``             in    logic             Reset, asserted asynchronously, released synchronously
``cfg_wr_valid_i``    in    logic             Configuration write
``cfg_wr_i``          in    cfg_write_t       Only ``SEGMENT`` of each stream is decoded
``read_req_valid_i``  in    logic             Read request, valid only, always accepted
``read_req_i``        in    frame_req_t       ``kind`` selects data or retransmit area of ``port``
``ar_valid_o``        out   logic             AXI read address
``ar_ready_i``        in    logic
``ar_o``              out   axi_addr_t        ID, address, length (size 6 and INCR are fixed at the top)
``r_valid_i``         in    logic             AXI read data
``r_ready_o``         out   logic             Low in reset, high otherwise
``r_i``               in    axi_rdata_t
``read_done_valid_o`` out   logic             Read done to the buffer manager, valid only
``read_done_o``       out   read_done_t       Read tag of the request, error set for an aborted frame
``desc_valid_o``      out   logic             Descriptor information, valid only
``desc_o``            out   desc_info_t       Port, kind, stream, path, length
``data_fd_*``         both  frame_desc_t      Data frame descriptors per port (valid, ready, data)
``data_beat_*``       both  egress_beat_t     Data payload beats per port (valid, ready, data)
``retx_fd_*``         both  frame_desc_t      Retransmission frame descriptors per port
``retx_beat_*``       both  egress_beat_t     Retransmission payload beats per port
``count_o``           out   count_pulse_t     ``CntStrayReadResp`` and ``CntReadError`` pulses
===================== ===== ================= =====================================================

3 Requests and frame entries
============================

A read request is written straight into the next free entry of its buffer in
the cycle after it arrives. The entry holds the ``frame_req_t``, the first
burst length and, once the descriptor returns, its fields. The first burst
length is fixed at this point from the stream's ``SEGMENT`` (section 4).

Each port can hold three data frames and two retransmissions. The buffer
manager must not send a request to a buffer whose entries are all in use
(assertion ``a_no_overflow``). An entry is in use from its request until its
frame descriptor has been taken, its last beat has been taken and its read
done has been sent. A request can take it from the second cycle after the
last of these. The pacer grants a port's next frame when the current frame
starts, so in normal operation a port holds its current frame and one
fetched-ahead frame, and the third data entry and the second retransmit entry
are margin. An aborted frame holds its entry until all its bursts have
returned (section 8).

``SEGMENT`` is kept per stream in flops (8 bits, reset value 128) and is
written when the configuration bus carries a write to
``stream_reg(s, StrSegment)``.

4 Burst issue
=============

4.1 Burst plan
--------------

Each buffer issues the bursts of its frames in request order, one frame at a
time. A burst is an INCR burst of 64-byte beats that does not cross a 1 KB
boundary. The lengths are as in the table below, where ``n`` is the beat
index in the 1 KB page of the burst's first beat (address bits 9 to 6).

================== ==================================== ==================================
Burst              Start                                Beats
================== ==================================== ==================================
First              Slot address (descriptor beat)       ``min(16, 1 + SEGMENT/64, 16 - n)``
Each later burst   Slot address + 64 x (beats so far)   ``min(16, P - payload beats so far, 16 - n)``
================== ==================================== ==================================

``P`` is the payload length of the descriptor in beats, rounded up. Later
bursts are issued only after the descriptor beat has returned. When the first
burst already covers the payload (``P`` at most the first burst length less
one), no later burst is issued. Beats of the first burst beyond the payload
are read, checked for errors and discarded.

4.2 Space reservation
---------------------

A burst is issued only when its buffer has room for its payload beats (the
first burst's length less one, or a later burst's length). That space is
reserved at issue, at the buffer's reserve pointer, and becomes the landing
place of the burst. When the descriptor shows that the first burst reached
beyond the payload, the excess is returned at once. This happens only to the
frame that is issuing, so the space is still at the end of the reserved
region. Space is freed one beat at a time as the beat reader takes words, or
in one step for the unread rest of an aborted frame. The reserved count never
exceeds the buffer size (``a_reserved_bound``).

The next frame of a buffer starts issuing when the frame before it has issued
its last burst. A fetched-ahead 8 KB frame therefore issues its bursts as the
current frame drains. The retransmit area is 16 beats, so a full 16-beat
burst waits until the area is empty and the retransmission passes through the
area one burst at a time. A fetched-ahead data frame never holds the
retransmit area.

4.3 Selection and rate rule
---------------------------

The AR register is loaded in a cycle in which it is empty, a buffer has a
burst ready and an ID is free. A retransmit burst is taken first, round robin
between ports. A new-data burst is taken next, round robin between ports,
under this rate rule:

  A new-data burst of ``n`` beats is accepted on AR no sooner than ``n``
  cycles after the previous new-data burst was accepted. Retransmit bursts are
  exempt.

New data therefore never asks for more than one beat per cycle, which is
what the read channel returns, so at most about one new-data burst stands
ahead of a retransmission in the memory controller. A counter loaded with
``n - 1`` at the AR handshake of a new-data burst enforces the rule, and
``a_rate_rule`` checks it. A burst already in the AR register is not
withdrawn, so one new-data burst can still go ahead of a retransmission that
arrives while ARREADY is low.

5 Read IDs
==========

Each burst gets its own ID, the lowest free one of the first
``Cfg.num_read_ids`` (16). An ID becomes busy when its burst is loaded into
the AR register and free when the burst's RLAST beat has been processed, so
an ID is reused only after its previous burst has completed
(``a_id_free_on_load``). The ID table holds, per ID, the fields in the table
below.

=============== ========= ==========================================================
Field           Bits      Use
=============== ========= ==========================================================
busy            1         Burst loaded and not complete
issued          1         AR handshake done and RLAST not yet received
buffer          2         Port and kind of the buffer
frame           2         Frame entry in that buffer
index           8         Payload beat index of the next beat
descriptor      1         The next beat is the descriptor
beats left      5         For the RLAST check (``a_rlast_count``)
=============== ========= ==========================================================

A beat is processed in the cycle after it arrives, from the R input
register. It belongs to a burst only if its ID had completed an AR handshake
before the beat arrived. The issued flag is sampled on arrival for that
reason, so a stray beat that meets a newly loaded ID in the same cycle is
still taken as stray.

6 Landing and reorder
=====================

A payload beat with index ``i`` of frame ``f`` lands at buffer word
``base(f) + i`` (modulo the buffer size), where ``base(f)`` is the reserve
pointer when the frame's first burst was issued. A landed bit per buffer word
is set when the word is written and cleared when the beat reader takes it.
The beat reader takes words in order and only when their landed bit is set,
so beats are presented only once landed, in frame order, whatever order the
bursts returned in. A write to a word whose landed bit is still set is an
error (``a_write_free_location``).

The descriptor beat is not written to the RAM. Its sample time, length,
checksum partial and packet number (``descriptor_t``, length in bytes 8 to 9)
go into the frame entry, and ``desc_info_t`` (port, kind, stream, path,
length) is sent on ``desc_valid_o`` in the next cycle. A frame produces one
``desc_valid_o`` whatever happens to it, with length 0 when its descriptor
failed.

7 Frame output
==============

A buffer presents the frame descriptors of its frames in request order. A
descriptor is presented once its descriptor beat has landed, or once the
frame has been aborted. ``frame_desc_t`` carries the ``frame_req_t`` and the
descriptor fields. A frame whose descriptor read failed shows length 0.

The payload is presented as 256-bit beats, bytes 0 to 31 of a DRAM word
first. ``keep`` is all ones except on the last beat, where it covers the rest
of the length, and ``last`` marks the final beat. The beat reader reads a RAM
word in the cycle the output register frees after the second half of the
previous word, so a port presents one beat per cycle while data is present.
The descriptor and beat channels are independent, and a frame's beats may be
presented before its descriptor is taken.

The final beat of a frame is presented only when all bursts of the frame
have returned. A read error on a beat that follows the payload in the first
burst can still abort the frame this way. Between two frames of one buffer
the beat output idles for two cycles while the frame entry is released.

8 Errors and stray beats
========================

A beat with a response other than OKAY aborts its frame, as does a descriptor
whose length is 0 or more than 8,192 bytes. The abort takes effect in the
cycle after the beat is processed, and has the effects in the table below.

======================== ===================================================================
Item                     Effect of the abort
======================== ===================================================================
Bursts                   No further burst is issued. Beats of bursts already issued are
                         discarded as they return, and the error beat is never written.
Frame descriptor         Presented as usual, with length 0 if the descriptor failed
Payload beats            Beats already presented stand. After the beat that is presented
                         when the abort takes effect, one beat with ``keep`` 0, ``last`` 1
                         and ``aborted`` 1 ends the frame. If nothing was presented, that
                         beat is the only one.
Read done                Sent with ``error`` 1 once all issued bursts of the frame have
                         returned
``CntReadError``         One pulse per aborted frame
Buffer space             Returned in one step, with the landed bits of the unread words
                         cleared, once all issued bursts have returned
======================== ===================================================================

A descriptor length of 0 or over 8,192 is not a DRAM read error in the sense
of the interface specification. It is counted as ``READ_ERROR`` because the
frame is lost in the same way.

A beat whose ID has no burst that completed its AR handshake is accepted,
discarded and counted, one ``CntStrayReadResp`` pulse per beat. ``r_ready_o``
follows the internal reset, so it is high from the first cycle after reset
and stray beats after reset are taken. Read data of a burst issued before
a reset that arrives after the ID has been reused for a new burst cannot be
told apart from the new burst's data. The memory controller must not return
such data after the engine's first AR on that ID.

9 Read done
===========

``read_done_valid_o`` carries the frame's read tag one cycle after the last
outstanding burst of the frame has returned, with ``error`` set for an
aborted frame. Completions happen only on R beats, so at most one read done
leaves per cycle (``a_one_event``).

10 Implementation notes
=======================

The storage of the unit is listed in the table below.

============================= ====================== =============================
Item                          Size                   Implementation
============================= ====================== =============================
Data buffers                  2 x 128 x 512 bits     ``jsn_ram_1r1w``
Retransmit areas              2 x 16 x 512 bits      ``jsn_ram_1r1w``
Frame entries                 10 x about 360 bits    Flops, loaded on events only
R input register              519 bits               Flops, loaded on each beat
SEGMENT copy                  128 x 8 bits           Flops
ID table                      16 x 20 bits           Flops
Landed bits                   2 x (128 + 16)         Flops
============================= ====================== =============================

The longest paths are the burst candidate of each buffer through the
selection into the AR register, the ID table and the buffer's issue state,
and the R input register through the ID table into the RAM write port and the
frame entries. A framer's ``beat_ready_i`` reaches the RAM read enable of
its buffer combinationally. Adders are at most 40 bits (the issue address).
The release of an aborted frame's space compares each buffer word with the
unread range in one cycle (128 7-bit comparisons per data buffer). No path
has been timed yet. Yosys (``read_slang``, ``proc``, ``check``) was run by
hand on the unit and reported no latch and no problem.

11 Assertions
=============

The concurrent assertions at the end of the two modules are listed in the
table below. They are compiled when ``SYNTHESIS`` is not defined.

============================ ======================= =============================================
Assertion                    Module                  Checks
============================ ======================= =============================================
``a_no_overflow``            buffer                  No request to a buffer with every entry in use
``a_reserved_bound``         buffer                  Reserved beats never exceed the buffer size
``a_take_valid``             buffer                  A burst is taken only when offered
``a_beat_frame_valid``       buffer                  A beat belongs to a frame with a burst issued
``a_outstanding_underflow``  buffer                  A burst end has a burst outstanding
``a_write_free_location``    buffer                  A beat never lands on a word not yet read
``a_write_reserved``         buffer                  A beat lands inside its frame's reservation
``a_shrink_issue_frame``     buffer                  Space is returned only by the issuing frame
``a_read_landed``            buffer                  The reader takes landed words only
``a_fd_stable``              buffer                  Frame descriptor held until taken
``a_beat_stable``            buffer                  Egress beat held until taken
``a_single_done``            buffer                  At most one frame completes per cycle
``a_ar_stable``              top                     AR held until accepted
``a_ar_len``                 top                     At most 16 beats per burst
``a_ar_boundary``            top                     No burst crosses a 1 KB boundary
``a_ar_aligned``             top                     Burst addresses are beat aligned
``a_id_free_on_load``        top                     An ID is reused only after its RLAST
``a_id_busy_on_ar``          top                     Every AR has an ID table entry
``a_issued_busy``            top                     A matched beat has a live table entry
``a_rlast_count``            top                     RLAST comes with the burst's last beat
``a_rate_rule``              top                     New-data rate rule
``a_one_event``              top                     One descriptor, read done and error per cycle
``a_no_parity_read``         top                     No read request for a parity frame
``a_port_range``             top                     Read requests name an existing port
============================ ======================= =============================================

12 Verification
===============

``make test-dram_rd`` builds ``dv/dram_rd/tb_dram_rd.sv`` with Verilator
(``--assert``) and runs it for seeds 1, 2 and 3. The testbench has its own
AXI read slave with a memory image of slots (descriptor and payload written
by the testbench), latency between set bounds, reordering and beat
interleaving between IDs, random ARREADY, error injection on chosen beats
and stray beat injection. Its reference, written from the interface
specification and the rules of this document, predicts each frame's bursts,
frame descriptor, payload beats, descriptor information and read done, and
the two counters. It checks the rate rule on each new-data burst, and that no
new-data burst is chosen once a retransmission is ready. An assertion
message, an error or the cycle watchdog ends a run as failed. The tests are listed
in the table below.

=============================== ===============================================================
Test                            Content
=============================== ===============================================================
``lengths``                     Payloads of 1, 63, 64, 65, 127, 128, 129, 8,191 and 8,192 bytes
                                and random, data and retransmissions, each port
``segments_1k_boundaries``      SEGMENT 1, 2, 4, 9, 16 and 128 units, slots in the last three
                                beats of a 1 KB page and at its start, both ports
``fetch_ahead_both_ports``      Three data frames per port read completely while the framers
                                are stopped
``retx_overtakes_fetched_data`` A retransmission passes a fetched 8 KB data frame and a second
                                one waiting for space, then at most one new-data burst goes
                                ahead of each retransmission while data trickles out
``reorder_backpressure``        Latency 8 to 90 cycles, beat interleaving between IDs, ARREADY
                                and framer backpressure, both ports, data and retransmissions
``read_errors``                 As above with errors on the descriptor, in the first burst, in
                                later bursts, on the last payload beat, beyond the payload, and
                                descriptor lengths of 0 and 8,193
``stray_during_traffic``        Stray beats on idle IDs during traffic
``reset_mid_traffic``           Reset with bursts outstanding, a request in the first cycle
                                after reset, pre-reset bursts returned as stray beats
``stray_after_reset``           Stray beats from the first cycle after reset
``throughput``                  Both ports, 8,192-byte payloads, 26-cycle (400 ns) latency, next
                                frame requested when the framer takes a descriptor
``retx_latency``                Request to first retransmit beat, port idle and other port
                                refilling
=============================== ===============================================================

The figures measured by ``make test-dram_rd`` (seeds 1 to 3, 26-cycle read
latency) are listed in the table below. The first figure is set against the
need of 2 x 10 Gb/s of payload, which is 39 bytes per cycle at 64 MHz.

======================================================== ===================== ===========
Figure                                                   Measured              Need
======================================================== ===================== ===========
Payload throughput, both ports, 8,192-byte payloads      60.6 to 60.7 B/cycle  39 B/cycle
Retransmit latency, port idle, slot at a page start      32 cycles
Retransmit latency, port idle, slot at a page end        60 cycles
Retransmit latency, other port refilling, page start     44 to 46 cycles,
                                                         mean 35 to 37
Retransmit latency, other port refilling, any slot       68 to 70 cycles
Retransmit latency, behind a fetched 8 KB data frame     32 cycles
Retransmission through the retransmit area, 8,192 bytes  18.1 B/cycle
======================================================== ===================== ===========

Retransmit latency is counted from the cycle the request is presented to the
first cycle a retransmit payload beat is valid. A page is the 1 KB that a
burst may not cross, and a slot at a page end has its descriptor in the
page's last beat.

The retransmit latency target applies to the whole block (64 cycles plus the
read latency from the end of a report to the first beat leaving). The
testbench checks the unit's share against that bound only.

13 Limitations
==============

* A retransmission passes through the 16-beat retransmit area one burst at a
  time, so its payload arrives at about 18 bytes per cycle at 400 ns latency,
  against the 32 bytes per cycle the port can send. An 8 KB retransmission
  takes about 460 cycles, and the framer sees gaps inside the frame. A
  32-beat area would keep two bursts in flight, which by estimate (not
  simulated) covers 400 ns at the port rate.
* When a slot starts in the last beat of a 1 KB page, the first burst holds
  the descriptor only and the payload waits for a second round trip. This
  adds one read latency to the first beat of the frame.
* Read data of a pre-reset burst that arrives after its ID has been reused
  is taken as the new burst's data (section 8).
* Static timing and synthesis have not been run on this unit yet.
