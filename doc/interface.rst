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
``rst_n``                  in    1       Asynchronous reset, active low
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

While ``rst_n`` is low every ready and valid output is low, ``irq`` is low
and ``pready`` is high with ``pslverr`` low. No port accepts a transfer while
the logic behind it is in reset. Reset is asserted asynchronously and
released synchronously inside the block (two ``clk`` edges after ``rst_n``
rises). Every port accepts a transfer from the first cycle after that.

A reset clears every ring pointer, so retained packets are lost, and the
sequence numbers of every stream restart at zero. Software must give each
stream a new session number before it enables the stream again.

Egress ports cannot finish a frame cut by a reset, because the reset removes
it. Each egress port therefore sends one beat with ``tlast`` and ``tuser``
set (``tkeep`` of 1) as its first beat after every reset. It ends any frame
that the MAC had open, and the MAC discards it as an aborted frame.

The AXI master may see a write response or read data that belongs to a
request issued before the reset. Any response with no outstanding request is
accepted, discarded and counted (``STRAY_WRITE_RESP`` and
``STRAY_READ_RESP``).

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
once (``INGEST_DISABLED``).

A transfer is cut into packets of the stream's segment size (``SEGMENT``,
a multiple of 64 bytes, at most 8,192 bytes), starting at its first byte. The
last packet ends at ``tlast`` and can be shorter. Packets therefore start on a
beat. The segment size is sampled at the first beat of each packet.

3.2 Packet fields
-----------------

Each packet gets the fields in the table below, which are written to its
descriptor (section 4.2).

================= ==========================================================
Field             Definition
================= ==========================================================
Packet number     The stream's absolute slot number of the packet. It counts
                  every packet of the stream that got a slot since reset,
                  starting at 0.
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
its write response. A response other than OKAY on any burst drops the packet
before commit. It never gets a sequence number, a drop event (``DROP_WRITE``,
section 9.1) carries its packet number, and ``WRITE_ERROR`` counts it. When
the dropped packet's slot is passed, packets of the stream that are retained
below it are released early and counted in ``EARLY_RECLAIM``, because the
retained packets of a stream must carry consecutive sequence numbers. Up
to 8 dropped slots that still have unsent packets before them are
remembered across all streams. A ninth such write error holds the commit of
every stream until a departure or a drop-oldest of its own stream passes one
of them, so it waits for good only on a stream with rate 0 whose ring never
fills.

4.4 Reads
---------

A departure reads the slot in INCR bursts of up to 16 beats that never cross
a 1 KB boundary. The first burst starts at the descriptor and covers at most
``1 + SEGMENT / 64`` beats. The rest of the payload is read once the
descriptor gives the length. Each burst uses an ID with no burst outstanding.
Up to 16 bursts are outstanding. Read data may return in any order between
IDs.

A read response other than OKAY aborts the frame that the burst belongs to
(section 6.5), and ``READ_ERROR`` counts it once per frame.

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

Packets are committed in slot order. A departure grant takes the slot at
send, assigns the stream's next sequence number (starting at 0 after reset,
incremented by one per grant) and moves send. Retained slots therefore carry
consecutive sequence numbers, and the slot of a retained sequence number is
found by subtraction from send.

5.2 Release
-----------

A retained packet is released when the stream's ACK point passes it, or by
age when it has been retained for the stream's retention time ``R``
(``RETENTION``, in timer ticks of ``TICK_DIV`` cycles). Release by age
happens no earlier than ``R`` ticks and no later than ``1.25 R`` ticks after
the packet's first departure, for ``R`` of 16 ticks or more. A released
packet can no longer be sent again.

5.3 Full ring
-------------

When a new packet needs a slot and the ring is full, the oldest retained
packet is released early and its slot reused (``EARLY_RECLAIM``). If no
packet is retained, the stream's overflow policy decides.

* Drop-oldest releases the oldest unsent packet, which never had a sequence
  number. The drop is counted (``DROP_OLDEST``) and reported as a drop event
  with the packet number. If the oldest unsent packet is still being written,
  the new packet waits for its commit.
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

The application header follows the UDP header. Its fields are big-endian, as
in the table below.

======== ====== ==================================================================
Offset   Width  Field
======== ====== ==================================================================
0        4      Type (bits 7:4): 1 data, 2 parity, 3 report
0        4      Flags (bits 3:0): bit 0 retransmission, bit 1 last of group
1        8      Session number of the stream
2        8      Stream
3        8      Path
4        32     Sequence number
8        16     Release distance: sequence number minus release point, saturating
10       16     Group number (zero outside a parity group)
12       8      Index in the group (parity frames k to k+r-1)
13       8      k of the group
14       8      r of the group
15       8      Parity frames: number of data frames sent in the group, else 0
16       16     Payload length in bytes
18       16     Path sequence number
20       64     Sample time
28       32     Departure time, low 32 bits of the time of day
======== ====== ==================================================================

The release point is the stream's window base (section 7.2). The path
sequence number counts the frames of each path, starting at 0 after reset.
Retransmitted frames have flag bit 0 set and zero group fields.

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

Each stream's rate (``RATE``) counts every byte of its frames on the egress
port, from the Ethernet destination address to the end of the payload,
without preamble, FCS or gap. A stream's frames are due at ideal times that
advance from the previous ideal time by the frame length divided by the
rate, so lateness does not accumulate. A stream takes the path A of its mode
and that path's port. A frame may start up to 260 cycles before or after its
ideal time. A new rate applies from the stream's next departure. A stream
whose next ideal time has passed when its next packet commits restarts its
schedule. A stream with rate 0 does not send.

7 Reports
=========

7.1 Report frame
----------------

A receiver report is an Ethernet II frame, optionally tagged, with IPv4 or
IPv6 and a UDP header whose destination port is ``REPORT_PORT``. The UDP
payload is the 64-byte report in the table below (UDP length 72).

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

7.2 Acceptance and effect
-------------------------

A report is accepted when every header is well formed, the IPv4 header
checksum and the UDP checksum are correct, the type and length are as above,
the session number matches the stream and the stream is enabled. Every other
frame goes to the port's software receive queue.

The ACK point of an accepted report is taken only if it is ahead of the
stream's current ACK point and not beyond its next sequence number
(serial-number comparison). The window base is the ACK point moved past any
closed packets directly above it.

8 Registers
===========

8.1 Access
----------

Registers are 32 bits wide at word addresses. Reserved bits read as zero. A
write whose effect passes through another unit (stream mode commit, stream
status read) holds ``pready`` low until it has taken effect. An access
completes with ``pslverr`` and has no effect in the cases of the table below.
Range checks compare the whole 32-bit write data.

================================================ ========================================
Case                                             Access
================================================ ========================================
Unmapped address                                 Read and write
Template window                                  Read (write only in this release)
``pstrb`` other than 4'b1111                     Write to any address
Read-only register                               Write
``SEGMENT`` or ``RING_*`` of an enabled stream   Write
``SEGMENT`` of 0 or over 128                     Write
``RING_SLOTS`` over 16                           Write
``RING_STRIDE`` of 0 or over 4,095               Write
``TICK_DIV`` of 0 or over 65,535                 Write
``MODE`` path or template out of range           Write
``MODE_PARITY`` k, r or context out of range     Write
================================================ ========================================

A path, stream or template beyond the configured number is unmapped. The rule
that ``RING_STRIDE`` must be at least ``1 + SEGMENT / 64`` is not checked,
because it spans two registers.

The interrupt causes in ``INT_STATUS`` are listed in the table below.
``irq`` is high while any cause is set whose ``INT_MASK`` bit is set.

=== ======================== ======== ==================================================
Bit Cause                    Kind     Clear
=== ======================== ======== ==================================================
0   Event queue not empty    Level    Falls when the queue is empty
1   Event lost               Sticky   Write 1 to bit 1
2   DRAM error counted       Sticky   Write 1 to bit 2
=== ======================== ======== ==================================================

8.2 Global registers
--------------------

The global registers are listed in the table below.

========= ================= ====== ========== ===========================================
Address   Name              Access Reset      Function
========= ================= ====== ========== ===========================================
0x00000   ID                RO     0x4A530100 Block identifier and version
0x00004   CONFIG            RO     size       Bits 7:0 streams, 15:8 paths, 23:16 parity contexts per port
0x0000C   CLOCK_ENABLE      RW     0          Per-unit clock-enable override (1 keeps the clock on)
0x00010   INT_STATUS        W1C    0          Interrupt causes
0x00014   INT_MASK          RW     0          1 enables the cause
0x00018   TICK_DIV          RW     64         Timer tick period in cycles (1 to 65,535)
0x0001C   PACER_LEAD        RW     240        Pacing release lead in cycles
0x00020   TOD_LO            RO     0          Time-of-day register, low word (reading it latches TOD_HI)
0x00024   TOD_HI            RO     0          Latched high word
0x00030   EVENT_LO          RO     0          Oldest event: number
0x00034   EVENT_HI          RO     0          Oldest event: bit 31 valid, bits 18:16 kind, bits 6:0 stream. Reading pops it
0x00038   EVENT_STATUS      W1C    0          Bits 15:0 level, bit 31 overflow (sticky)
0x00040   REPORT_PORT       RW     0x4A53     UDP destination port of reports
0x00044   GROUP_TIMEOUT     RW     0          Parity group timeout in ticks
0x00100   COUNT[n]          RO     0          Global counters (table 8.5), at 0x100 + 4n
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
0x30   STATUS            RO     0     Bit 0 enabled
0x34   NEXT_SEQ          RO     0     Next sequence number
0x38   SEND_SLOT         RO     0     Send counter
0x3C   TAIL_SLOT         RO     0     Tail counter
====== ================= ====== ===== ===============================================

A stream mode is written to ``MODE`` and ``MODE_PARITY`` and takes effect
when 1 is written to the commit bit of ``CTRL``. The write completes once the
buffer manager holds the new mode, which changes only between two departure
grants of the stream. Every frame carries the mode it was granted with. The
overflow policy applies from the next slot allocation.

8.4 Path registers and templates
--------------------------------

The registers of path ``p`` are at ``0x01000 + 0x80 * p``, as in the table
below. Offsets from 0x10 are unmapped.

====== ================= ====== ===== ================================================
Offset Name              Access Reset Function
====== ================= ====== ===== ================================================
0x00   PORT              RW     0     Bit 0 egress port of the path
0x04   RATE              RW     0     Token rate in bytes per cycle, 8.24 fixed point
0x08   DEPTH             RW     0     Bucket depth in bytes
0x0C   RETX_FRACTION     RW     0     Retransmit share of the rate, 16-bit fraction of one
====== ================= ====== ===== ================================================

A frame leaves only when its path's bucket holds the stream's maximum frame
(``SEGMENT`` plus the headers of its mode, section 6.1). A path whose
``DEPTH`` is below that never sends, so software must set ``RATE`` and
``DEPTH`` of every path in use. The rate and depth count the same bytes as
the pacing rate (section 6.6).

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
10    EARLY_RECLAIM         Retained packets released early for a new packet or a dropped slot
===== ===================== ================================================

9 Events
========

9.1 Event queue
---------------

Drop and unrecoverable events enter an event queue of 64 entries, which
software reads through ``EVENT_LO`` and ``EVENT_HI``. When the queue is full
a further event is lost, counted (``EVENTS_LOST``) and sets the sticky
overflow bit. The event kinds are 1 drop-oldest, 2 drop on write error and
3 unrecoverable. The number is the packet number for drops and the sequence
number for unrecoverable packets.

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
Enable write and the first beat of a transfer        The enable value before the write applies to that transfer.
SEGMENT write while the stream is enabled            Refused with ``pslverr``.
Mode commit and a departure grant                    Serialized. The grant uses either the old or the new mode, never a mix.
RATE write and a frame of the stream on the wire     The new rate applies from the stream's next departure.
EVENT_HI read and a new event in the same cycle      The read pops the oldest event. The new event is queued behind it.
Two reports in the same cycle                        Port 0 enters the report FIFO first.
A response after reset with no outstanding request   Accepted, discarded and counted.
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
Parity                              k up to 32, r up to 4, 32 contexts per port
Ingest rate                         One beat per cycle until the 2 KB staging buffer fills. Sustained, ``S / (S + 64)`` beats per cycle for segment size ``S``, because each packet adds its descriptor beat to the write channel. Segments of 512 bytes or more
=================================== ===================================================
