===========================================
Jacksnipe-CC interface specification
===========================================

1 Design
========

Jacksnipe-CC takes up to 128 streams of sample data on one 512-bit AXI4-Stream
port, cuts each stream into UDP packets, keeps every packet in a per-stream
ring in external DRAM and sends the packets on two 256-bit egress ports at
each stream's paced rate. Receiver reports arrive on two 256-bit ingress
ports. The block runs on one clock (``clk``) with one active-low
asynchronous reset (``rst_n``). The APB4 port and the time of day are
synchronous to ``clk``.

The sizes below are those of the full-size configuration (``JsnCfgFull``
in ``jsn_pkg``). The reduced configuration (``JsnCfgSmall``) has 8 streams,
4 paths and 4 parity contexts per port, and is used for fast tests and
layout. Field widths on ports and in registers are the same in both.

Byte order follows the buses. Byte ``i`` of a data bus is bits
``8*i+7 : 8*i``, and byte 0 is the first byte of a frame or of a DRAM
beat. Fields of network headers, of the application header and of reports
are big-endian on the wire. Fields of the DRAM descriptor are
little-endian.

2 Ports
=======

2.1 Port list
-------------

The top level ``jsn_top`` has the ports in the table below. Directions are
seen from the block.

========================== ===== ======= ==============================================
Port                       Dir   Width   Function
========================== ===== ======= ==============================================
``clk``                    in    1       Clock, 64 MHz in the reference flow
``por_n``                  in    1       Power-on reset, asynchronous, active low
``rst_n``                  in    1       Engine reset, asynchronous, active low
``s_ingest_tvalid``        in    1       Ingest AXI4-Stream
``s_ingest_tready``        out   1
``s_ingest_tdata``         in    512
``s_ingest_tkeep``         in    64
``s_ingest_tlast``         in    1
``s_ingest_tdest``         in    7       Stream
``m_axi_awid``             out   4       AXI4 master write address, always 0
``m_axi_awaddr``           out   40
``m_axi_awlen``            out   8       At most 15
``m_axi_awsize``           out   3       Always 6 (64 bytes)
``m_axi_awburst``          out   2       Always INCR
``m_axi_awcache``          out   4       Always 4'b0011
``m_axi_awprot``           out   3       Always 0
``m_axi_awvalid``          out   1
``m_axi_awready``          in    1
``m_axi_wdata``            out   512
``m_axi_wstrb``            out   64
``m_axi_wlast``            out   1
``m_axi_wvalid``           out   1
``m_axi_wready``           in    1
``m_axi_bid``              in    4
``m_axi_bresp``            in    2
``m_axi_bvalid``           in    1
``m_axi_bready``           out   1
``m_axi_arid``             out   4       One outstanding burst per ID
``m_axi_araddr``           out   40
``m_axi_arlen``            out   8       At most 15
``m_axi_arsize``           out   3       Always 6
``m_axi_arburst``          out   2       Always INCR
``m_axi_arcache``          out   4       Always 4'b0011
``m_axi_arprot``           out   3       Always 0
``m_axi_arvalid``          out   1
``m_axi_arready``          in    1
``m_axi_rid``              in    4
``m_axi_rdata``            in    512
``m_axi_rresp``            in    2
``m_axi_rlast``            in    1
``m_axi_rvalid``           in    1
``m_axi_rready``           out   1
``m_egress_tvalid``        out   2       Egress AXI4-Stream, index is the port
``m_egress_tready``        in    2
``m_egress_tdata``         out   2x256
``m_egress_tkeep``         out   2x32
``m_egress_tlast``         out   2
``m_egress_tuser``         out   2       Abort, valid on the TLAST beat
``s_report_tvalid``        in    2       Report ingress AXI4-Stream
``s_report_tready``        out   2
``s_report_tdata``         in    2x256
``s_report_tkeep``         in    2x32
``s_report_tlast``         in    2
``s_report_tuser``         in    2       Receive error, valid on the TLAST beat
``psel``                   in    1       APB4 slave
``penable``                in    1
``pwrite``                 in    1
``paddr``                  in    20      Byte address, bits 1:0 ignored
``pwdata``                 in    32
``pstrb``                  in    4       Must be 4'b1111 on writes
``pprot``                  in    3       Ignored
``pready``                 out   1
``prdata``                 out   32
``pslverr``                out   1
``irq``                    out   1       Level, active high
``tod_ns``                 in    64      Time of day in nanoseconds
========================== ===== ======= ==============================================

2.2 Reset
---------

The block has two active-low resets. ``por_n`` resets the whole block and is
meant for power-on, when the memory controller and the MACs are in reset too.
It is asserted asynchronously and released synchronously inside the block.
While it is low every ready and valid output other than ``pready`` is low,
and ``pready`` and ``pslverr`` are as during an engine reset.

``rst_n`` resets the engine alone while the neighbours keep running. It is
asynchronous to ``clk`` and is sampled at ``clk`` edges by a two-stage
synchronizer for both edges. The engine enters reset on the third ``clk``
edge after ``rst_n`` falls, and every output that the reset changes changes
at that edge. Before it the engine runs, and the pins, ``pready`` and
``pslverr`` behave as if ``rst_n`` were high. ``rst_n`` must stay low across
at least two rising edges of ``clk``, because a shorter pulse can be missed.

While the engine is in reset, ``irq`` is low and ``pready`` and ``pslverr``
are high, so every APB access phase completes without wait states, with
``pslverr`` set and ``prdata`` zero, and has no effect. This includes reads of
the port guard counters (section 8.8). A reset that does not end therefore
cannot hang the APB master. An access whose access phase has started before
the reset completes in the first cycle of the reset in the same way, and its
write, if any, is undone by the reset. The port guard finishes what the ports
owe from before the reset, as in the table below. Every other ready and valid
output is low.

============== ===========================================================
Port           Action while the engine is in reset
============== ===========================================================
AXI AW, AR     A pending request is held valid and stable until accepted
AXI W          A pending beat is held valid and unchanged until accepted.
               Beats still due after it on every burst presented on AW are
               sent with ``wstrb`` zero, with ``wlast`` on the last beat of
               each burst.
AXI B, R       ``bready`` and ``rready`` are high until every response and
               every burst up to ``rlast`` has returned. Responses are
               discarded.
Egress         A pending beat is held valid and unchanged until accepted. A
               frame still open after it is ended by one beat with ``tlast``
               and ``tuser`` set (``tkeep`` of 1). The MAC discards the
               frame.
Ingest, report A transfer in progress is taken and discarded up to ``tlast``
============== ===========================================================

The engine leaves reset on the third ``clk`` edge after ``rst_n`` rises, or
later, on the first edge at which nothing is owed on the AXI and egress
ports. Every AXI and egress port accepts a transfer from the first cycle
after that. The APB port carries out an access whose access phase is that
first cycle, with the wait states of section 8.1, also when its setup phase
was the last cycle of the reset. An ingest or report port whose transfer was
cut by the reset goes to the engine after that transfer's ``tlast``, so the
engine sees whole transfers only. No response from before the reset reaches the engine.

A request or beat is pending at the reset when its valid is high and its
ready low at the ``clk`` edge at which the engine enters reset. Its payload and
valid do not change at the pins across the reset, as AXI4 and AXI4-Stream
require. A transfer is in progress at an ingest or report port from the
handshake of its first beat to that of its ``tlast`` beat. A first beat that
is offered but not taken at the reset waits with ``tready`` low. Each egress
port also sends one beat with ``tlast`` and ``tuser`` set as its first beat
after every engine reset and every power-on reset, which the MAC discards.

A reset clears every ring pointer, so retained packets are lost, and the
sequence numbers of every stream restart at zero. Software must give each
stream a new session number before it enables the stream again.

The AXI master accepts, discards and counts any response with no outstanding
request (``STRAY_WRITE_RESP`` and ``STRAY_READ_RESP``). Such a response can
only come from a faulty memory controller.

2.3 Port registers
------------------

Every input is registered at the port, or passes a skid buffer, before it
reaches the logic of a unit. The added cycles are listed in the table below
and are included in every latency figure of this specification.

=========================== ====================================== ============
Input                       Register                               Added cycles
=========================== ====================================== ============
Ingest stream               Two-entry skid buffer                  1
Report streams              One register per port                  1
AXI B                       One register                           1
AXI R                       One register                           1
APB request                 One register                           1 wait state
``tod_ns``                  One register in the time base          1
``awready``, ``wready``     Two-entry fall-through skid buffer     0
``arready``                 Two-entry fall-through skid buffer     0
Egress ``tready``           None                                   0
=========================== ====================================== ============

The engine is always ready for report, B and R beats, so their ready outputs
are not delayed. Each ingest beat carries the time of day of its handshake
at the port through the buffer, so the sample time of section 3.2 does not
depend on how long a beat waits there. The ingest buffer has room for two beats, and ``tready`` is
high while it has room. A fall-through buffer passes a request or beat to
the pins in the cycle the engine presents it while the buffer is empty, and
holds it for one cycle more while the pins have backpressure. Its contents
are lost at an engine reset, except a beat that waits at the pins, which
the port guard holds as in section 2.2. The egress ports have no buffer,
because the departure time of section 6.4 is that of the MAC's handshake,
which the framer must see in the cycle it happens.

The ingest segmenter registers the result of its beat checks before the
beat is written to its staging buffer, which adds one cycle from the
ingest port to the first W beat of a packet. A report's last beat reaches
the retransmit scheduler one cycle later than without the port register,
and this cycle counts against the 64 cycles of section 7.7. The read
engine takes R beats straight from the port register and has no register
of its own, so read data reach the framer in the same cycle as before the
port register was added.

3 Ingest
========

3.1 Transfers and packets
-------------------------

A transfer is the sequence of beats up to and including the beat with
``tlast``. ``tdest`` is the stream and must not change inside a transfer.
``tkeep`` must be all ones on every beat except the ``tlast`` beat, where it
is contiguous from byte 0 (at least one byte). The block accepts one beat per
cycle when it is not backpressured.

Whether a stream is enabled is sampled at the first beat of a transfer. A
transfer to a disabled stream is accepted and discarded whole and counted
once (``INGEST_DISABLED``). A transfer whose ``tdest`` is not below the
configured number of streams is discarded and counted as for a disabled
stream.

A transfer is cut into packets of the stream's segment size (``SEGMENT``,
a multiple of 64 bytes, at most 8,192 bytes), starting at its first byte. The
last packet ends at ``tlast`` and can be shorter. Packets therefore start on a
beat. The segment size is sampled at the first beat of each packet.

A beat is sampled at its handshake at the port, also when it then waits in
the ingest buffer of section 2.3. The first beats that a ``CTRL`` or
``SEGMENT`` write applies to are given in section 10.

A stream stopped after a repeated write error (section 4.3) is treated as
disabled for every transfer whose first beat is taken at the port in the
cycle in which the stop takes effect or later. A ``STATUS`` read of the
stream returns bit 1 set when its ``pready`` is at least two cycles after
that cycle, and clear when it is earlier. A ``CTRL`` write with bit 0 clear
ends the stop with the timing of the enable.

3.2 Packet fields
-----------------

Each packet gets the fields in the table below, which are written to its
descriptor (section 4.2).

================= ==========================================================
Field             Definition
================= ==========================================================
Packet number     The stream's ingest count. It counts every packet of the
                  stream that got a slot since reset, starting at 0, and
                  never moves back, so a packet written into a slot freed by
                  a write error (section 4.3) has a number of its own.
Payload length    Number of payload bytes, 1 to 8,192.
Checksum partial  Ones'-complement sum with end-around carry of the payload
                  taken as big-endian 16-bit words (byte ``2i`` is the high
                  byte). An odd last byte is padded with a zero low byte. The
                  sum is not complemented.
Sample time       The time-of-day register in the cycle that accepts the
                  packet's first beat, which is ``tod_ns`` one cycle earlier.
================= ==========================================================

3.3 Protocol errors
-------------------

A beat breaks the ingest rules when ``tkeep`` is not all ones on a beat
without ``tlast``, when ``tkeep`` is not contiguous from byte 0, or when
``tdest`` differs from the first beat of the transfer. Such a beat is
discarded and ends the packet in progress at the previous beat. A packet
with at least one byte is kept as a short packet. Every beat after it up to
and including ``tlast`` is discarded. Each such transfer is counted once
(``INGEST_PROTOCOL``).

4 Retention ring
================

4.1 Rings and slots
-------------------

Each stream has a ring of ``2^RING_SLOTS`` slots in DRAM at ``RING_BASE``
(64-byte aligned). Slot ``n`` (absolute slot number) starts at
``RING_BASE + (n mod 2^RING_SLOTS) * RING_STRIDE * 64``. A slot holds the
descriptor beat followed by the payload, so ``RING_STRIDE`` must be at least
``1 + SEGMENT / 64``. Software places the rings so that they do not overlap.

4.2 Descriptor
--------------

Beat 0 of a slot is the descriptor. Its fields are little-endian, as in the
table below, and every other byte is zero.

======== ====== ============================================
Bytes    Width  Field
======== ====== ============================================
0 to 7   64     Sample time
8 to 9   16     Payload length in bytes
10 to 11 16     Checksum partial
12 to 15 32     Packet number
16       8      Stream
17       8      Flags, zero
======== ====== ============================================

Payload byte ``j`` is at slot address ``+ 64 + j``.

4.3 Writes
----------

The payload is written in INCR bursts of up to 16 beats that never cross a
1 KB address boundary. ``wstrb`` is the ``tkeep`` of the ingest beat. The
descriptor is written as a one-beat burst with full strobes, after every
payload burst of the packet. Every write uses ID 0, so responses return in
order.

A packet is committed, and becomes sendable, only when every burst of it has
its write response. Because every write uses ID 0, responses and commits
return in allocation order, so the packet of a failed write is always at its
stream's commit point.

A response other than OKAY on any burst of a live packet drops the packet
before commit. The stream's head is set back to the packet's slot, and every
packet of the stream allocated after it, whose writes are still under way,
is discarded at its own commit. The next packet of the stream is written
into the failed slot. Its writes follow the abandoned ones on the same ID, so
the slot ends up holding the new packet. A response other than OKAY for a
packet that is already being discarded changes nothing further, and it does
not set the head back again. The ring therefore never holds a slot without a
packet, and [tail, commit) stays contiguous whatever the number of write
errors, on one stream or on many.

Each write error of a live packet sends one drop event of kind 2 (section
9.1). Its number is the failed packet's number, and its count is the number
of packets dropped with it, that is the failed packet and every packet of
the stream allocated after it. ``WRITE_ERROR`` and the stream's ``DROPS``
count each dropped packet. A dropped packet never gets a sequence number.

If the packet written into a failed slot fails too, the stream is stopped.
Its drop event has kind 4 instead of 2, with the same number and count, the
DRAM error interrupt cause is set, and ``STATUS`` bit 1 of the stream reads
1. Transfers to a stopped stream are discarded as for a disabled stream
(section 3.1), while its committed packets are still sent and retained as
usual. A write of ``CTRL`` with bit 0 clear ends the stop. A packet that
commits in the failed slot ends the watch on that slot, so only a repeated
failure of the same slot stops the stream.

4.4 Reads
---------

A departure reads the slot in INCR bursts of up to 16 beats that never cross
a 1 KB boundary. Each burst uses an ID with no burst outstanding. Up to 16
bursts are outstanding. Read data may return in any order between IDs.

For a data frame, the first burst starts at the descriptor and covers at
most ``1 + B / 64`` beats, where ``B`` is the stream's segment bound in bytes
(section 8.3). The rest of the payload is read once the descriptor gives the
length.

A retransmission reads the descriptor and ``B`` bytes of payload, the
``1 + B / 64`` beats from the descriptor, without waiting for the
descriptor. These beats are cut into bursts at 1 KB boundaries and at 16
beats. The first burst is issued as soon as the port's 4 KB retransmit area
has room for it. A later burst issued before the descriptor has returned
also waits until a read channel that answers in order, one beat per cycle,
would return it right behind the reads issued before it. A retransmission
requested meanwhile on the other port is then not read behind beats that
may lie beyond a short payload. Once the descriptor has returned, the
bursts not yet issued are cut to its length. Beats read beyond the payload
are discarded. While another retransmission longer than 2 KB is sent, the
bursts of a retransmission can be cut shorter, to no fewer than 8 beats, to
fit the reads that the no-gap rule of section 6.8 still admits.

A read response other than OKAY aborts the frame that the burst belongs to
(section 6.5), and ``READ_ERROR`` counts it once per frame. The exception is
a beat that a retransmission reads beyond its payload and that returns after
its descriptor. An error on it is ignored and not counted.

5 Buffer management
===================

5.1 Pointers
------------

Each stream has four absolute slot counters: head (next to allocate), commit
(next to complete), send (next to send) and tail (oldest retained), with
``tail <= send <= commit <= head`` and ``head - tail <= 2^RING_SLOTS``.
Slots in [tail, send) have been sent at least once and are retained. Slots in
[send, commit) wait to be sent. ``NEXT_SEQ``, ``SEND_SLOT`` and ``TAIL_SLOT``
read them.

Packets are committed in slot order. A departure grant takes the packet at
send, assigns the stream's next sequence number (``NEXT_SEQ``, 0 after reset
or as written, incremented by one per grant) and moves send. Retained
packets therefore carry consecutive sequence numbers, and the slot of a
retained sequence number is found by subtraction from send.

5.2 Release
-----------

A retained packet is released when the stream's ACK point passes it, or by
age when it has been retained for the stream's retention time ``R``
(``RETENTION``, in timer ticks of ``TICK_DIV`` cycles). A packet is
released by age once the tick count has advanced by at least ``R`` and at
most ``1.25 R`` since its departure grant, for ``R`` of 16 ticks or more. The
grant comes up to ``PACER_LEAD`` cycles plus any wait for the port before the
departure. The upper bound holds while the age scan reaches every stream
within ``floor(R/64) + 1`` ticks, which is the case for ``R`` of at least
``64 floor((7 n + 1) / TICK_DIV)`` ticks, with ``n`` the number of streams
that hold retained packets. A released packet can no longer be sent again.

The slots that a report's ACK point passes are released by cycle
``T + 70 + 16 m + 4 w + 12 x + 40 b``, where ``T`` is the cycle of the
report's last beat at the pins and the other terms count, from ``T`` to the
release:

* ``m``, the other accepted reports that the retransmit scheduler works on,
* ``w``, the window words read by walks of the window base over closed
  packets (section 7.6),
* ``x``, the selections for a check (section 7.7), check answers, closes and
  ``NEXT_SEQ`` writes that the retransmit scheduler works on, and the
  departures of retransmissions,
* ``b``, the ACK points of other streams that the buffer manager takes
  first.

A new packet whose first beat is taken at the ingest port at the release or
later finds the slots free. One taken earlier can reclaim them and count in
``EARLY_RECLAIM``.

5.3 Full ring
-------------

When a new packet needs a slot and the ring is full, the oldest retained
packet is released early and its slot reused (``EARLY_RECLAIM``). If no
packet is retained, the stream's overflow policy decides.

* Drop-oldest releases the oldest unsent packet, which never had a sequence
  number. The drop is counted (``DROP_OLDEST``) and reported as a drop event
  with the packet's slot number (section 9.1). If the oldest unsent packet is
  still being written, the new packet waits for its commit. Slots are
  allocated in ingest order, so while it waits the packets of every stream
  behind it on the port wait too.
* Backpressure holds the ingest port (``s_ingest_tready`` low) until a slot
  frees. This stalls every stream, because the port carries them all.

A slot is never overwritten while a read of it is in flight. The read is
registered from the departure grant until its last beat returns, and a new
packet that would overwrite the slot waits for it.

6 Frames
========

6.1 Frame layout
----------------

Every frame is Ethernet II with an optional 802.1Q tag, an IPv4 header with
no options or an IPv6 header with no extension headers, a UDP header, the
32-byte application header and the payload. The stream mode (section 8.3)
selects the IP version, the tag and the template. The header lengths are in
the table below.

============== ================ =================
Mode           Headers (bytes)  With app header
============== ================ =================
IPv4           42               74
IPv4, 802.1Q   46               78
IPv6           62               94
IPv6, 802.1Q   66               98
============== ================ =================

6.2 Templates
-------------

The template RAM holds 256 entries of 128 bytes, written through APB
(section 8.4). An entry holds the frame's headers in wire order from byte 0,
Ethernet to UDP, with every constant field set by software (addresses, tag,
EtherType, IPv4 version, TOS, identification, flags, TTL and protocol, IPv6
traffic class, flow label, next header and hop limit, UDP ports). The framer
replaces these fields in every frame:

* IPv4 total length and header checksum, or IPv6 payload length.
* UDP length and checksum.

The UDP checksum covers the pseudo-header, the UDP header, the application
header and the payload. A computed value of zero is sent as 0xFFFF.

6.3 Application header
----------------------

The application header follows the UDP header. Its fields are big-endian and
packed into 32 bytes, as in the table below. A field given by bits lies in
the big-endian word that starts at its offset.

====== ======= ================================================================
Offset Bits    Field
====== ======= ================================================================
0      7:4     Type: 1 data, 2 parity, 3 report
0      3:0     Flags: bit 0 retransmission, bit 1 last of group, bit 2 probe
1      7:0     Session number of the stream
2      15:9    Stream (16-bit word at offset 2)
2      8:4     Path
2      3:1     r of the group
2      0       Zero
4      31:0    Sequence number
8      31:0    Release point
12     15:0    Group number (zero outside a parity group)
14     31:26   Index in the group (32-bit word at offset 14; parity frames k to k+r-1)
14     25:20   k of the group
14     19:14   Parity frames: number of data frames sent in the group, else 0
14     13:0    Payload length in bytes
18     15:0    Path sequence number
20     63:0    Sample time
28     31:0    Departure time, low 32 bits of the time of day
====== ======= ================================================================

The release point is the stream's window base (section 7.5) when the frame
was granted, as a full sequence number. The path sequence number counts the
frames of each path in the order in which they leave: data, parity,
retransmissions and probes alike, starting at 0 after reset. Retransmitted frames have flag bit 0 set and zero group fields.

6.4 Departure time
------------------

The departure time is the time-of-day register in the cycle that the MAC
accepts the frame's first beat. The UDP checksum is completed in the next
cycle, before the beat that carries it.

6.5 Abort
---------

Every granted frame appears on its egress port as exactly one frame. A frame
whose read failed ends with ``tuser`` set on its ``tlast`` beat, and may
consist of its headers only. The MAC discards it. The receiver sees the
packet as lost.

6.6 Pacing
----------

Each stream's rate (``RATE``) counts every byte of its data and parity
frames on the egress port, from the Ethernet destination address to the end
of the payload, without preamble, FCS or gap. Data and parity frames follow
the schedule. Retransmissions and probes do not, and their bytes do not count
against the stream's rate. A stream's frames are due at ideal times that
advance from the previous ideal time by the frame length divided by the
rate, so lateness does not accumulate. A stream takes the path A of its mode
and that path's port. A frame may start up to 260 cycles before or after its
ideal time, for rates within the limit of section 11. A new rate applies from the stream's next departure. A stream
whose next ideal time has passed when its next packet commits restarts its
schedule.

A stream with rate 0 sends no data frames, but the parity frames it owes
(section 6.9) still leave. Each is due as soon as the previous frame of the
stream has been granted, so they follow one another at the pace that the
path's bucket allows (section 8.4), in index order, and the group's context
is freed after the last of them. This holds for groups closed before the
rate became 0 and for groups closed later by the timeout. With a
``GROUP_TIMEOUT`` of 0, an open group of a stream with rate 0 stays open
until a mode commit of the stream closes it short. A non-zero rate written
afterwards restarts the stream's schedule as after any idle time.

A two-path stream (``MODE`` bit 2) keeps one pacing schedule and sends each
data frame on path A or path B. It keeps one signed accumulator ``D``, which
is zero when the mode is committed. The next data frame takes path A when
``D`` is zero or negative and path B otherwise. When the length of a data
frame granted on path A is known (its descriptor has been read), ``D`` grows
by that length times the current ``RATE_NOW`` of path B, and for a frame on
path B it shrinks by the length times the ``RATE_NOW`` of path A. Parity
frames do not change ``D``. ``D`` saturates at plus and minus 2^47 (byte x
8.24 rate units), so a change of path rates moves the split within a few
frames whatever the paths' history. Over any window the bytes sent on the two
paths therefore follow the ratio of their rates to within one maximum frame
on each side. Retransmissions and probes of a two-path stream take path A.
Parity groups are kept per path (section 6.9).

6.7 Probe frames
----------------

A probe is a header-only frame of type 1 with flag bit 2 set, payload length
0, zero group fields and zero sample time. Its sequence number is the
stream's next sequence number at its check, which has not been sent when the
probe leaves (section 7.8), and its release point is the window base. It tells the receiver which sequence numbers exist
when a stream stops sending, so that a packet lost at the end of a stream,
or a retransmission lost as the last frame of its path, is still reported.
Probes follow the rules of section 7.8.

6.8 Order at the port
---------------------

Retransmissions and probes wait in the port's retransmit area and data
frames in its data buffer. When a frame ends, or when the port is idle, the
next frame is the waiting retransmission or probe, unless a data frame is
fetched and ready whose deadline (ideal time plus 260 cycles) has not passed
and would pass before the retransmission ends. The retransmission's duration
is its frame length in beats of 32 bytes. The data frame then goes first. A
data frame whose deadline has passed never goes ahead of a waiting
retransmission or probe, and a probe always goes ahead of a data frame of
its own stream. A retransmission that becomes ready after the next data
frame was fetched still goes first if that frame has not started.

A frame never has a gap. Once its first beat is valid, ``tvalid`` stays high
until ``tlast``. A data frame starts only when all of its data has arrived,
so it never has a gap. A retransmission of up to 2 KB starts in the same
way. A retransmission longer than 2 KB starts once its first 2 KB have
arrived, or its first 1.5 KB have arrived and the reads still outstanding
are few enough to arrive before the frame needs them. It also waits until
every retransmission longer than 2 KB started before it on its own port has
all its reads back, and until one started before it on the other port has
issued all its reads and has few enough still outstanding that both frames
keep their data. When both ports have such a retransmission waiting, the
one whose port has fewer bytes left of the frame it is sending is served
first, and of two ports with as many bytes left, idle ports for example,
the one granted first. While such a retransmission waits to start, the
other port's retransmissions served after it read nothing. It has no gap
while every read can return 400 ns after ``arvalid`` rises for it and the
read channel is valid on at least 90% of the cycles in which a read can
return, whatever order reads return in. Reads of other frames wait while it
is short of data.

6.9 Parity groups
-----------------

A stream with ``r`` above zero in its active parity mode (``PARITY_ACTIVE``)
adds ``r`` parity frames to every group of up to ``k`` first-departure data
frames. Groups are formed per path slot of the stream (path A and, for a
two-path stream, path B), so every frame of a group leaves on one path and
one port. Retransmissions and probes are never members.

Membership is decided when a data frame is granted. The first grant on a slot
with no open group opens a group with the stream's next group number (a
16-bit count per stream that starts at 1 after reset and skips 0) and index
0, and each further grant takes the next index. A group closes:

* at the grant of its ``k``-th data frame, which carries flag bit 1 (last of
  group),
* when a mode commit of the stream is taken, which closes both slots' open
  groups short, or
* by the group timeout, when no data frame has been granted to the group for
  ``GROUP_TIMEOUT`` ticks and every granted member has departed. The group
  closes no later than one tick plus ``2 x streams`` cycles after both hold.
  A ``GROUP_TIMEOUT`` of 0 turns the timeout off.

A closed group owes ``r`` parity frames. They take the stream's next pacing
slots on the group's path, ahead of its new data, and leave in index order.
A data grant on the slot waits until the last parity frame of the group has
been sent, so a group's context is never written by the next group before it
has been read out. Parity frames count against the path's bucket like data
frames, and the stream's rate counts their bytes.

A short group (fewer than ``k`` members) is encoded as if its missing members
were all zero, and its parity frames carry the number of members sent.

A first-departure member that is aborted by a DRAM read error (section 6.5)
poisons its group. The group's parity frames are then sent aborted (headers
only, ``tuser`` set on ``tlast``), so none of them reaches the network, the
context is freed after them and ``GROUPS_POISONED`` counts the group. The
receiver recovers the group's lost members by retransmission.

6.10 Parity frames
------------------

The code is systematic Reed-Solomon over GF(2^8) with the primitive
polynomial x^8+x^4+x^3+x^2+1 (0x11d) and generator roots alpha^0 to
alpha^(r-1), as reedsolo encodes with ``prim=0x11d`` and ``fcr=0``. Each
member contributes a 16-byte metadata block followed by its payload, and the
code runs down each byte column of these blocks. Member ``i`` (0 to k-1)
gives the symbol of x^(k-1-i), and parity frame ``k + p`` carries reedsolo's
parity symbol ``p`` of every column. Members shorter than the longest are
padded with zero bytes. The metadata block is given in the table below, with
big-endian fields.

====== ======= =================================================
Offset Bytes   Field
====== ======= =================================================
0      4       Sequence number
4      8       Sample time
12     2       Payload length in bytes
14     1       Index in the group
15     1       Flags, bit 1 last of group
====== ======= =================================================

A parity frame has type 2 and the stream's headers and template. Its payload
is the metadata parity (16 bytes) followed by the payload parity, which is as
long as the group's longest payload, so its payload length field is 16 plus
that length. Its application header fields are set as follows:

* Sequence number: the sequence number of the group's first member.
* Release point: as for a data frame at its grant. Path sequence number: as
  for every frame (section 6.3).
* Group, k and r: those of the group. Index: ``k`` to ``k + r - 1``. Bits
  19:14 of the word at offset 14: the number of members sent.
* Flags: bit 1 on the last parity frame (index ``k + r - 1``).
* Sample time: zero.

The UDP checksum covers the parity payload like any other payload.

7 Reports and retransmission
============================

7.1 Report frame
----------------

A receiver report is an Ethernet II frame, optionally tagged, with IPv4 or
IPv6 and a UDP header whose destination port is ``REPORT_PORT``. The UDP
payload is the 64-byte report in the table below (UDP length 72). Fields are
big-endian.

======== ====== ===================================================
Offset   Width  Field
======== ====== ===================================================
0        8      Type 3 in bits 7:4, bits 3:0 zero
1        8      Session number
2        8      Stream
3        8      Path
4        32     ACK point
8        32     Base sequence number
12       16     Loss fraction of the path, 16-bit fraction of one
14       16     Zero
16       32     Echoed departure time, low 32 bits
20       96     Zero
32       256    Loss map, bit i (byte 32 + i/8, bit i mod 8) means base + i is missing
======== ====== ===================================================

7.2 Acceptance
--------------

A report is accepted when all of the following hold. Every other frame goes
to the software receive queue of its port (section 7.4).

* ``tuser`` is low on the ``tlast`` beat.
* The EtherType (after an optional 802.1Q tag) is IPv4 or IPv6. An IPv4
  header has version 4, IHL 5, no fragment (MF clear, offset 0), protocol
  17 and a correct header checksum. An IPv6 header has version 6 and next
  header 17.
* The IP length fields and the UDP length match the frame, the UDP length
  is 72 and the frame holds no byte beyond the report, except Ethernet padding
  after an IPv4 packet.
* The UDP destination port is ``REPORT_PORT`` and the UDP checksum is
  correct. A checksum of zero over IPv4 is accepted as no checksum.
* The type byte is 0x30, the stream is below the configured number of
  streams and enabled, and the session number is the stream's.

On the report ports ``tkeep`` is all ones on every beat but the last and
contiguous from byte 0 on the last, as on the ingest port. Other ``tkeep`` is
not allowed. Both ports accept one beat per cycle. ``s_report_tready`` is high
except in reset.

7.3 Report FIFO
---------------

Accepted reports of both ports enter one report FIFO of 16 entries. In a
cycle where both ports finish a report, port 0 enters first. A report that
finds the FIFO full is dropped and counted (``REPORT_FIFO_DROPS``). While
reports wait, the retransmit scheduler takes at least one every 16 cycles
(4 million reports per second at 64 MHz), and it can take them faster, but
never two less than 3 cycles apart. It is slower when a report's window base
walks over closed packets, which adds up to four cycles per window word
passed, and when check answers, closes of unrecoverable packets,
``NEXT_SEQ`` writes and the selection that a retransmission's departure
lets in take its cycles, because they go first. A burst of up to 16 reports
beyond its rate is held in the FIFO.

7.4 Software receive queue
--------------------------

Each report port has a software receive queue of 4,096 bytes. A frame that
is not an accepted report is stored whole if it fits in the free space, where
each frame occupies its length rounded up to a multiple of 32 bytes, and
otherwise dropped and counted (``SW_DROPS_0`` or ``SW_DROPS_1``). A frame
longer than 4,096 bytes is always dropped. ``SW_FRAMES_0`` and
``SW_FRAMES_1`` count the frames stored. Software reads the oldest frame
through a window (section 8.2), its length and error flag through
``SWQ_STATUS`` and removes it by writing ``SWQ_POP``. The queue holds at
most 128 frames.

7.5 ACK point and window
------------------------

Each stream has an ACK point ``A`` and a window base ``B``, both 0 after
reset, and the next sequence number ``N`` (section 5.1). Sequence numbers
compare in serial-number order.

The ACK point of an accepted report is taken when it is after ``A`` and not
after ``N``. An ACK point after ``N`` is ignored and counted
(``ACK_REJECTED``). Any other ACK point is ignored silently. The rest of the
report is used in every case.

The window base is ``A`` moved past every closed packet directly above it.
Every data frame, retransmission and probe carries ``B`` at its grant as the
release point. The ACK point also releases retained slots in the buffer
manager (section 5.2).

Each stream keeps a state for the 1,024 sequence numbers from ``B``: idle,
pending, retransmitted or closed. All are idle after reset, and the state of
every sequence number that ``B`` passes returns to idle.

7.6 Loss maps
-------------

Bit ``i`` of a loss map refers to ``s = base + i``. It is ignored when ``s``
is before ``B``, at or beyond ``B + 1024``, or at or beyond ``N``. Otherwise
it changes the state of ``s`` as in the table below. Each retransmission
keeps the path it was granted on. Only a report of that path re-arms or
closes it, also after a mode commit has moved path A. The echo is later than
a departure time ``t`` when ``0 < echo - t < 2^31``.

============== ======== ======================================================= ==============
State          Map bit  Condition                                               New state
============== ======== ======================================================= ==============
Idle           1        None                                                    Pending
Retransmitted  1        Report of the path the retransmission was granted on,   Pending
                        retransmission departed, echo later than its departure
Retransmitted  0        Same condition                                          Closed
Any other      any      None                                                    Unchanged
============== ======== ======================================================= ==============

A packet is closed when the event queue accepts its unrecoverable event, or
when a report shows it present after its retransmission. The second case
sends no event and is not counted. A closed packet ignores loss bits. ``B``
passes closed packets when it moves and when an event closes the packet at
``B``. A packet closed by a loss map at ``B`` is therefore passed at the next
move of ``B``.

A retransmission that has been granted but has not departed is never
re-armed, so a report sent before a retransmission could have arrived never
causes a duplicate. The comparison uses each packet's own departure time. A
packet shown present is closed rather than returned to idle, so an older
report that arrives later cannot make it pending again.

7.7 Selection and checks
------------------------

A stream is eligible for a retransmission when it has a pending packet, no
packet waiting for the event queue, fewer than 12 retransmitted packets, and
its retransmit path has budget: the path bucket holds the stream's maximum
frame on top of the frames picked on the path and not yet departed, and the
retransmit share holds it too. The maximum frame is held on the path from
that check until the frame departs, or until a check that grants nothing.
Eligible streams are served round-robin, and each turn takes the stream's
oldest pending packet. The buffer manager then checks its sequence number
(section 5.4 of the buffer manager datasheet) with one of three outcomes.

============================ ============================================================
Outcome                      Effect
============================ ============================================================
Retained                     The read is registered and goes ahead of new-data reads. The
                             packet becomes retransmitted, ``RETX_GRANTED`` counts it and
                             the share is charged the maximum frame. The path bucket is
                             charged it when the frame departs (section 8.4).
Before the ACK point         The packet returns to idle.
Left the ring                The packet becomes closed in the cycle the event queue accepts
                             its unrecoverable event, and ``UNRECOVERABLE`` counts it.
                             While the queue is full the packet stays pending and selection
                             passes over its stream.
============================ ============================================================

An answer changes the packet only while the packet is still pending in the
window, that is, ``B`` has not passed it and no report has changed it since
its check. Any other answer is dropped. It sends no event and closes nothing.
A retained answer that is dropped still counts in ``RETX_GRANTED`` and is
charged, because the read is registered and the frame leaves. A packet that
waits for the event queue when ``B`` passes it returns to idle and sends no
event, also when the queue frees in the cycle the report is taken.

A retransmission leaves on path A of the stream's mode at its check and that path's port,
with the release point of its check. Path A and the budget are taken together
when the scheduler starts the selection, so a mode commit during a selection
applies from the next check. The retransmission leaves on that path and names
it in its application header. From the end of the report that marks a
packet, with its path within budget and the port free, its first beat leaves
within 64 cycles plus the DRAM read latency, with reads answered in order,
one beat per cycle, a fixed time after their AR handshake.

7.8 Probes
----------

While ``A`` differs from ``N``, a stream that has had no data grant and no
probe for ``PROBE_INTERVAL`` ticks sends a probe (section 6.7) on path A.
The probe is checked only when every data frame granted to the stream has
departed. It is sent between one and two intervals after the last data grant
or probe, or, when a data frame of the stream has not departed by then, as
soon as the last one has. A probe therefore never leaves ahead of a data
frame of its stream granted before it. It needs the same budget as a
retransmission, holds and is charged the probe length in the same way, and
counts in ``PROBES``. A ``PROBE_INTERVAL`` of 0 turns probes off.

Data frames of the stream granted after the probe's check never leave before
it. On the probe's port the probe goes ahead of them (section 6.8). A data
frame of the stream for another port is granted only after the probe has
departed, and the stream may restart its pacing schedule then (section
6.6). The probe's sequence number is therefore unsent when it leaves on
either port.

7.9 Receiver rules
------------------

The rules below are what a receiver must do for the window to move. They
are not checked by the block.

* The receiver's ACK point is the first sequence number that it has neither
  received, recovered, nor seen fall below a release point.
* A loss map marks every sequence number between its ACK point and the
  highest it has seen (data, retransmission or probe) that it has not
  received. Maps longer than 256 bits are sent as several reports.
* The echo is the departure time of the newest frame received on the path.
* A probe shows that every sequence number before its own exists. The
  receiver does not mark the probe's own number as missing.
* An unrecoverable event means that the block could not send the packet
  again. A copy still in flight on another path may reach the receiver.

8 Registers
===========

8.1 Access
----------

Registers are 32 bits wide at word addresses. Reserved bits read as zero. An
access whose effect passes through another unit (stream mode commit, stream
status read, ``NEXT_SEQ`` write, software queue window read) holds ``pready``
low until it has taken effect. The request is registered (section 2.3), so
``pready`` rests low and every access out of reset has at least two wait
states and at most 53 under any traffic. An access
completes with ``pslverr`` and has no effect in the cases of the table below.
Range checks compare the whole 32-bit write data.

================================================ ========================================
Case                                             Access
================================================ ========================================
Unmapped address                                 Read and write
Template window                                  Read (write only in this release)
Software queue window                            Write
``pstrb`` other than 4'b1111                     Write to any address
Read-only register                               Write
``SEGMENT`` or ``RING_*`` of an enabled stream   Write
``SEGMENT`` of 0 or over 128                     Write
``RING_SLOTS`` over 16                           Write
``RING_STRIDE`` of 0 or over 4,095               Write
``TICK_DIV`` of 0 or over 65,535                 Write
Path ``SHIFT`` with g over 8                     Write
``MODE`` path or template out of range           Write
``MODE_PARITY`` k, r or context out of range     Write
``NEXT_SEQ`` when enabled or ring not empty      Write
``EVENT_THRESHOLD`` of 0 or over 64              Write
Statistics counter (section 8.6)                 Write
Access phase while the engine is in reset        Read and write, without wait states
(section 2.2)
================================================ ========================================

A path, stream or template beyond the configured number is unmapped. The rule
that ``RING_STRIDE`` must be at least ``1 + SEGMENT / 64`` is not checked,
because it spans two registers.

The interrupt causes in ``INT_STATUS`` are listed in the table below.
``irq`` is high while any cause is set whose ``INT_MASK`` bit is set. A
sticky cause is set in the cycle after its event and stays set until
software writes 1 to its bit. A write of 1 to a level cause has no effect.

=== ======================== ======== ==================================================
Bit Cause                    Kind     Set by
=== ======================== ======== ==================================================
0   Event queue level        Level    At least ``EVENT_THRESHOLD`` events queued
1   Event lost               Sticky   An event lost to a full queue (``EVENTS_LOST``)
2   DRAM error               Sticky   A DRAM read or write error (``READ_ERROR``, ``WRITE_ERROR``)
3   Software queue 0 frame   Level    Software receive queue 0 not empty
4   Software queue 1 frame   Level    Software receive queue 1 not empty
5   Commit refused           Sticky   A refused mode commit (``COMMIT_REFUSED``)
6   Ingest error             Sticky   An ingest protocol error (``INGEST_PROTOCOL``)
7   Stray response           Sticky   A stray write response or read beat (``STRAY_*``)
8   Loss counted             Sticky   A count of a stream's ``DROPS`` or ``UNRECOVERABLE``
=== ======================== ======== ==================================================

8.2 Global registers
--------------------

The global registers are listed in the table below.

========= ================= ====== ========== ===========================================
Address   Name              Access Reset      Function
========= ================= ====== ========== ===========================================
0x00000   ID                RO     0x4A530100 Block identifier and version
0x00004   CONFIG            RO     size       Bits 7:0 streams, 15:8 paths, 23:16 parity contexts per port
0x0000C   CLOCK_ENABLE      RW     0          Bits 12:0, one per clock gate (section 8.7), 1 keeps the clock on
0x00010   INT_STATUS        W1C    0          Interrupt causes
0x00014   INT_MASK          RW     0          1 enables the cause
0x00018   TICK_DIV          RW     64         Timer tick period in cycles (1 to 65,535)
0x0001C   PACER_LEAD        RW     240        Pacing release lead in cycles
0x00020   TOD_LO            RO     0          Time-of-day register, low word (reading it latches TOD_HI)
0x00024   TOD_HI            RO     0          Latched high word
0x00030   EVENT_LO          RO     0          Oldest event: number
0x00034   EVENT_HI          RO     0          Oldest event: bit 31 valid, bits 30:19 count, bits 18:16 kind, bits 6:0 stream. Reading pops it
0x00038   EVENT_STATUS      W1C    0          Bits 15:0 level, bit 31 overflow (sticky)
0x0003C   EVENT_THRESHOLD   RW     1          Bits 6:0, queue level that sets cause 0 (1 to 64)
0x00040   REPORT_PORT       RW     0x4A53     UDP destination port of reports
0x00044   GROUP_TIMEOUT     RW     0          Parity group timeout in ticks
0x00048   PROBE_INTERVAL    RW     1024       Probe interval in ticks, 24 bits, 0 turns probes off
0x00050   SWQ_STATUS0       RO     0          Software queue 0: bits 13:0 length of the oldest frame, bit 15 it had ``tuser`` set, bits 23:16 frames queued
0x00054   SWQ_POP0          WO     0          Write 1 to bit 0 to remove the oldest frame of queue 0
0x00058   SWQ_STATUS1       RO     0          Software queue 1, layout of ``SWQ_STATUS0``
0x0005C   SWQ_POP1          WO     0          Write 1 to bit 0 to remove the oldest frame of queue 1
0x00100   COUNT[n]          RO     0          Global counters (table 8.5), at 0x100 + 4n
0x00200   GUARD_COUNT[n]    RO     0          Port guard counters (table 8.8), at 0x200 + 4n
0x10000   SWQ_DATA0[w]      RO     0          Oldest frame of queue 0, bytes 4w to 4w+3 (byte 4w in bits 7:0), w below 1,024
0x11000   SWQ_DATA1[w]      RO     0          Oldest frame of queue 1, same layout
========= ================= ====== ========== ===========================================

8.3 Stream registers
--------------------

The registers of stream ``s`` are at ``0x04000 + 0x40 * s``, as in the table
below. ``RING_*`` and ``SEGMENT`` writes to an enabled stream complete with
``pslverr`` and have no effect.

====== ================= ====== ===== ===============================================
Offset Name              Access Reset Function
====== ================= ====== ===== ===============================================
0x00   CTRL              RW     0     Bit 0 enable, bit 1 commit mode (write 1, reads 0), bits 15:8 session
0x04   SEGMENT           RW     128   Segment size in 64-byte units, 1 to 128
0x08   RING_BASE_LO      RW     0     Ring base bits 31:6 (bits 5:0 read 0)
0x0C   RING_BASE_HI      RW     0     Ring base bits 39:32
0x10   RING_SLOTS        RW     0     Log2 of the slot count, 0 to 16
0x14   RING_STRIDE       RW     129   Slot stride in 64-byte units, 1 to 4,095
0x18   RATE              RW     0     Pacing rate in bytes per cycle, 8.24 fixed point
0x1C   RETENTION         RW     0     Retention time in ticks, 24 bits
0x20   MODE              RW     0     Shadow mode: bit 0 IPv6, bit 1 802.1Q, bit 2 two paths, bit 3 backpressure, bits 15:8 template, bits 20:16 path A, bits 28:24 path B
0x24   MODE_PARITY       RW     0     Shadow parity mode: bits 5:0 k, bits 10:8 r, bits 20:16 context A, bits 28:24 context B
0x28   MODE_ACTIVE       RO     0     Active mode, layout of MODE
0x2C   PARITY_ACTIVE     RO     0     Active parity mode, layout of MODE_PARITY
0x30   STATUS            RO     0     Bit 0 enabled, bit 1 stopped by a repeated write error (section 4.3)
0x34   NEXT_SEQ          RW     0     Next sequence number. A write sets the initial sequence number
0x38   SEND_SLOT         RO     0     Send counter
0x3C   TAIL_SLOT         RO     0     Tail counter
====== ================= ====== ===== ===============================================

A write to ``NEXT_SEQ`` sets the stream's next sequence number, ACK point and
window base to the value and returns every packet state of the stream to
idle. It lets software choose the initial sequence number of a stream. A
packet that waits for room in the event queue returns to idle too, and its
unrecoverable event is withdrawn and never sent, so the stream is served
again at once while the queue stays full.

A stream mode is written to ``MODE`` and ``MODE_PARITY`` and takes effect
when 1 is written to the commit bit of ``CTRL``. The write completes once the
buffer manager holds the new mode, which changes only between two departure
grants of the stream. Every frame carries the mode it was granted with. The
overflow policy applies from the next slot allocation. A taken commit closes
the stream's open parity groups (section 6.9) and sets the two-path
accumulator to zero.

Parity contexts belong to ports. A mode with ``r`` above zero binds context
A on the port of path A and, for a two-path mode, context B on the port of
path B. A binding lasts until a taken commit of the stream no longer names
that context and the context's last group has been read out. A commit
completes with ``pslverr``, changes nothing and counts ``COMMIT_REFUSED``
when:

* a context it would bind is bound to another stream,
* it is a two-path mode whose paths are equal, or
* it is a two-path mode with ``r`` above zero whose two contexts are the same
  context of one port.

A path's ``PORT`` must not be written while a stream whose mode names the
path is enabled.

A stream disabled through ``CTRL`` keeps sending and retaining the packets
already committed to its ring. Its reports are not accepted while it is
disabled (section 7.2). ``RING_*`` must not be written while the stream's ring holds
packets, because they would be read at the new geometry.

``SEGMENT`` may be lowered while the ring still holds packets cut at the
larger size. Every stream therefore has a segment bound ``B``, which sizes
its maximum frame (section 8.4) and its reads (section 4.4). ``B`` is never
below ``SEGMENT`` or below the segment size of a packet that still counts
for the stream. A packet counts from its slot allocation until it is
released (section 5.2), and after that for as long as a parity group of the
stream is open or has parity frames left to send, because a parity frame is
as long as the longest member of its group.

``B`` follows a ``SEGMENT`` write in the cycle after the write completes. A
larger size is kept per stream together with the first packet cut at the
segment size that followed it. ``B`` falls back to ``SEGMENT`` with the
buffer manager operation that releases the packet before that one, or with
the first operation on the stream after the last parity frame of its groups
has been sent. After a single change of ``SEGMENT`` this is the release of
the last larger packet. After several changes ``B`` can stay at the largest
earlier size until every packet allocated before the first packet of the
latest size has been released. Software needs no step of its own.

8.4 Path registers and templates
--------------------------------

The registers of path ``p`` are at ``0x01000 + 0x80 * p``, as in the table
below. Offsets from 0x30 are unmapped.

====== ================= ====== ===== ================================================
Offset Name              Access Reset Function
====== ================= ====== ===== ================================================
0x00   PORT              RW     0     Bit 0 egress port of the path
0x04   RATE              RW     0     Token rate in bytes per cycle, 8.24 fixed point. A write also sets RATE_NOW
0x08   DEPTH             RW     0     Bucket depth in bytes
0x0C   RETX_FRACTION     RW     0     Retransmit share of the rate, 16-bit fraction of one
0x10   FLOOR             RW     0     Lowest rate the rate law sets, 8.24
0x14   CEILING           RW     0     Highest rate the rate law sets, 8.24
0x18   LOSS_LIMIT        RW     0     Loss threshold, 16-bit fraction of one
0x1C   RTT_LIMIT         RW     0     Smoothed RTT threshold in nanoseconds
0x20   STEP              RW     0     Additive increase, 8.24
0x24   SHIFT             RW     0     Bits 3:0 decrease shift n (0 turns the rate law off), bits 11:8 RTT gain g (0 to 8)
0x28   RATE_NOW          RO     0     Current token rate, 8.24
0x2C   SRTT              RO     0     Smoothed RTT in nanoseconds
====== ================= ====== ===== ================================================

A data frame is picked only when its path's bucket holds the stream's maximum
frame (``B`` of section 8.3 plus the headers of its mode, section 6.1) on top of the
bytes of the path's frames that were picked or checked and have not yet
departed. A parity frame is picked against its maximum length, which is the
stream's maximum frame plus 16 bytes, and a retransmission or probe is
checked in the same way (section 7.7). The bucket is charged when the
frame's first beat leaves the port, as in the table below, and nothing is
credited back to it afterwards.

=============== ==================================================
Frame           Charge at departure
=============== ==================================================
Data            Its length
Parity          Its length
Retransmission  Its maximum frame
Probe           Its length
=============== ==================================================

A length here is the one that the frame's IP and UDP headers give, so an
aborted frame can be charged more bytes than it sends. A parity frame of a
poisoned group (section 6.9) is sent as headers only and is charged the 16
bytes of payload that its headers give as well. Every frame is thus covered
when it is committed and charged at least its bytes when it leaves, so the
bytes of the frames of every kind leaving a path in any window of W cycles
are at most ``DEPTH`` + ``RATE`` x W. The rate and depth count the same
bytes as the pacing rate (section 6.6).

A path whose ``DEPTH`` is below the largest maximum frame of its streams
never sends, so software must set ``RATE`` and ``DEPTH`` of every path in
use. ``DEPTH`` must be at least the largest maximum frame of the path's
streams plus 8,192 bytes, the data a port fetches ahead. A smaller ``DEPTH``
lets the path reach its rate but not keep the 260-cycle bound of section 6.6.

The bucket checked is that of path A when the frame is picked. If a mode
commit moves path A before the frame is granted, the frame waits until the
bucket of the new path holds it.

The token bucket and the two-path split use ``RATE_NOW``. The rate law runs
for each accepted report of the path whose echoed departure time is not zero,
in the order the reports leave the report FIFO, as follows, with all values
in fixed point and no division:

1. The RTT sample is the low 32 bits of the time of day when the report is
   taken minus the echoed departure time, in nanoseconds, as an unsigned
   32-bit difference.
2. The first sample of a path after reset sets ``SRTT`` to the sample. Each
   later sample sets ``SRTT`` to ``SRTT + (sample - SRTT) / 2^g``, the
   division being an arithmetic shift right of the signed 33-bit difference.
3. A change is held off while the time since the path's last change, in
   nanoseconds from the same time of day as step 1, is below ``SRTT`` as
   updated in step 2. A report in the hold-off updates ``SRTT`` and changes
   nothing else. A path that has not changed since reset is not held off.
4. If the loss fraction of the report is above ``LOSS_LIMIT``, or ``SRTT`` is
   above ``RTT_LIMIT`` with ``RTT_LIMIT`` not zero, ``RATE_NOW`` becomes
   ``RATE_NOW - (RATE_NOW >> n)`` and ``RATE_DECREASE`` counts it. Otherwise
   it becomes ``RATE_NOW + STEP``.
5. The result is clamped to ``FLOOR`` and ``CEILING`` (the ceiling wins if
   the floor is above it), and the time of the change is kept for step 3.

A path with ``n`` of 0 keeps its rate. A write of ``RATE`` sets ``RATE_NOW``
at once and does not start a hold-off.

Template entry ``t`` is at ``0x08000 + 128 * t``. Word ``w`` of an entry
holds bytes ``4w`` to ``4w + 3``, byte ``4w`` in bits 7:0. Only bytes 0 to 67
are stored, because the longest header ends at byte 66. Templates keep their
contents through a reset.

8.5 Global counters
-------------------

The global counters are 32 bits and wrap. They are listed in the table
below.

===== ===================== ================================================
Index Name                  Counts
===== ===================== ================================================
0     INGEST_DISABLED       Transfers discarded for a disabled stream
1     INGEST_PROTOCOL       Transfers ended by a protocol error
2     WRITE_ERROR           Packets dropped by a DRAM write error
3     DROP_OLDEST           Packets dropped by the drop-oldest policy
4     STRAY_WRITE_RESP      Write responses with no outstanding write
5     STRAY_READ_RESP       Read beats with no outstanding read
6     READ_ERROR            Frames aborted by a DRAM read error
7     PACKETS_INGESTED      Packets committed
8     PACKETS_GRANTED       Data departures granted
9     EVENTS_LOST           Events lost to a full event queue
10    EARLY_RECLAIM         Retained packets released early for a new packet (section 5.3)
11    REPORTS_ACCEPTED_0    Reports accepted on port 0
12    REPORTS_ACCEPTED_1    Reports accepted on port 1
13    SW_FRAMES_0           Frames stored in software queue 0
14    SW_FRAMES_1           Frames stored in software queue 1
15    SW_DROPS_0            Frames dropped at a full software queue 0
16    SW_DROPS_1            Frames dropped at a full software queue 1
17    REPORT_FIFO_DROPS     Accepted reports dropped at a full report FIFO
18    ACK_REJECTED          ACK points after the stream's next sequence number
19    RETX_GRANTED          Retransmissions granted
20    UNRECOVERABLE         Unrecoverable events queued
21    PROBES                Probe frames granted
22    PARITY_FRAMES         Parity frames sent, poisoned groups' frames included
23    GROUPS_POISONED       Parity groups poisoned by a read error
24    COMMIT_REFUSED        Mode commits refused
25    RATE_DECREASE         Rate decreases by the rate law, all paths
26    REPORTS_REJECTED_0    Frames on report port 0 with UDP destination port ``REPORT_PORT`` that were not accepted
27    REPORTS_REJECTED_1    The same on report port 1
===== ===================== ================================================

A frame counted in ``REPORTS_REJECTED_n`` also goes to the software receive
queue and is counted in ``SW_FRAMES_n`` or ``SW_DROPS_n``. ``WRITE_ERROR``,
``READ_ERROR``, ``STRAY_WRITE_RESP`` and ``STRAY_READ_RESP`` are the AXI
error and stray-response counts of the retention buffer port.

8.6 Statistics counters
-----------------------

The statistics counters are 64 bits wide, start at zero after a reset and
wrap. They are kept in a counter RAM that is updated by read-modify-write,
so they cost no register area per stream. Each counter takes two words: the
low word at its address and the high word four bytes above it. A read of a
low word returns bits 31:0 and latches bits 63:32, and a read of any high
word returns the latched value, so software reads the low word first and the
high word next to get one consistent value. A read of a high word without a
read of a low word since reset returns zero. Every statistics word is read
only.

The counters of stream ``s`` are at ``0x20000 + 0x80 * s + 8 * c``, with
counter ``c`` from the table below.

== =================== ==============================================================
c  Name                Counts
== =================== ==============================================================
0  PACKETS_INGESTED    Packets committed to the ring
1  BYTES_INGESTED      Payload bytes of those packets
2  PACKETS_SENT        First departures of data frames, aborted frames included
3  RETRANSMITTED       Departures of retransmitted frames
4  PARITY_FRAMES       Departures of parity frames
5  PROBES              Departures of probe frames
6  DROPS               Packets of the stream dropped by drop-oldest or a write error
7  UNRECOVERABLE       Unrecoverable events accepted by the event queue
8  EARLY_RECLAIMS      Retained packets released early (``EARLY_RECLAIM``)
9  PROTOCOL_ERRORS     Ingest transfers of the stream ended by a protocol error
== =================== ==============================================================

The counters of path ``p`` are at ``0x24000 + 0x20 * p + 8 * c``, and those
of egress port ``n`` at ``0x24400 + 0x20 * n + 8 * c``, with ``c`` from the
table below.

== ================ ============================== ==============================
c  Path counter     Counts                         Port counter
== ================ ============================== ==============================
0  FRAMES           Frames that left on the path   Frames that left on the port
1  BYTES            Bytes of those frames          Bytes of those frames
2  RATE_DECREASES   Decreases by the rate law      ``ABORTS``, frames ended with ``tuser``
== ================ ============================== ==============================

A frame is counted when its last beat is accepted by the MAC. Its bytes are
the bytes of its beats whose ``tkeep`` bits are set, headers included. A
frame counts on the path in its application header and on the port that sent
it, aborted frames included. The aborting beat that each egress port sends
after every engine reset and every power-on reset (section 2.2) counts as a
frame and an abort of the port, and on no path or stream. A drop event of any kind (1, 2 or 4, section
9.1) adds its count to ``DROPS``, so ``DROPS`` equals the packets dropped.
A drop is counted whether or not its event finds room in the event queue, so
``DROPS`` and ``UNRECOVERABLE`` of each stream are exact, and together with
the events read they tell software how many events were lost for the stream.
Every count is kept whatever the rate and order of the events, including
drops and unrecoverable events in every cycle, protocol errors back to back
and rate decreases of every path in consecutive cycles.

A read returns every count of an event that happened at least 32 cycles
before the read's setup phase. A counter address whose ``c`` is not in the
tables, or whose stream or path is beyond the configured number, is unmapped.
``RATE_NOW`` and ``SRTT`` of a path (section 8.4) give the latest rate and
smoothed RTT.

8.7 Clock gates
---------------

Every unit runs on its own gated clock. A gate opens in every cycle in which
its unit has work: a request or beat at its inputs, a configuration write, a
timer it must count, or anything in flight. ``CLOCK_ENABLE`` keeps a gate
open whatever the unit's activity. Gating is not seen in any register. At
the ports it can change only the order in which the pacer offers the two
ports' frames, within the pacing rules. The register unit, the time base and the port
guard are not gated. The gates are listed in the table below.

=== ====================== ===================================================
Bit Gate                   Unit
=== ====================== ===================================================
0   Ingest                 Ingest segmenter
1   Buffer manager         Buffer manager and parity group state
2   DRAM read              DRAM read engine and egress buffers
3   Pacer                  Pacing scheduler
4   Path rate              Path rate controller and rate law
5   Framer 0               Framer and parity encoder of port 0
6   Framer 1               Framer and parity encoder of port 1
7   Report 0               Report parser and software queue of port 0
8   Report 1               Report parser and software queue of port 1
9   Report FIFO            Report FIFO
10  Retransmit             Retransmit scheduler
11  Template               Template RAM
12  Statistics             Statistics counter RAM
=== ====================== ===================================================

When the block is idle, every gate is closed and no RAM is enabled. The block
is idle when no transfer, beat or APB access is in progress, every ring is
empty or fully acknowledged, every parity group is closed and sent, every
report has been handled, and no probe is owed. A stream that is enabled but
has nothing to send keeps no gate open.

8.8 Port guard counters
-----------------------

The port guard counts what it holds, completes and discards across an engine
reset. Its counters are 32 bits, wrap, and are reset by ``por_n`` only, so
they keep their values through an engine reset and no write clears them. A
write completes with ``pslverr`` (read-only register). A beat or response is
counted in the cycle after its handshake at the pins, so a read returns every
count of a handshake that happened before the read's setup phase.

While the engine is in reset the register unit is in reset too, and a read of
a guard counter is refused like every other access (section 2.2). It
completes without wait states, with ``pslverr`` and ``prdata`` zero. The
counters go on counting, and a read after the release returns the counts of
the reset. The counters of register
``GUARD_COUNT[n]`` at ``0x00200 + 4 * n`` are listed in the table below.

===== ===================== ==================================================================
n     Name                  Counts
===== ===================== ==================================================================
0     GUARD_RESETS          Engine resets asserted while ``por_n`` is high. An ``rst_n`` pulse
                            before the engine has left reset is not counted again.
1     GUARD_AW_HELD         AW requests pending at an engine reset and accepted while it lasts
2     GUARD_AR_HELD         AR requests pending at an engine reset and accepted while it lasts
3     GUARD_W_HELD          Engine W beats pending at an engine reset and accepted unchanged
4     GUARD_W_ZERO          W beats sent by the guard with ``wstrb`` zero
5     GUARD_B_DRAINED       Write responses taken and discarded during an engine reset
6     GUARD_R_DRAINED       Read beats taken and discarded during an engine reset
7     GUARD_EGRESS_HELD_0   Engine beats of egress port 0 pending at an engine reset and
                            accepted unchanged
8     GUARD_EGRESS_HELD_1   The same on egress port 1
9     GUARD_ABORT_0         Beats with ``tlast`` and ``tuser`` sent by the guard on egress
                            port 0
10    GUARD_ABORT_1         The same on egress port 1
11    GUARD_INGEST_DROP     Ingest beats taken and discarded by the guard, also after the
                            release
12    GUARD_REPORT_DROP_0   Beats of report port 0 taken and discarded by the guard, also
                            after the release
13    GUARD_REPORT_DROP_1   The same on report port 1
===== ===================== ==================================================================

A held beat is counted in ``GUARD_W_HELD`` or ``GUARD_EGRESS_HELD_n`` only,
also when it is the last beat of its burst or frame. A held egress beat
without ``tlast`` is followed by one guard beat, counted in
``GUARD_ABORT_n``. A power-on reset counts in none of the counters. An
address from ``0x00238`` to ``0x002FC`` is unmapped.

9 Events
========

9.1 Event queue
---------------

Drop and unrecoverable events enter an event queue of 64 entries, which
software reads through ``EVENT_LO`` and ``EVENT_HI``. The event kinds are
listed in the table below. The count is the number of packets that a write
error dropped (section 4.3), saturating at 4,095, and is 1 for the other
kinds.

The number of a drop-oldest event is the slot number of the dropped packet,
which counts the packets of its stream committed before it. The packet
number is larger by the counts of the stream's write-error events of lower
packet number, so the two are equal until the stream's first write error.
The event does not carry the packet number itself, because after a write
error the packet numbers of the unsent packets are no longer consecutive and
only their descriptors in memory hold them.

==== ================================ ===================================
Kind Event                            Number
==== ================================ ===================================
1    Drop-oldest                      Slot number of the dropped packet
2    Drop on write error              Packet number of the failed packet
3    Unrecoverable                    Sequence number
4    Drop on write error, stream      Packet number of the failed packet
     stopped
==== ================================ ===================================

An unrecoverable event waits for space, and its packet is closed in the cycle
in which the queue accepts the event. A packet that ``B`` passes while its
event waits is not closed. Its event is dropped if it has not yet been offered
to the queue and delivered otherwise. A packet closed because a report showed
it present sends no event (section 7.6). Every sequence number reaches
software at most once, and every one that is neither acknowledged nor shown
present reaches it exactly once, unless software writes ``NEXT_SEQ`` while its event waits (section 8.3). A drop event that finds the
queue full, or that meets an unrecoverable event in the same cycle with one
entry free, is lost, counted (``EVENTS_LOST``) and sets the sticky overflow
bit. Drop events never displace unrecoverable events.

10 Requests that meet
=====================

The outcome wherever two requests can meet on one stream, slot, sequence
number or register is given in the table below.

==================================================== ==============================================================
Requests                                             Outcome
==================================================== ==============================================================
Departure grant and slot allocation on one stream    The buffer manager serializes them. Either order is possible. A grant never returns a slot being reclaimed.
Allocation and a read of the slot it would overwrite The allocation waits until the read's last beat returns.
Age release and a registered read of the slot         The slot is released but not reused until the read ends.
Enable write and the first beat of a transfer        A first beat taken at the port before the cycle in which ``pready`` completes the ``CTRL`` write takes the old value, and one taken in that cycle or later takes the new value (section 3.1).
SEGMENT write while the stream is enabled            Refused with ``pslverr``.
SEGMENT write and the first beat of a packet         A first beat taken at the port before the cycle in which ``pready`` completes the write takes the old size, and one taken in that cycle or later takes the new size. The stream is disabled, so the packet belongs to a transfer that began before the disabling write.
Mode commit and a departure grant                    Serialized. The grant uses either the old or the new mode, never a mix. A data grant requested for a path other than path A of the mode it meets answers ``GrantStale``, grants nothing, and the frame is paced again on the new path.
RATE write and a frame of the stream on the wire     The new rate applies from the stream's next departure.
EVENT_HI read and a new event in the same cycle      The read pops the oldest event. The new event is queued behind it.
Two reports in the same cycle                        Port 0 enters the report FIFO first.
Report loss bit and a retransmission in flight       A packet granted but not departed is never re-armed.
Report and a retransmit check of one packet          Serialized per stream in the retransmit scheduler. The check answer applies after the report.
ACK point and a retransmission of a packet below it  The check answers before the ACK point, and the packet returns to idle.
Left-ring answer and a full event queue              The packet stays pending until the queue accepts its event.
Unrecoverable and drop event in one cycle            The unrecoverable event is queued first.
SWQ_POP write and a frame arriving                   The pop removes the oldest frame. A beat of the arriving frame is written only while the frame so far fits in the free space, so a frame that missed one beat stays dropped even when the pop frees space later. A frame that fits is queued behind the others.
NEXT_SEQ write and another operation of the stream   Serialized in the buffer manager. The write is accepted only with the ring empty.
Retransmission departure and a report in one cycle   The report does not see the departure, so it cannot re-arm that retransmission.
Report and a data grant in one cycle                 The report is checked against the next sequence number before the grant.
Base passing a packet whose event is waiting         The packet is not closed. An event already offered is delivered, any other is dropped.
Write error and a drop-oldest allocation that waits  The allocation takes the slot that the write error frees. The failed packet is counted once, as a write error.
Write error of a packet being discarded              The packet is dropped with the others. The head is not set back again and no event is sent.
A response after reset with no outstanding request   Accepted, discarded and counted.
Group timeout and a data grant of the group's slot   Serialized in the buffer manager. A grant first makes the frame a member. A timeout first closes the group, and the grant answers ``GrantWait`` until the parity frames have been sent.
Mode commit and a group's parity frames              The parity frames keep the group's k, r, path and context.
Commit naming a context still in use                 Refused with ``pslverr`` until the other stream's binding ends.
Report of a path and a RATE write                    Serialized in the path rate unit. The write sets ``RATE_NOW``, and a later report's change starts from it.
Retransmit budget check and a data pick on one path  The check counts every data frame that the pick of that cycle or the next can take, so the two never count on the same bytes.
Statistics read and a count of the same counter      The read returns the value before or after the count. A count at least 32 cycles before the read is included.
Read of a high statistics word                       Returns the word latched by the last low-word read, whichever counter it was.
==================================================== ==============================================================

11 Limits
=========

The limits of the block are listed in the table below.

=================================== ===================================================
Item                                Limit
=================================== ===================================================
Streams, paths, ports               128, 32, 2
Segment and payload size            64 to 8,192 bytes in 64-byte units
Slots per ring                      1 to 65,536 (power of two)
Reads outstanding                   16 bursts
Retransmit window                   1,024 packets per stream
Retransmissions awaiting outcome    12 per stream
Report rate                         At least one report every 16 cycles (section 7.3), bursts of 16
Frame rate of one stream            One frame per pick-to-descriptor time of the pacer, which is 44 cycles with reads that answer 26 cycles after their request (``make measure-pacing MEASURE_ARGS="+RATE=20000000 +PACKETS=300 +GAPS"``)
Software receive queue              4,096 bytes in 32-byte units and 128 frames per port
Parity                              k up to 32, r up to 4, 32 contexts per port, so at most 64 groups open at once
Ingest rate                         One beat per cycle until the 8 KB staging buffer fills. Sustained, ``S / (S + 64)`` beats per cycle for segment size ``S``, because each packet adds its descriptor beat to the write channel. Segments of 512 bytes or more
=================================== ===================================================
