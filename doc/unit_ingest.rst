=======================================
jsn_ingest ingest segmenter
=======================================

1 Design
========

``jsn_ingest`` accepts the 512-bit ingest stream, cuts every transfer into
packets of its stream's segment size and writes each packet to its ring slot
in DRAM. A packet's payload beats wait in a staging buffer of
``Cfg.stage_beats`` beats until the
buffer manager has answered its slot allocation and a whole burst is present.
The payload is then written at the slot address plus 64 in INCR bursts, and
the descriptor beat follows as a one-beat burst at the slot address. The
packet is committed to the buffer manager once the write response of its
descriptor has returned, which with a single AXI ID means that every burst of
the packet has its response.

The unit is ``jsn_ingest`` with the staging buffer ``jsn_ingest_stage`` and
the AXI write master ``jsn_ingest_write`` below it. The write master holds
the burst scheduler, the burst queue, the W register and the response
tracker, and reads the packet records by index. The unit has the datapath
below. The numbers in brackets are
the cycles, counted from the cycle a beat is accepted, in which each step
acts on it.

.. code-block:: text

   s_t*  --> classify (0) --+--> push register (1) --> staging buffer --> w_o
                            |                                ^
                            |                                | descriptor beat
                            +--> checksum tree (1, 2) --> accumulator
                            |                                |
                            +--> record open (0) --> close delay (3) --> record
                                      |                              |
                                      v                              v
                              alloc_req_o (1)     alloc_rsp_i --> burst scheduler --> aw_o
                                                                     |
   b_i --> response tracker --> record --> commit_o             burst queue

Several packets are in flight at once. A packet holds one of 16 packet
records from its first beat until the buffer manager answers its commit, so
the records are also the commit queue.

2 Ports
=======

The ports are listed in the table below. Types are those of ``jsn_pkg``.

========================= ===== ================= =============================================
Port                      Dir   Type              Function
========================= ===== ================= =============================================
``clk``                   in    logic             Clock
``rst_n``                 in    logic             Asynchronous reset, active low
``time_i``                in    ``time_t``        Time base, only ``tod`` is used
``cfg_wr_valid_i``        in    logic             Configuration write strobe
``cfg_wr_i``              in    ``cfg_write_t``   Configuration write address and data
``s_tvalid_i``            in    logic             Ingest AXI4-Stream
``s_tready_o``            out   logic
``s_tdata_i``             in    512 bits
``s_tkeep_i``             in    64 bits
``s_tlast_i``             in    logic
``s_tdest_i``             in    7 bits            Stream
``s_sample_valid_i``      in    logic             The beat brings the values of its stream at the port
``s_sample_enabled_i``    in    logic             Enabled and not stopped, at the port
``s_sample_segment_i``    in    8 bits            Segment size in beats, at the port
``lookup_stream_i``       in    7 bits            Stream looked up for the port buffer
``lookup_enabled_o``      out   logic             Enabled and not stopped, from the flops
``lookup_segment_o``      out   8 bits            Segment size in beats, from the flops
``alloc_req_valid_o``     out   logic             Slot allocation request, one per packet
``alloc_req_ready_i``     in    logic
``alloc_req_o``           out   ``alloc_req_t``   Stream and the packet's segment size in beats
``alloc_rsp_valid_i``     in    logic             Allocation response, in request order
``alloc_rsp_i``           in    ``alloc_rsp_t``   Stream, absolute slot, slot address and packet number
``commit_valid_o``        out   logic             Commit request, in packet order
``commit_ready_i``        in    logic
``commit_o``              out   ``commit_req_t``  Stream, slot and write error
``commit_rsp_valid_i``    in    logic             Commit answer, one per commit, in commit order
``commit_rsp_i``          in    ``commit_rsp_t``  Stream, packet dropped, stream stopped
``stopped_o``             out   streams x 1 bit   Streams stopped by a repeated write error, for ``STATUS`` bit 1
``aw_valid_o``            out   logic             AXI write address
``aw_ready_i``            in    logic
``aw_o``                  out   ``axi_addr_t``    ID always 0, length at most 15
``w_valid_o``             out   logic             AXI write data
``w_ready_i``             in    logic
``w_o``                   out   ``axi_wdata_t``
``b_valid_i``             in    logic             AXI write response
``b_ready_o``             out   logic             High except in reset
``b_i``                   in    ``axi_bresp_t``   ID ignored
``count_o``               out   ``count_pulse_t`` Counter increments, one cycle after the event
``active_o``              out   logic             Activity, enable of the unit's clock gate
``stat_commit_valid_o``   out   logic             Statistics pulse of a packet kept by the buffer manager
``stat_commit_o``         out   ``stat_stream_t`` Stream and payload bytes of that packet
``stat_protocol_valid_o`` out   logic             Statistics pulse of a protocol error
``stat_protocol_o``       out   ``stat_stream_t`` Stream of the transfer, amount 1
========================= ===== ================= =============================================

The parameters are ``Cfg`` (``jsn_cfg_t``, sizes from ``num_streams`` and
``stage_beats``) and the type parameters ``alloc_req_t``, ``alloc_rsp_t``,
``commit_req_t``, ``commit_rsp_t`` and ``stat_stream_t``.

3 Configuration
===============

The unit decodes configuration writes to the stream block and keeps the two
fields below in flops for each of ``Cfg.num_streams`` streams. Writes to other
offsets and to streams beyond ``Cfg.num_streams`` are ignored.

========== ======== ======= ================================================
Register   Field    Reset   Use
========== ======== ======= ================================================
CTRL       bit 0    0       Enable, looked up at the first beat of a transfer
SEGMENT    bits 7:0 128     Segment size in beats, looked up at a packet's first beat
========== ======== ======= ================================================

Both lookups read the flops before the write of the same cycle, so a write
that meets a first beat at the unit's own port applies from the next
transfer or packet. A beat that brings a sample (``s_sample_valid_i``) is
classified with the sampled enable and segment size instead.

A commit answer with ``stopped`` set stops its stream, and a CTRL write with
bit 0 clear ends the stop. A stream that is stopped is treated as disabled
at the first beat of a transfer. The stop bit is read in the same way as the
enable, and a stop and a CTRL write of the same cycle leave the stream
stopped. The register
unit refuses SEGMENT values outside 1 to 128, and an assertion checks that
none arrives.

3.1 Port buffer
---------------

``jsn_ingest_skid`` is the two-entry skid buffer of the ingest port, placed
in ``jsn_top`` on the free clock between the port guard and the unit. It
holds the beat and the time of day of its handshake, as ``jsn_skid`` with
``LoadIdle`` does, and a sample of the beat's stream beside it. In the cycle
after a beat is stored, the buffer drives its ``tdest`` on
``lookup_stream_i`` and stores the answer with a valid bit. The flops then
hold every configuration write up to the cycle of the handshake, which is the
``pready`` cycle of the write at the APB port, and every stop whose commit
answer arrived up to that cycle, and nothing later. A beat that the unit
takes in that same cycle has no sample yet, and the unit reads its flops,
which hold the same values. The rules at the port are therefore those of
section 3.1 of the interface specification.

The buffer looks up every beat, not only first beats, because only the unit
knows which beat opens a packet. The sample costs 2 x 10 flops and one
128-way lookup of 9 bits from a registered stream number. Its assertions
check that a sample never lands on the entry being loaded, that a waiting
beat has a sample from its second cycle at the output, and that the sample
holds until the beat leaves.

4 Accept stage
==============

4.1 Beat classification
-----------------------

Every accepted beat is classified in the cycle it is accepted, from the ports
and from the transfer state (in transfer, stream, discard, packet open, beats
in the packet, segment and record of the open packet). The outcomes are given
in the table below, in order of precedence.

=============================================== =========================================================
Beat                                            Outcome
=============================================== =========================================================
First beat, stream disabled, stopped or beyond  Transfer discarded up to ``tlast``, ``CntIngestDisabled``
the table
Later beat of a discarded transfer              Discarded
Protocol error                                  Beat discarded, open packet closed at the previous beat,
                                                rest of the transfer discarded, ``CntIngestProtocol``
Any other beat                                  Written to staging, opens a packet when none is open,
                                                closes it at ``tlast`` or at the segment size
=============================================== =========================================================

A protocol error is a ``tkeep`` that does not start at byte 0 or has a gap, a
``tkeep`` other than all ones without ``tlast``, or a ``tdest`` that differs
from the first beat. Protocol errors are not checked inside a discarded
transfer, so a disabled transfer is counted once, as disabled only. A
transfer with several errors is counted once.

The classification is combinational from the ingest ports to the push
register in front of the staging buffer, the checksum input register and the
record writes. The ports come from the ingest skid buffer in ``jsn_top``
(interface specification, section 2.3), so no port input delay counts
against these paths. The push register holds the beat, the index of its
last byte and the push flag for one cycle, which keeps the classification
off the RAM's bit mask, address and enable. The data and the index load with
every accepted beat, so only the flag waits on the checks.

``make synth-unit UNIT=jsn_ingest`` synthesizes the unit alone at full size,
buffers it with ``repair_design`` in its floorplan and times it at the slow
corner with the 4.0 ns port delays of ``syn/constraints.sdc``. The results
are in the table below.

================================ =========================================
Item                             ``make synth-unit UNIT=jsn_ingest``
================================ =========================================
Cells                            82,120, of which 9,631 flops and 16 macros
Area                             2,011,098 um2
Worst setup slack, unbuffered    -6.67 ns
Worst setup slack, buffered      +2.04 ns, no failing endpoint
================================ =========================================

The worst buffered path runs from the write master's schedule pointer
through the record multiplexers and the burst scheduler's ready term to
``active_o``, and the next ones end at the AW register. No path from
``s_tkeep_i`` or ``w_ready_i`` is among the ten worst endpoints that the
target lists.

A beat that opens a packet takes the next free record, stores the stream and
``time_i.tod`` of that cycle as the sample time (in ``jsn_top`` the time of
day of the beat's handshake at the port, carried by the ingest buffer), and raises the allocation
request from the next cycle.

4.2 Payload checksum
--------------------

The beat's 32 big-endian words, with dropped bytes forced to zero, enter
``jsn_csum_tree`` (``NUM_WORDS`` 32, ``PIPELINE`` 1). Its input register loads
only for written beats, so the tree holds still while no beat passes. The sum
appears two cycles later and is added into a 16-bit accumulator with
end-around carry. A first-beat tag travels beside the tree and restarts the
accumulator for each packet.

4.3 Packet close
----------------

A packet closes on the beat that ends it (``tlast`` or the segment size) or
on the error beat that follows it. The close carries the record and the
length, which is 64 bytes per full beat plus the kept bytes of the last one.
It passes a three-cycle delay line, by which time the accumulator holds the
packet's total, and then writes length and checksum into the record and marks
it closed. The next packet's first sum reaches the accumulator one cycle after
that read, so back-to-back packets need no stall.

5 Buffers and tables
====================

The storage of the unit is listed in the table below. Sizes are for
``JsnCfgFull``.

================= =================== ================ ==========================================
Storage           Size                Kind             Content
================= =================== ================ ==========================================
Stream copy       128 x 9 bits        Flops            Enable and segment size
Staging RAM       16 x 1,024 bits     ``jsn_ram_sp``   Payload beats, two per word
Staging registers 5 x 512 bits        Flops            Even beat waiting for its pair, head queue
Last byte index   32 x 6 bits         Flops            Kept bytes of each staged beat, minus one
Packet records    16 x 195 bits       Flops            See section 6
Burst queue       4 x 13 bits         ``jsn_fifo``     Bursts loaded on AW, waiting for W
Close delay line  3 x 19 bits         Flops            Record and length of a closing packet
================= =================== ================ ==========================================

5.1 Staging buffer
------------------

``jsn_ingest_stage`` is a FIFO of beats on a single-port RAM whose word holds
two beats, so one port serves one write and one read for every two beats.
An even beat waits in a register and is written with its odd partner in the
odd beat's accept cycle. An even beat that waits without a partner is
written alone, with the bit mask of its half, in a cycle with no accept and
no read, so the end of a packet never waits for the next one. The read side
fetches a word whenever the RAM holds unread beats and a four-beat head queue
has room for two more, and a read gives way to a write. The head of the queue
is the W payload data and is popped when the bus takes the beat.

A beat's ``tkeep`` is contiguous from byte 0 once it has passed the
classification, so only the index of its last byte is kept (6 bits, in flops
indexed by beat). ``wstrb`` is rebuilt from it.

A written beat is pushed into the staging buffer one cycle after it is
accepted and reaches the head queue four cycles after it is accepted when it
is odd or flushed. The staging buffer's fill level counts a beat from its
accept cycle, so the push register needs no room of its own. The burst scheduler still loads an AW only when every
beat of the burst is staged, and the W stage loads a payload beat only when
it is at the head, so W can wait up to three cycles for the staging buffer
but never for the source.

The staging buffer of the previous release was a ``jsn_ram_1r1w`` of 32 x 576
bits, which maps to 18 two-port macros of 256 x 32 with 32 of their 256 words
used. The table below compares the two at full size, with the macro areas of
the Liberty files of the IHP SG13G2 SRAM library (``area`` of the typical
corner, equal to the LEF ``SIZE``).

========================== ================================== ==================================
Item                       32 x 576 two-port buffer           Single-port buffer
========================== ================================== ==================================
Macro                      RM_IHPSG13_2P_256x32_c2_bm_bist    RM_IHPSG13_1P_64x64_c2_bm_bist
Area of one macro          96,266.6 um2                       50,489.1 um2
Macros                     18                                 16
Macro area                 1,732,799 um2                      807,826 um2
Words used of each macro   32 of 256                          16 of 64 (32 beats)
Standard cells of the unit 444,665 um2                        691,536 um2
Unit total                 2,177,464 um2                      1,499,362 um2
========================== ================================== ==================================

The standard-cell areas were measured by ``make area-ingest`` (Yosys with the
typical-corner library, macros as black boxes), the first on the previous
``jsn_ingest.sv``. The new buffer adds about 2,800 flops for the even beat,
the head queue and the last byte indices, which is far less than the macro
area it saves.

The bandwidth of a beat written and a beat read every cycle needs 16 macros
of 64 bits in any single-port arrangement, so the macro count cannot fall
further. The depth can grow for free: with ``stage_beats`` of 128 the same 16
macros are full, and the buffer holds 8 KB.

6 Packet records
================

Seven pointers of five bits (record index and wrap) walk the 16 records in
the same order: open, allocation request, allocation response, burst
schedule, write response, commit and commit answer. A record is free when
the commit answer has passed it. The fields of a record are given in the
table below.

============= ====== ======================== ==========================================
Field         Bits   Written at               Read by
============= ====== ======================== ==========================================
stream        7      Open                     Allocation request, descriptor, commit, answer
segment       8      Open                     Allocation request
sample time   64     Open                     Descriptor
beats         8      Every written beat       Burst scheduler
slot          32     Allocation response      Commit
packet number 32     Allocation response      Descriptor
address       40     Allocation response      Burst scheduler
length        14     Close                    Descriptor, answer
checksum      16     Close                    Descriptor
closed        1      Open (clear), close      Burst scheduler
bursts        4      Descriptor burst loaded  Response tracker
write error   1      Last write response      Commit
============= ====== ======================== ==========================================

At most 16 allocation requests are outstanding. The buffer manager must
answer each in request order and at least one cycle after it was taken. The
response is written into the record at the response pointer, and an
assertion checks that its stream matches.

7 Write bursts
==============

The burst scheduler works on the record at the schedule pointer once that
record has its slot address. It keeps the number of payload beats already
issued and computes the next payload address as slot address plus 64 plus 64
per issued beat. The room to the next 1 KB boundary is 16 minus address bits
9:6, between 1 and 16 beats.

* When the beats written but not issued reach the room, a burst of the room's
  length is loaded.
* When the packet is closed and fewer beats remain, a burst of the remainder
  is loaded.
* When the packet is closed and every beat is issued, the descriptor burst
  (one beat at the slot address) is loaded and the scheduler moves on.

Every burst therefore has all its beats in the staging buffer before its AW
is loaded, and W never waits for the ingest source. AW is a register loaded
when it is empty or taken. Each load also queues the burst for the W stage,
so W is presented from the cycle the AW is presented and never waits for
``aw_ready_i``, as the AXI dependency rules require of a master. ``wstrb`` is
the beat's ``tkeep``, and all ones for the descriptor.

The descriptor beat is built from the record, little-endian: sample time in
bytes 0 to 7, length in 8 and 9, checksum in 10 and 11, slot in 12 to 15,
stream in 16, flags in 17 zero, and every other byte zero.

8 Write responses and commit
============================

Write responses come back in order because every burst uses ID 0. The
response tracker counts the responses of the record at the response pointer.
The last response of a packet is that of its descriptor, which is recognised
when the descriptor burst has been loaded and the count reaches the record's
burst count. Any response other than OKAY on any burst of the packet marks it
with a write error. After the last response the tracker moves on, and the
record becomes ready to commit.

Commits are presented in record order with stream, slot and write error. The
buffer manager answers each one in the same order. It drops a packet with a
write error and every packet of the same stream allocated after it, and
reports one drop event for them. An answer marked dropped pulses
``CntWriteError`` and any other pulses ``CntPacketsIngested``, once per
packet, so ``WRITE_ERROR`` counts every packet a write error drops.

A count of bursts whose AW was taken and whose response has not come back
detects stray responses. A response that arrives while the count is zero is
accepted, discarded and counted (``CntStrayWriteResp``).

9 Flow control and throughput
=============================

``s_tready_o`` is low in reset, when the staging buffer holds
``Cfg.stage_beats`` beats (32), and
when all 16 records are in use while the next beat could open a packet (no
packet open and no discarded transfer in progress). It depends on flops and
``rst_n`` only. A slow allocation, a slow commit, AXI backpressure and slow
write responses all reach the source only through these two conditions.

The W channel carries one descriptor beat per packet besides the payload, so
the sustained ingest rate is ``S / (S + 64)`` beats per cycle for segment size
``S``, as the specification's limits state. With 8,192-byte segments each
record is held from the first beat until about 30 cycles after the packet's
last W beat, at a 26-cycle write response latency (400 ns at 64 MHz), so two
to three records are in use. By the same reckoning about eight records are in
use with 512-byte segments at full rate. That case is not measured.

The results below were measured by ``make test-ingest`` (seeds 1 to 3 with
32 staged beats and seed 4 with 128, the same figures on each).

.. list-table:: Ingest throughput
   :header-rows: 1
   :widths: 50 25 25

   * - Case
     - Target
     - Measured
   * - 8,192-byte segments, no backpressure, 26-cycle responses, beats
       accepted in 10,000 cycles after 6,000 cycles
     - 128/129 - 0.002 (0.99025) beats per cycle
     - 0.99840 beats per cycle (also with 128 staged beats, seed 4)
   * - 8,192-byte segments, source valid 61% of cycles (about 20 Gb/s),
       26-cycle responses
     - No cycle with ``s_tready_o`` low
     - None

The margin of 0.002 is 20 beats in the window. The window holds 77 or 78
descriptor beats depending on its position, which moves the figure by 0.0001.

10 Reset and errors
===================

Reset clears every pointer, the transfer state, the stream copy, the
accumulator, the AW and W valid flags and the counter pulses. Packets in flight
are lost and the staging contents are left as they are. ``s_tready_o`` and
``b_ready_o`` follow ``rst_n``, so both are low during reset and high in the
first cycle after it. A beat accepted in that cycle meets the reset value of
CTRL and is discarded as a disabled transfer.

Responses to writes issued before the reset arrive with no burst outstanding
and are counted as stray. A response from before the reset that arrives after
a new burst has been taken cannot be told apart from that burst's response,
because both use ID 0, and is taken as its response.

11 Counters and statistics
==========================

The unit pulses the counter bits in the table below, each at most once per
cycle and one cycle after the event.

====================== ======================================================
Counter                Pulse
====================== ======================================================
``CntIngestDisabled``  First beat of a transfer to a disabled stream
``CntIngestProtocol``  First protocol error of a transfer
``CntWriteError``      Commit answered as dropped
``CntStrayWriteResp``  Write response with no burst outstanding
``CntPacketsIngested`` Commit answered as kept
====================== ======================================================

Two statistics outputs to ``jsn_stats`` are registered beside the counter
pulses and are high in exactly the same cycles. ``stat_commit_valid_o``
pulses with ``CntPacketsIngested`` and carries the record's stream and
payload length in bytes (the descriptor's length, 1 to 8,192).
``stat_protocol_valid_o`` pulses with ``CntIngestProtocol`` and carries the
stream of the transfer, taken from its first beat, with an amount of 1. A
dropped packet gives no statistics pulse.

12 Power
========

Wide registers and RAMs are enabled only when their data changes. The
checksum tree input loads only for written beats, the accumulator only when
a sum arrives, the record fields only at their events and the AW register
only on a load. The staging RAM is enabled only for a pair write, a lone even
beat or a read, a half that holds no new beat is masked, and the head queue
loads only arriving beats.

13 Clock gating
===============

The unit runs on gate 0 of the block. ``active_o`` is high in every cycle in
which a flop or the staging RAM of the unit can change. It is the OR of the
terms below and is combinational from the unit's flops and inputs.

* Reset, and the first cycle after it, in which the burst queue raises its
  ready. A reset held from power-up has no falling edge, so it is applied by
  the clock.
* A configuration write, an ingest beat offered, an allocation response, a
  commit answer and a write response, whatever their content.
* An allocation request or commit waiting to be taken, a burst the scheduler
  can load, AW or W valid, an entry in the burst queue, and outstanding
  bursts.
* Staging work: a push or pop, an even beat still to flush, a RAM read the
  head queue has room for, or read data landing.
* A packet close in its delay line, a beat in the checksum tree, and a
  counter or statistics pulse that must fall.

A packet left open by a source that has paused, with its beats already in
DRAM or waiting in staging for more beats, keeps no gate open. The record
contents hold while the gate is closed, and ``time_i.tod`` is read only in
the cycle of a first beat, so no flop copies a free-running input.

14 Assertions
=============

The concurrent assertions at the end of each module are listed in the table
below. They are compiled out under ``SYNTHESIS``.

========================== ==================================================================
Assertion                  Check
========================== ==================================================================
``a_aw_stable``            Write master: AW valid and payload held until taken
``a_w_stable``             Write master: W valid and payload held until taken
``a_alloc_stable``         Allocation request held until taken
``a_commit_stable``        Commit request held until taken
``a_stage_overflow``       No beat written into a full staging buffer
``a_stage_underflow``      No staging read while it is empty
``a_record_overflow``      No packet opened while all records are in use
``a_burst_queue_overflow`` Write master: no burst loaded while the burst queue is full
``a_response_expected``    No allocation response without a request outstanding
``a_response_stream``      Allocation response is for the stream of the record it fills
``a_answer_expected``      Commit answer only with a commit outstanding, for its stream
``a_response_aligned``     Slot address is 64-byte aligned
``a_outstanding_bound``    Write master: outstanding bursts within 16 packets of at most 10
                           bursts
``a_aw_len``               Write master: AWLEN at most 15
``a_aw_boundary``          Write master: no burst crosses a 1 KB boundary
``a_aw_id``                Write master: AWID is 0
``a_bursts_per_packet``    Write master: burst count of a packet does not wrap
``a_segment_range``        SEGMENT writes are between 1 and 128
``a_active_inputs``        ``active_o`` is high with any input valid
``a_active_stage``         ``active_o`` is high while the staging buffer has work
(initial)                  ``Cfg.stage_beats`` is a power of two and at least 16
``a_no_overflow``          Staging: no beat pushed with ``stage_beats`` beats held
``a_queue_bound``          Staging: head queue holds at most four beats
``a_pop_valid``            Staging: no pop of an empty head queue
``a_written_order``        Staging: at most two beats wait for the RAM, the RAM holds at
                           most ``stage_beats`` unread beats
``a_ram_busy``             Staging: the RAM is enabled only while the buffer reports work
========================== ==================================================================

The assertions are clocked by the gated clock, so they sample only cycles in
which the gate is open. The testbench checks the activity rules on the free
clock (section 15.1).

15 Verification
===============

15.1 Testbench
--------------

``dv/ingest/tb_ingest.sv`` runs the unit in ``JsnCfgSmall`` with an AXI4-Stream
source (random ``tvalid`` gaps, protocol faults on chosen beats), a buffer
manager stand-in (allocation answers in request order after a random delay,
with packet numbers that run ahead of the slots, a hold switch, small rings
that wait for commits, random ``ready`` on requests and commits, commit
answers one to six cycles after the commit that drop chosen packets and stop
their streams), an AXI write slave (random AWREADY and WREADY, write
responses after a random latency in order, error responses on chosen or
random bursts, stray responses after reset) and a sparse memory. The
reference model (``dv/ingest/tb_ingest_pkg.sv`` and the model functions of
the testbench) applies the rules of the interface specification to the beats
the unit accepts. It predicts every allocation request, every payload byte and strobe, every
descriptor, the order of bursts, every commit, every counter pulse and every
statistics pulse with its stream and amount. It
also checks that ``s_tready_o`` is low only with ``stage_beats`` beats staged
or 16 packets open, and that every burst's beats had been accepted before its
AW.

In port mode the source drives a ``jsn_ingest_skid`` in front of the unit
and its twin, as in ``jsn_top``, and the reference model takes each beat at
its handshake there, after the configuration write and the stop of the same
cycle. Otherwise the source drives the unit's own port and the model takes
each beat before them.

The unit is clocked through a ``jsn_clock_gate`` enabled by its own
``active_o``, as at the top level (``TB_UNGATED`` connects the free clock
instead, and is not part of the test target). On every cycle of the free
clock the testbench checks that ``active_o`` is high when any input valid is
high and when the staging RAM is enabled. A second instance of the unit on
the free clock takes the same inputs, and every output of the gated unit,
``active_o`` included, must equal its output in every cycle (payloads while
valid). The assertions of that instance, the activity assertions included,
are evaluated in every cycle. At the end of each phase, four cycles after the last commit, the
testbench checks that ``active_o`` is low and the staging RAM is not
enabled.

``make test-ingest`` builds with Verilator (``--binary --timing -Wall
--assert``) twice, with ``stage_beats`` of 32 and of 128 (``TB_STAGE_BEATS``),
and runs seeds 1, 2 and 3 on the first build and seed 4 on the second. Each run passes only with no check
failed, no assertion fired and every cover count reached, and prints
``PASS tb_ingest`` or ``FAIL tb_ingest``.

15.2 Phases
-----------

Each phase starts from a reset and ends when every packet is committed, with
a cycle watchdog. The phases are listed in the table below.

============== ===================================================================================
Phase          Content
============== ===================================================================================
stray          Two stray responses right after reset
segments       Segments of 64, 576 and 8,192 bytes on rings whose bursts split at 1 KB, transfers
               of 1 byte, one segment, one segment plus one beat and plus one byte, odd lengths
segments_bp    The same with backpressure on every channel and random latencies
disabled       Disabled and out-of-range streams, errors inside a disabled transfer, enable
               written in the cycle of a first beat, disable and a new segment size in mid-transfer
port           In port mode: a disable and a SEGMENT write while two beats of a 64-byte-segment
               stream wait behind 16 open packets, a disable while the first beat of a second
               transfer waits there, enable and SEGMENT writes in the cycle of a first beat, then
               300 transfers with disable, SEGMENT and enable writes, drops and stops at random
               points under backpressure
protocol       Every protocol error kind on first beats, middle beats, last beats and the first
               beat after a segment boundary, several errors in one transfer
write_error    Error responses on a payload burst, on a descriptor, on both and on two bursts of
               one packet, then 8% random errors under backpressure, then 15% of the other
               packets answered as dropped and 15% of the drops stopping their stream, and a
               CTRL write with bit 0 clear and one with bit 0 set that resume every stream
alloc_hold     Allocation held until staging fills and TREADY drops, two-slot ring with slow commits
random         400 transfers on six streams with random segment sizes, lengths, faults, errors,
               backpressure, and segment changes of a disabled stream
reset          Reset with writes outstanding and a beat waiting, three stray responses, the beat
               accepted in the first cycle after reset, then reset with the staging buffer full
rate_20g       8,192-byte segments at 61% source rate with 26-cycle responses
throughput     8,192-byte segments with no backpressure, measured over 10,000 cycles
============== ===================================================================================

15.3 Results
------------

All four runs pass with the gated clock. The gate is open in more than 98%
of the cycles of each run, because every phase keeps the unit busy. The
cover counts of seed 1 are in the table below.

================================================ ===========
Cover count                                      Seed 1
================================================ ===========
Cycles with 16 packets open                      11,812
W beats taken before their AW                    508
Payload bursts cut short at a 1 KB boundary      685
Payload bursts with an error response            76
Descriptor bursts with an error response         69
Packets closed by a protocol error               14
Beats accepted in the first cycle after reset    2
Enable writes in the cycle of a first beat       2
Commits answered as dropped                      185
Streams stopped by a commit answer               14
Port, beats the unit took with a sample          141
Port, enable writes with a first beat            4
Port, SEGMENT writes with a packet's first beat  1
================================================ ===========

The testbench does not run the full-size configuration, which is only linted,
and sends no write response with an ID other than 0. Stray responses are
sent only before the first burst after a reset, because a later one is taken
as a real response (section 10).
