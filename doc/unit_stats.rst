=============================================
Statistics counter RAM (``jsn_stats``)
=============================================

1 Design
========

The statistics unit keeps the 64-bit counters of section 8.6 of the
interface specification for every stream, path and egress port. The stream
and path counters are held in counter RAMs and updated by
read-modify-write, one operation per RAM and cycle. The six port counters
are flops.

The ingest, departure and path counters are kept in three banks whose RAM
words each hold a pair of counters, low half and high half, chosen so that
one event changes one word of a bank at most. Their sources write into
small queues in front of the bank, and each bank takes one queue head per
cycle in round-robin order. Each of the five event sources (drops,
unrecoverable events, early reclaims, protocol errors and rate decreases)
has a counter RAM of its own instead, so every source can add a count in
every cycle without a queue (section 5.2). A register read is an operation
of the RAM pipeline with priority over the queues and the event sources, so
it sees every update issued before it, including one still on its way into
the RAM. A count that meets a read of its own event RAM is added to a
fourth bank, the spill bank, and an event counter reads as the sum of its
event RAM and its spill bank half. No input has a ready, and no count is
lost.

The unit is split into the modules in the table below.

====================== ===============================================================
Module                 Content
====================== ===============================================================
``jsn_stats``          Source mapping, read decode and response, activity
``jsn_stats_bank``     Source queues, round robin, read-modify-write pipeline, word
                       valid flags and the ``jsn_ram_1r1w`` of one bank
``jsn_stats_count``    Read-modify-write pipeline, word valid flags and the
                       ``jsn_ram_1r1w`` of one event source, spill output
``jsn_stats_egress``   Frame tracking, byte sum and the three counters of one port
====================== ===============================================================

2 Ports
=======

The ports are listed in the table below. Types are those of ``jsn_pkg``, and
directions are seen from the unit. The unit takes ``Cfg`` and the type
parameters ``stat_stream_t``, ``stat_read_t``, ``depart_t`` and ``event_t``.

======================= === ========================= ======================================================
Port                    Dir Type                      Function
======================= === ========================= ======================================================
``clk``, ``rst_n``      in  logic                     Gated clock and asynchronous reset
``commit_valid_i``      in  logic                     Packet committed
``commit_i``            in  ``stat_stream_t``         Stream and payload bytes
``protocol_valid_i``    in  logic                     Ingest protocol errors
``protocol_i``          in  ``stat_stream_t``         Stream and number of transfers, up to 2^17 - 1
``reclaim_valid_i``     in  logic                     Early reclaims
``reclaim_i``           in  ``stat_stream_t``         Stream and number of packets, up to 2^17 - 1
``drop_valid_i``        in  logic                     Event from the buffer manager
``drop_i``              in  ``event_t``               Kinds ``EvDropOldest``, ``EvDropWrite`` and ``EvDropWriteStop`` add ``count``
``unrec_valid_i``       in  logic                     Unrecoverable event accepted by the event queue
``unrec_i``             in  ``event_t``               Stream only
``decrease_valid_i``    in  logic                     Rate decrease by the rate law
``decrease_path_i``     in  ``[5]``                   Path of the decrease
``depart_valid_i``      in  ``[ports]``               First beat of a frame accepted, with its beat
``depart_i``            in  ``depart_t [ports]``      Kind, stream and path of the frame
``egress_beat_i``       in  ``[ports]``               Beat accepted by the MAC
``egress_keep_i``       in  ``[ports][32]``           ``tkeep`` of the beat, contiguous from byte 0
``egress_last_i``       in  ``[ports]``               Last beat of the frame
``egress_user_i``       in  ``[ports]``               Abort, on the last beat
``read_valid_i``        in  logic                     Counter read, a one-cycle pulse
``read_i``              in  ``stat_read_t``           Region, index and counter, always a mapped counter
``read_rsp_valid_o``    out logic                     Response, exactly 3 cycles after ``read_valid_i``
``read_data_o``         out ``[64]``                  Counter value, valid with ``read_rsp_valid_o``
``active_o``            out logic                     Clock gate enable (section 7)
======================= === ========================= ======================================================

A read may follow the previous read 3 or more cycles later, that is, in the
cycle of its response at the earliest (``a_read_spacing``). For a read in
cycle t, ``read_data_o`` holds the value from cycle t + 2 until the update
stage of the next read.

3 Counter banks
===============

3.1 Layout
----------

The banks and their words are listed in the table below, for ``S`` streams
and ``P`` paths. The low half of a word is bits 63:0. Stream ``s`` uses
word ``s`` of the ingest bank and words ``2s`` and ``2s + 1`` of the
departure and spill banks. The rate decreases of paths ``2q`` and ``2q + 1``
share spill word ``2S + q``. Each event RAM holds one 64-bit counter per
stream (per path for ``RATE_DECREASES``), and the spill bank holds the
counts of the same counters that met a read (section 5.2).

============= ================ ===================== ===================== ===================================
Bank          Words            Low half              High half             Updated by
============= ================ ===================== ===================== ===================================
Ingest        ``s``            ``PACKETS_INGESTED``  ``BYTES_INGESTED``    Commit
Departure     ``2s``           ``PACKETS_SENT``      ``RETRANSMITTED``     Frame end of kind data or retransmit
Departure     ``2s + 1``       ``PARITY_FRAMES``     ``PROBES``            Frame end of kind parity or probe
Path          ``p``            Path ``FRAMES``       Path ``BYTES``        Frame end
Spill         ``2s``           ``DROPS``             ``UNRECOVERABLE``     Drop, unrecoverable, on a read
Spill         ``2s + 1``       ``EARLY_RECLAIMS``    ``PROTOCOL_ERRORS``   Reclaim, protocol error, on a read
Spill         ``2S + p / 2``   ``RATE_DECREASES``    ``RATE_DECREASES``    Decrease of an even or an odd path,
              (p even, odd)                                                on a read
============= ================ ===================== ===================== ===================================

A frame end updates one word in each of the departure and path banks and
the counters of its port. A frame that began with no departure, which is the
abort beat that each port sends after an engine reset, updates the counters
of its port only. Every other event updates one word of one bank or one
event RAM.
The counters of one word differ in bit 0 of their index ``c``, which selects
the half on a read.

3.2 Size
--------

Every bank is a ``jsn_ram_1r1w`` of 128-bit words, and every event RAM a
``jsn_ram_1r1w`` of 64-bit words. The sizes of the full configuration (128
streams, 32 paths) are given in the table below, with the macro tiling that
the wrapper chooses for ``JSN_SRAM_MACROS`` builds. The path bank is at the
4,096-bit threshold and stays a flop array, and so does the
``RATE_DECREASES`` RAM. In the reduced configuration (8 streams, 4 paths)
every RAM is a flop array.

=============== ====== ======== ========================================= =============
RAM             Words  Bits     Implementation                            Valid flags
=============== ====== ======== ========================================= =============
Ingest          128    16,384   4 macros 256x32, half of each in use      128
Departure       256    32,768   4 macros 256x32                           256
Path            32     4,096    Flop array                                32
Spill           272    34,816   4 macros 512x32                           272
Stream event    128    8,192    2 macros 256x32 each, half in use, x4     128 each
Rate decreases  32     2,048    Flop array                                32
=============== ====== ======== ========================================= =============

The 20 macros take 2.14 mm2 by the areas in the wrapper's table. A write
enables only the macro columns of the halves it changes. No per-stream or
per-path array of the unit is held in flops above 4,096 bits. The largest
flop arrays are the path bank and the valid flags.

4 Pipeline
==========

4.1 Read-modify-write
---------------------

A bank or event RAM operation takes the two stages in the table below. An
event RAM word holds one counter, so it has no halves and no mask.

====== ============================================================================
Stage  Work
====== ============================================================================
Issue  Read first, else the round-robin winner among the queue heads. The word's
       valid flag is looked up and the RAM is read only when the word is valid
       and not being written in this cycle.
Update The old word is the forwarded word, the RAM data or zero. The amounts are
       added to both halves, and a write stores the new word with the mask of
       the halves that change. A read hands the selected half to the response.
====== ============================================================================

The 1R1W wrapper forbids a read and a write of one address in one cycle.
When the operation in the update stage writes the word that the issue stage
selects, the issue stage does not read the RAM and the update stage takes
the word written one cycle earlier from a 128-bit register. A word written
two or more cycles earlier is read from the RAM.

4.2 Valid flags
---------------

RAM contents are not reset. Each word has a valid flag, cleared by reset and
set by its first write. A word whose flag is clear reads as zero without a
RAM access. The first write of a word stores both halves whatever its mask,
so the half that did not change is written as zero.

4.3 Read timing
---------------

A read presented in cycle t is issued in cycle t, passes the update stage in
t + 1, where the value of the selected bank half or port counter is
registered, and is answered in t + 3. A read includes every operation issued
before cycle t. The port counters are read in t + 1 and include every frame
that ended up to cycle t.

5 Rates and queues
==================

5.1 Queued banks
----------------

The ingest, departure and path banks are designed for the input rates in
the table below. Reads count in the bank they address.

============================================== ============================================
Source                                         Rate
============================================== ============================================
Commit                                         At most one in 2 cycles
Departure, each port                           At most one in 3 cycles. Two ports may end
                                               frames in one cycle.
Read                                           At most one in 3 cycles
============================================== ============================================

A port's next frame starts after the last beat of the previous one, so a
port ends at most ``ceil(W / 3) + 1`` frames in any W cycles. The departure
and path banks then see at most W + 4 operations in any W cycles, reads
included, and never hold more than 4 operations in their queues. The ingest
bank sees at most ``5W / 6 + 2`` operations. Each source queue is 4 entries
deep. A queue that is full and not popped in the cycle of a push fails
``a_queue_overflow``.

An operation waits at most 12 cycles from the cycle its event reaches the
inputs to its issue (``a_queue_wait``). A read therefore includes every
count of a commit or frame end that reached the inputs 13 or more cycles
before ``read_valid_i``, within the 32 cycles of the specification. The
testbench checks every read against both bounds.

5.2 Event counters
------------------

Each event source registers its stream or path and amount in the cycle of
its valid, and issues a read-modify-write of its own event RAM in the next
cycle. An amount of zero is not issued. The amounts are given in the table
below. Every source can add in every cycle, and any number of sources may
name one stream in one cycle, because no two of them share a RAM.

=================== ========================= =============================
Source              Event RAM words           Added per event
=================== ========================= =============================
Drop                Per stream                ``count``, up to 4,095
Unrecoverable       Per stream                1
Early reclaim       Per stream                ``amount``, up to 2^17 - 1
Protocol error      Per stream                ``amount``, up to 2^17 - 1
Rate decrease       Per path                  1
=================== ========================= =============================

The hazards of an event RAM are resolved as in the table below, so no count
is lost or counted twice.

=============================================== ==============================================
Hazard                                          Resolution
=============================================== ==============================================
Update of the word written in the previous      The update stage takes the written value from
cycle                                           a 64-bit register instead of the RAM (4.1)
Read of the word written in the same cycle      The same forwarding, so the read includes the
                                                update in flight
Register read of the RAM while its source       The read takes the RAM. The count leaves on
issues a count                                  the spill port and is registered, and the
                                                spill bank adds it in the next cycle.
Register read of an event counter               The event RAM word and the spill bank half are
                                                read in the same cycle and added in the
                                                update stage
=============================================== ==============================================

A read addresses one event RAM, so at most one count spills per cycle
(``a_one_spill``). Reads are at least three cycles apart, so the spill bank
issues a spilled count in the cycle after the read, never meets a second
read while it holds one and never holds it back (``a_spill_taken``). The
spill bank uses the same forwarding as every bank. Each count is therefore
in exactly one place: its event RAM, the spill bank, or the event register
or spill register on its way to one of them. Both are 64-bit sums, so the
counter wraps through 2^64 as one value.

A read presented in cycle t includes every event count presented in cycle
t - 2 or before. A count presented in t - 1 is issued in t and is included
in a later read.

The spill bank doubles the counter storage of the event sources (34,816
bits, 4 macros). The alternative, a per-stream table of amounts waiting
for one shared event bank, needs five updates and two reads per cycle and
so can only be held in flops (8,608 at full size, with 128-way read
multiplexers). Per-source RAMs without the spill bank would need a second
read port, because a source can issue a count in every cycle.

6 Requests that meet
====================

The outcome of events that meet is given in the table below.

================================================ ===================================================
Requests                                         Outcome
================================================ ===================================================
Two ports end frames of one path in one cycle    Two path operations, queued per port, both counted
Two ports end frames of one stream row           Two departure operations, both counted
Every event source on one stream in one cycle    Each adds to its own event RAM
A read of an event RAM and a count of its        The count goes to the spill bank in the next
source in one cycle                              cycle (section 5.2)
Operations on one word in consecutive cycles     The later one takes the forwarded word
Read and a count of the same counter             The read returns the value before or after the
                                                 count. A commit or frame end 13 cycles old, and
                                                 an event count two cycles old, is included.
Read in the first cycle after reset              Returns zero
Reset with operations queued or pending          Those counts are lost with every counter
================================================ ===================================================

7 Clock gating
==============

The unit runs on the gated clock of gate bit 12. ``active_o`` is high in a
cycle in which any input valid, departure or beat is high, a read is
presented, any source queue holds an entry, an event or spill register is
valid, an update stage is valid, or a read is in its second or third cycle,
including the cycle of the response so that the pulse falls. It is combinational from these inputs and flops.

No flop samples a level input of another unit. The stage flops that load in
every clocked cycle are clear before the gate can close, so nothing is stale
after a closed period. When the unit is idle,
``active_o`` is low and no RAM enable is high, because the RAM is read only
by an issued operation and written only by its update stage.

8 Reset
=======

Reset clears the valid flags, the queue pointers, the event and spill
registers, the update stages, the read response, the open-frame state and the port
counters. Every counter reads as zero from the first cycle after reset.

9 Verification
==============

The testbench ``dv/stats/tb_stats.sv`` clocks the unit through a
``jsn_clock_gate`` enabled by ``active_o``. It keeps its own reference
counters, written from section 8.6 of the interface specification, together
with two delayed copies that hold the counts 32 cycles and 13 cycles old.
Every read is checked 3 cycles after it is presented. Its value must lie
between each delayed copy and the current count (modulo 2^64), and a read
after at least 32 quiet cycles must match exactly. Drops of
kinds 2 and 4 carry counts from 1 to 4,095, and protocol errors carry an
amount of 1 in 80 % of the pulses and a random amount otherwise, and the
model adds the amount. Before its idle check the testbench waits at most 8
cycles for the registered counts to reach their RAMs. Each run prints the
number of counts that met a read of their event RAM, and ``burst`` fails
when there is none. The testbench also fails
a run when a RAM enable is high while ``active_o`` is low, when
``active_o`` is high after a quiet period, or on any assertion.

The runs of ``make test-stats`` are listed in the table below. Each run is
built for the full configuration and again for the reduced one (suffix
``-small``), and starts from random flop and RAM contents.

============= =========================================================================
Run           Case
============= =========================================================================
``random``    Random traffic on every input, 30 % of it on two streams and two paths,
              frames of 1 to 500 beats, aborts, amounts of 0 and near 2^17, reads
              under traffic, quiet periods followed by reads, a sweep of every counter
``stress``    Every source at a high rate: commits every 2 cycles, one-beat
              frames every 3 cycles on both ports, each event source in 60 % of
              cycles, a read every 3 cycles
``meet``      Both ports ending frames of one stream and path in one cycle, every
              event source on one stream in that cycle, updates of one word in
              consecutive cycles, reads in between, a write-error drop of 4,095
              packets
``reset``     Reset at random points in traffic, a read in the first cycle after
              reset, reads of zero, traffic again
``wrap``      Counters of two streams and two paths preset 1,024 below 2^64 through
              the RAM arrays, then random traffic through the wrap
``burst``     Four rounds of the worst event bursts at once: drop-oldest on 64
              streams in 64 cycles, 300 write-error drops of kinds 2 and 4 with
              counts up to 4,095, 256 unrecoverable events of one stream in
              consecutive cycles, a protocol error and an early reclaim in every
              cycle on changing streams, decreases of every path in consecutive
              cycles, frames on both ports and a read of an event counter every 3
              cycles, so that counts meet reads of their event RAM
============= =========================================================================

With ``+define+TB_UNGATED`` the testbench drives ``clk`` directly. The
port counters are not preset, so their wrap through 2^64 is not exercised.
The RAMs are simulated as flop arrays only, not as SRAM macro models.

10 Assertions
=============

The unit checks the properties in the table below in simulation.

========================== ==================================================================
Assertion                  Property
========================== ==================================================================
``a_queue_overflow``       No push into a full source queue unless its head leaves
``a_queue_wait``           No operation waits more than 12 cycles in its queue
``a_one_spill``            At most one count spills per cycle
``a_spill_taken``          A spilled count is issued in the cycle after its read
``a_ram_enable_cause``     A RAM enable only with a read or a busy bank or event RAM
``a_active_inputs``        ``active_o`` high with any input valid, departure, beat or read
``a_active_ram``           ``active_o`` high while any bank is busy
``a_read_spacing``         No read in the two cycles after a read
``a_read_counter``         Every read names a mapped counter
``a_commit_stream``,       Stream and path indices below the configured numbers
``a_event_streams``,
``a_decrease_path``,
``a_end_range``
``a_depart_on_beat``       A departure comes with a first beat and no frame open
``a_frame_bytes``          A frame holds fewer than 2^17 bytes
========================== ==================================================================

11 Open points
==============

The points below are known and not resolved.

* Timing and area of the unit have not been run in synthesis since the
  event counters moved to per-source RAMs. The longest path is expected in
  the update stage, a select of forwarded or RAM data followed by a 64-bit
  addition into the RAM write data, or into the read value with the spill
  bank half.
* The source queues store the full amount fields even for sources whose
  amounts are constant. Whether synthesis removes those flops has not been
  checked.
* The departure and path banks have two sources, for which the round robin
  and a fixed alternation are the same, so the tests cannot tell a change of
  its order (mutant M38, proved equivalent).
