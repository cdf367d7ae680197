==========================================
Pacing scheduler and path rate controller
==========================================

1 Design
========

The pacing scheduler (``jsn_pacer``) decides when each stream's next data
frame is granted and on which egress port. Every stream has an ideal time for
its next departure. When the descriptor of a departure returns, the ideal
time advances by the frame length times the stream's reciprocal rate, so the
schedule follows the programmed rate and never the actual departures. A
timing wheel releases each stream a programmable lead before its ideal time
into the ready list of its path. Each port then takes, among the paths bound
to it whose token bucket covers the stream's largest frame, the ready stream
with the earliest ideal time. The path rate controller (``jsn_pathrate``)
keeps the token buckets.

The top level instantiates both units side by side and connects them as in
section 10. The rate law and the two-path split are not built yet, so the
bucket rates come straight from the path ``RATE`` registers and every stream
uses path A of its mode.

The blocks of the scheduler are listed in the table below.

================== ==================== ==============================================
Block              Module               Function
================== ==================== ==============================================
Stream control     ``jsn_pacer``        Configuration, sendable counts, stream states, grants
Reciprocal unit    ``jsn_pacer_recip``  Cycles per byte from ``RATE``, one stream at a time
Ideal-time update  ``jsn_pacer_sched``  Pacing table, departure updates, start decisions
Phase search       ``jsn_pacer_place``  Free place on the wheel for a restarting stream
Timing wheel       ``jsn_pacer_wheel``  Bucket lists and releases
Ready lists        ``jsn_pacer_ready``  One list of released streams per path
Port choice        ``jsn_pacer_port``   Earliest eligible stream per port, fetch-ahead slot
Round-robin pick   ``jsn_pacer_rr``     Pick over a request vector
Path buckets       ``jsn_pathrate``     Token buckets and retransmit shares
================== ==================== ==============================================

2 Rate, reciprocal and ideal time
=================================

2.1 Formats
-----------

The formats are listed in the table below. A frame counts every byte that
appears on the egress port from the Ethernet header to the end of the
payload, which is the payload length plus 74, 78, 94 or 98 bytes for the
four modes of the interface specification (section 6.1).

=============== ========= ===========================================================
Quantity        Format    Definition
=============== ========= ===========================================================
Rate            8.24      ``RATE`` register, bytes per cycle, 0 stops the stream
Reciprocal      24.24     floor(2^48 / ``RATE``), cycles per byte, at most 2^48 - 1
Ideal time      40.24     Cycles; the integer part extends ``time_i.cycle``
Frame length    14 bits   Payload length plus the header bytes of the granted mode
Maximum frame   14 bits   64 x ``SEGMENT`` plus the header bytes of the stream's mode
Release key     24 bits   Integer ideal time modulo 2^24, used to order ready streams
=============== ========= ===========================================================

When the descriptor of departure n returns, the next ideal time is

  I(n+1) = I(n) + F(n) x R

where F(n) is the frame length and R the reciprocal in the pacing table at
that moment. The product has 24 fraction bits like the ideal time, so the sum
is exact and no error accumulates beyond that of R itself.

The 40-bit time is ``time_i.cycle`` extended by an 8-bit count of its wraps
(2^40 cycles is 4.8 hours at 64 MHz). Ideal times are compared modulo 2^40,
which is correct for differences below 2^39 cycles. The longest gap, a
maximum frame of 8,290 bytes at a ``RATE`` of 1, is about 1.39 x 10^11
cycles, below 2^37.1.

2.2 Precision
-------------

The stored reciprocal is below the exact value 1/r by d, where 0 <= d <=
2^-24 cycles per byte. Every ideal interval is therefore short of the exact
interval by d times its bytes, and the mean rate between any two ideal times
is high by the fraction d x r / (1 - d x r), which is below 2^-24 x r for
every rate that matters. The bound is worked out in the table below.

==================================== =============== =============
Rate r                               Bound 2^-24 x r Target
==================================== =============== =============
32 bytes per cycle (port capacity)   0.00019 %       0.01 %
255.99 bytes per cycle (register)    0.0015 %        0.01 %
==================================== =============== =============

A rate measured from departures over N frames adds the change of the
departure offset between the first and the last frame divided by the time T
between them. That term is at most 520 / T with every offset within 260
cycles. For 10,000 frames of 8,290 bytes at 28.6 bytes per cycle (T = 2.9 x
10^6 cycles) the worst case is 0.018 %, although the measured errors in the
tests are below 0.005 % (section 11).

2.3 Reciprocal unit
-------------------

A ``RATE`` write stores the value in a rate RAM (``jsn_ram_1r1w``, 32 bits
per stream) and marks the stream pending. One shared restoring divider takes
pending streams in round-robin order and computes 2^48 / ``RATE`` in 49
steps. With the divider free, the reciprocal reaches the pacing table 52 to
56 cycles after the write. A second write to the same stream before its turn
replaces the first, so the last value written always applies. A result of
zero (``RATE`` 0) leaves the pacing table unchanged and only marks the stream
as stopped.

2.4 Rate changes
----------------

Every ideal-time update that starts after the new reciprocal is in the table
uses it. The interval between the frame on the wire and the stream's next
departure was fixed when that frame's descriptor returned, so a change
written while a frame is on the wire applies from the next departure on. A
descriptor that returns before the reciprocal is in the table still uses the
old one. That is 52 to 56 cycles after the write with the reciprocal unit
free, plus up to 52 cycles for each other stream's write waiting ahead.

A ``RATE`` of 0 parks the stream when it is next released from the wheel or
when its next descriptor returns. A frame already in a ready list still
leaves. A later non-zero ``RATE`` starts the stream again (section 3.3).

3 Timing wheel
==============

3.1 Size and granularity
------------------------

The wheel has ``Cfg.wheel_slots`` buckets of 16 cycles each, as in the table
below. Each bucket holds a singly linked list of streams. The list heads are
in a RAM of ``wheel_slots`` x 7 bits and the links in an entry RAM of one
69-bit entry per stream (next stream, bucket tag, release key, port). Two
occupancy bitmaps of ``wheel_slots`` bits, one per port, are kept in flops
for the phase search.

=============== ===== ============= ============= ===============
Configuration   Slots Granularity   Horizon       Head RAM
=============== ===== ============= ============= ===============
``JsnCfgFull``  1,024 16 cycles     16,384 cycles 1,024 x 7 bits
``JsnCfgSmall``   256 16 cycles      4,096 cycles   256 x 7 bits
=============== ===== ============= ============= ===============

3.2 Insertion and release
-------------------------

A stream is inserted with the release time t = I - ``PACER_LEAD`` (bits 15:0,
reset 240). Its bucket number is t / 16, its slot is the bucket number modulo
the slot count, and the full 36-bit bucket number is kept as its tag. The
wheel detaches the list of bucket b once the current time has reached 16 x b,
so a stream is released between t - 15 cycles and t plus the walk delay.
An insert whose bucket has already been detached is released at once.

A frame released at t can start no earlier than t - 15 plus the latency from
the pick to the first beat on the port (grant, descriptor read and framer,
about 35 cycles with a 400 ns DRAM). The lead must therefore stay below 245
cycles plus that latency to keep every departure within 260 cycles early.
The reset value of 240 meets this for any latency.

One wheel operation issues per cycle, in this priority: an insert from the
ideal-time pipeline, a re-insert from the walker, the detach of the next due
bucket. Inserts are never refused. A detach finds the list head in the head
RAM and hands it to the walker, which reads one entry per cycle. Each entry
whose tag equals the detached bucket is released. An entry whose tag is a
later lap was inserted beyond the horizon and goes back into the same slot.
The next detach waits until the walker is idle. Empty buckets are skipped in
one cycle each, so a wheel that fell behind catches up quickly.

Two wheel operations on one slot in consecutive cycles would read a head
that the RAM has not yet written. The head of the previous cycle's insert is
forwarded in that case.

3.3 Restart and phase placement
-------------------------------

A stream starts when it is idle, has a sendable packet and a non-zero rate.
This happens at its first commit, when it ran out of packets and a new one
commits, after an empty grant, and when a non-zero ``RATE`` follows 0.

If the stream's stored ideal time is still ahead of the current time, the
stream keeps its schedule and is inserted at that time. Otherwise its
schedule restarts: the phase search places the new ideal time where the
wheel shows no other stream of the same port within one frame time, if such
a place exists within one gap of the stream.

The search works in buckets. The frame time f is the stream's maximum frame
divided by 512 bytes (16 cycles at 32 bytes per cycle), rounded to the
nearest bucket and at least 1. A bucket x fits when buckets x - f + 1 to
x + f - 1 hold no stream of the port. Candidates start at the current bucket
plus f, so every stream that could lie within a frame time of a candidate is
still on the wheel, and end at one gap (maximum frame times reciprocal) or at
the horizon. The search reads 8 buckets of the bitmap per cycle and takes
the first fit. If none fits, the first candidate is taken. The new ideal time
is 16 x x + ``PACER_LEAD``, so the first frame is released in bucket x.

Ideal times age so that a stream idle for hours never waits on a stale
schedule. Every stream has a 2-bit age that counts 2^38-cycle boundaries
since its ideal time was last written. At an age of 2 the stored time is
treated as passed.

4 Ready lists and port choice
=============================

4.1 Ready lists
---------------

A released stream is appended to the ready list of its path. Each path keeps
its head, its tail, and the head's release key and maximum frame in flops.
The links are in a node RAM of one entry per stream that holds the next
stream and that stream's key and maximum frame, so taking the head loads the
new head with one read. The head is not offered in the cycle of that read.

The path of a stream is path A of the last mode commit seen on the mode
commit handshake (valid and ready both high), which is the mode the buffer
manager uses for its next grant. The header bytes of the maximum frame come
from the same commits, and ``SEGMENT`` from the configuration bus.

4.2 Port choice
---------------

The two ports are offered a pick in alternate cycles. A pick has two
pipeline stages:

#. The eligible paths of the port are found: a ready head, the path bound to
   the port by its ``PORT`` register, and at least the head's maximum frame
   in the path's bucket. Groups of eight paths are reduced to their earliest
   release key.
#. The group winners are reduced to one path. If the port has no granted
   data frame that has not started, the head is taken, a grant request is
   queued and the port's fetch-ahead slot is marked.

The slot is freed by the port's ``frame_start_i`` pulse or by an empty grant.
A port therefore holds at most one granted data frame that has not started,
plus the one on the wire, and it chooses its next frame when the current one
starts, or as soon as a stream is ready when the port is idle.

Keys compare as signed differences modulo 2^24, and ties go to the lower
path number.

The port choice has a retransmission input per port (``retx_pending_i``),
tied low in this release. When it is high at a pick, the port gives its slot
to the retransmission (``retx_start_o``) unless the earliest eligible data
frame is due within 260 cycles.

4.3 Grants and sendable counts
------------------------------

A grant request carries the stream, the port and ``KindData``. A small queue
keeps the path of every outstanding request, because responses return in
request order. Each stream has a 17-bit count of sendable packets: a
sendable note adds one, a note with ``dropped`` set removes one, and a
``GrantOk`` removes one. ``GrantEmpty`` sets the count to zero, plus a commit
note of the same cycle, because nothing was committed when the buffer
manager looked. The stream is then idle and starts again at its next commit.

The stream states and their events are listed in the table below. Each event
moves a stream out of exactly one state, so the events of one cycle never
meet on a stream.

========= ============================= =====================================
State     Left by                       Next state
========= ============================= =====================================
Idle      Start taken by the pipeline   Start
Start     Keep or placement written     Wheel
Wheel     Release                       Ready, or Idle at ``RATE`` 0
Ready     Pick                          Flight
Flight    Descriptor info               Sched
Flight    ``GrantEmpty``                Idle
Sched     Ideal time written            Wheel, or Idle with no packet or ``RATE`` 0
========= ============================= =====================================

5 Ideal-time pipeline
=====================

The pacing table holds the ideal time and the reciprocal of every stream in
one ``jsn_ram_1r1w`` of 112 bits per stream, written with a bit mask. One
operation issues per cycle, in the priority descriptor, reciprocal, placement
result, start. An operation waits while another one of its stream is in the
pipeline, so a read never overtakes a write of the same stream.

The stages are listed in the table below.

====== =========================================================================
Stage  Work
====== =========================================================================
0      Arbitration and table read
1      Frame length (or maximum frame for a start) times the reciprocal
2      Ideal-time sum, start decision, table write, wheel insert request
====== =========================================================================

The insert request is registered once more in the stream control, which adds
the release time and the port. A start that must be placed goes to the phase
search and comes back as a placement result, which writes the new ideal time.
Only one start is in the pipeline or the search at a time.

6 Path buckets
==============

Each path has a token bucket and a retransmit share, both in flops, with the
formats in the table below. The ``PORT`` bit binds the path to one egress
port.

=============== ============ =================================================
Quantity        Format       Definition
=============== ============ =================================================
Path rate       8.24         Path ``RATE`` register, bytes per cycle
Depth           32 bits      Path ``DEPTH`` register, bytes, for both buckets
Share rate      8.24         Path rate x ``RETX_FRACTION`` / 2^16
Level           signed 34.24 Bytes in the bucket, at most the depth
Tokens          14 bits      Whole bytes of the level, 0 when negative, saturating
=============== ============ =================================================

The buckets are updated lazily. Every operation takes one bucket, multiplies
its rate by the cycles since that bucket's last update (at most 65,535),
adds the product, caps the sum at the depth and then applies its debit. The
operations are, in priority order: a charge, a refund, a retransmit charge
(path bucket, then share), a recomputation of a share rate after a ``RATE``
or ``RETX_FRACTION`` write, and a refresh of the next bucket in turn. The
refreshes fill every idle cycle, so the tokens seen by the pacer are never
above the exact level and trail it by at most one round of refreshes. The
pipeline has three stages (selection and elapsed time, multiply, update), and
the level is read in the stage that writes it.

The pacer charges the path at ``GrantOk`` with the maximum frame of the mode
in the response. When the descriptor returns, it refunds the difference to
the actual frame length. A pick needs the bucket to hold the maximum frame,
and a path is bound to one port whose fetch-ahead slot allows one pick at a
time, so the charge that lands a few cycles after the pick can never be
taken twice. The level then never goes below zero, and the bytes granted on
a path in any window of T cycles stay within ``DEPTH`` plus the path rate
times T. ``DEPTH`` must be at least the largest maximum frame of the path's
streams, or they never leave.

All path registers reset to 0, so no stream leaves until its path has a
``RATE`` and a ``DEPTH``.

7 Reset
=======

Reset clears every stream to idle with a count of zero, a stale ideal time,
a ``RATE`` of 0 and the register reset values, empties the wheel, the ready
lists, the queues and the buckets, and sets the wheel's current bucket to
the time of the first cycle after reset. A configuration write in that first
cycle is taken. The tables in RAM are not cleared, because every entry is
written before it is read.

8 Limits
========

The limits of the unit are listed in the table below.

========================================== =============================================
Item                                       Limit
========================================== =============================================
Frames between pick and descriptor         One per stream, so one frame per stream per
                                           pick-to-descriptor latency (about 45 cycles)
Data frames fetched ahead                  One per port
Frame size that can fill a port            About 1.5 KB and up, because the next frame is
                                           chosen only when the current one starts
Ready order within a path                  Release order. A stream released late joins
                                           the end of its path's list.
Ready keys                                 Ordered correctly while all heads of a port lie
                                           within 2^23 cycles of each other
Path number of a stream                    Below ``Cfg.num_paths``; higher bits are ignored
========================================== =============================================

9 Assertions
============

The concurrent assertions are listed in the table below.

===================== ====================================================================
Module                Checks
===================== ====================================================================
``jsn_pacer``         Grant request stable until taken; response only with a request
                      outstanding, for the requested stream and port; descriptor queue never
                      overflows; descriptor only for a stream in flight; no drop note or
                      grant on a zero count; count never overflows; every state event from
                      its expected state
``jsn_pacer_recip``   Result stable until taken; remainder below the divisor
``jsn_pacer_sched``   No placement request while the search is busy; never two operations
                      of one stream in flight
``jsn_pacer_place``   Request only when idle; frame time at least one bucket and within the
                      wheel
``jsn_pacer_wheel``   No insert before the current bucket is known; detach only with the
                      walker idle; re-inserted entries are ahead of the current bucket
``jsn_pacer_ready``   Pop only of a ready head; push only to a configured path
``jsn_pacer_port``    At most one data frame fetched ahead; a pick always covered by its
                      bucket; no frame start on a port in the cycle of its pick
``jsn_pathrate``      Charge, refund and retransmit queues never overflow; the level never
                      above the depth after an update
===================== ====================================================================

10 Interfaces
=============

10.1 jsn_pacer
--------------

The ports of ``jsn_pacer`` are listed in the table below. It takes ``Cfg``
and the type parameters ``sendable_note_t``, ``mode_commit_t``,
``grant_req_t``, ``grant_rsp_t``, ``desc_info_t`` and ``path_debit_t``, with
the ``jsn_pkg`` types as defaults.

======================== ===== ===================== ==============================================
Port                     Dir   Type                  Function
======================== ===== ===================== ==============================================
``clk``, ``rst_n``       in    1
``time_i``               in    ``time_t``            Cycle counter only
``cfg_wr_valid_i``       in    1                     Configuration bus
``cfg_wr_i``             in    ``cfg_write_t``       ``RATE``, ``SEGMENT``, ``PACER_LEAD``
``sendable_valid_i``     in    1
``sendable_i``           in    ``sendable_note_t``   Commit or drop-oldest of one packet
``mode_commit_valid_i``  in    1                     Observed only
``mode_commit_ready_i``  in    1                     Observed only
``mode_commit_i``        in    ``mode_commit_t``     Path A and header of the stream
``grant_req_valid_o``    out   1
``grant_req_ready_i``    in    1
``grant_req_o``          out   ``grant_req_t``       Stream, port, ``KindData``
``grant_rsp_valid_i``    in    1                     One per request, in order
``grant_rsp_i``          in    ``grant_rsp_t``       ``GrantOk`` or ``GrantEmpty``
``desc_valid_i``         in    1
``desc_i``               in    ``desc_info_t``       Port, kind, stream and payload length
``frame_start_i``        in    ``[num_ports]``       First beat of a frame taken by the MAC
``retx_pending_i``       in    ``[num_ports]``       A retransmission waits for the port, tie low
``retx_start_o``         out   ``[num_ports]``       The port's next frame is the retransmission
``charge_valid_o``       out   1                     Charge at ``GrantOk``
``charge_o``             out   ``path_debit_t``      Path and maximum frame
``refund_valid_o``       out   1                     Refund at the descriptor
``refund_o``             out   ``path_debit_t``      Path and unused bytes of the charge
``path_port_i``          in    ``[num_paths][1]``    ``PORT`` of every path
``path_tokens_i``        in    ``[num_paths][14]``   Whole bytes in every path bucket
``count_o``              out   ``count_pulse_t``     No counters, always zero
======================== ===== ===================== ==============================================

10.2 jsn_pathrate
-----------------

The ports of ``jsn_pathrate`` are listed in the table below.

======================== ===== ===================== ===========================================
Port                     Dir   Type                  Function
======================== ===== ===================== ===========================================
``clk``, ``rst_n``       in    1
``time_i``               in    ``time_t``            Cycle counter
``cfg_wr_valid_i``       in    1                     Configuration bus
``cfg_wr_i``             in    ``cfg_write_t``       ``PORT``, ``RATE``, ``DEPTH``, ``RETX_FRACTION``
``charge_valid_i``       in    1
``charge_i``             in    ``path_debit_t``      Debit of the path bucket
``refund_valid_i``       in    1
``refund_i``             in    ``path_debit_t``      Credit of the path bucket
``retx_charge_valid_i``  in    1                     Tie low until the retransmit scheduler
``retx_charge_i``        in    ``path_debit_t``      Debit of the path bucket and its share
``path_port_o``          out   ``[num_paths][1]``
``path_tokens_o``        out   ``[num_paths][14]``
``retx_tokens_o``        out   ``[num_paths][14]``   Whole bytes in every retransmit share
``count_o``              out   ``count_pulse_t``     No counters, always zero
======================== ===== ===================== ===========================================

10.3 Top-level connection
-------------------------

The top level connects the two units as below, besides the common ports.
``retx_start_o`` and ``retx_tokens_o`` stay open until the retransmit
scheduler exists, and their empty connections need a lint waiver until then.

::

  jsn_pacer    .retx_pending_i ('0)              .retx_start_o   ()
               .charge_valid_o (charge_valid)    .charge_o       (charge)
               .refund_valid_o (refund_valid)    .refund_o       (refund)
               .path_port_i    (path_port)       .path_tokens_i  (path_tokens)
               .count_o        (count_pacer)

  jsn_pathrate .clk (clk) .rst_n (rst_sync_n) .time_i (time_now)
               .cfg_wr_valid_i (cfg_wr_valid)    .cfg_wr_i       (cfg_wr)
               .charge_valid_i (charge_valid)    .charge_i       (charge)
               .refund_valid_i (refund_valid)    .refund_i       (refund)
               .retx_charge_valid_i (1'b0)       .retx_charge_i  ('0)
               .path_port_o    (path_port)       .path_tokens_o  (path_tokens)
               .retx_tokens_o  ()                .count_o        (count_pathrate)

11 Verification
===============

11.1 Testbench
--------------

``dv/pacer/tb_pacer.sv`` instantiates both units with stand-ins for the
buffer manager, the read engine and the framers, and a reference computed
from sections 2 to 4. The stand-ins behave as in the table below.

================ ===================================================================
Stand-in         Behaviour
================ ===================================================================
Buffer manager   Keeps a backlog of committed packets per stream and sends one
                 sendable note per cycle at most. Takes grant requests with random
                 ready and answers in order after 2 to 5 cycles, ``GrantOk`` while a
                 packet is committed.
Read engine      Returns descriptor info 26 to 42 cycles after ``GrantOk``, one per
                 cycle.
Framer           Starts a frame 2 cycles after its descriptor once the previous frame
                 of the port has taken its length at 32 bytes per cycle. Adds 1 to 4
                 cycles of MAC backpressure after 12 % of the frames.
================ ===================================================================

The reference computes every reciprocal as floor(2^48 / ``RATE``) and every
ideal time from the previous one and the frame length of the granted mode.
It checks every ideal time the pipeline writes for a departure, and every
kept schedule, for exact equality. A placed start is the one value taken
from the design. The reference checks that the stream was late, that the new
time lies within one gap and one frame time of the rule in section 3.3, and
counts other streams of the port placed closer than a frame time less two
buckets. Every departure is checked against its ideal slot (260 cycles on
either side), and every stream's mean rate is measured from its departures
over 10,000 frames as the bytes of the first 9,999 over the time from the
first to the last start. Bucket conformance is checked at every grant as
bytes(i..j) <= ``DEPTH`` + path rate x (t(j) - t(i)).

11.2 Tests and results
----------------------

The tests and their results are listed in the table below. Ports are loaded
to 90 % of their capacity for the frame size used. The figures were measured
by ``make test-pacer``, except ``many_long`` by ``make test-pacer-long``, and
each test reports as ``pacer_<test>``.

================== ======= ================================================ ==============================================
Test               Config  Stimulus                                         Result
================== ======= ================================================ ==============================================
``one_stream``     Small   One stream, 8 KB payloads, 28.6 bytes per cycle  Offsets -219 to 0, none beyond 260,
                                                                            rate error 0.00028 %
``eight_streams``  Small   Four streams per port at equal rates, 4 KB,      Offsets -219 to 0, none beyond 260,
                           IPv6 with 802.1Q on port 0, IPv4 on port 1       worst rate error 0.00019 %
``drift``          Small   Four streams per port at 0.31 to 0.19 of the     175 of 104,119 departures beyond 260 (up to
                           port, payloads of 8 KB down to 3 KB              349), worst rate error 0.0031 %. Known issue.
``many_streams``   Full    64 streams, 32 per port on 8 paths, 2 KB,        Offsets -219 to 0, none beyond 260 over
                           equal rates, 1,500 packets per stream            96,040 departures, rate error 0.0010 %
                                                                            (not judged)
``many_mixed``     Full    As ``many_streams`` at 73 % load, rates          Offsets -219 to 44, none beyond 260,
                           spread by up to a fifth                          rate error 0.0042 % (not judged)
``many_long``      Full    As ``many_streams`` over 10,000 packets          Offsets -219 to 0, none beyond 260 over
                                                                            640,021 departures, worst rate error
                                                                            0.00010 %
``rate_change``    Small   ``RATE`` 4 to 9 written 100 cycles into a        New rate from the next departure, 9.0075
                           frame on the wire, a change inside the           bytes per cycle over the next 1,200. ``RATE``
                           descriptor window of a 24 bytes per cycle        0 stops the stream and a new rate restarts
                           stream, a mode change, ``RATE`` 0 and back       it. None beyond 260.
``restart``        Small   Idle longer than a gap, idle shorter than a      7 placements, 2 kept schedules, 1 empty
                           gap, the only packet dropped while its grant     grant, 0 close placements. The stream with
                           is in flight, a stream with a gap of four        a gap of 16,572 cycles made 32 departures.
                           wheel turns                                      None beyond 260.
``bucket``         Small   Two streams asking 20 bytes per cycle of a       Path granted 12.014 bytes per cycle, 96
                           path of 12 and depth 40,000, bursts after        bytes under the bound at worst. Share
                           the bucket fills, a stream on path 1 beside      tokens 16,000, then 11,006. None beyond 260
                           it, a 5,000-byte retransmit charge on a          on path 1.
                           share of a quarter
``reset``          Small   Reset in traffic with grants and descriptors     11.512 bytes per cycle after reset for a
                           in flight, ``RATE`` written in the first         write of 11.5 in the first cycle. None
                           cycle after reset                                beyond 260.
================== ======= ================================================ ==============================================

``many_streams`` and ``many_mixed`` run 1,500 packets per stream to keep the
test within a minute. Their mean rates are printed but not judged, because
the target is defined over 10,000 packets. ``many_long`` runs the 10,000
packets outside CI.

12 Known issues
===============

The known issues of the unit are listed in the table below.

=== ========================================================================================
No. Issue
=== ========================================================================================
1   ``pacer_drift`` fails the 260-cycle bound on 0.17 % of departures. At 90 % load, streams
    of different rates drift into clusters of three or four large frames within a frame
    time. The next frame is chosen when the current one starts, frames are not interrupted,
    and the lead is at most about one frame time, so no order serves such a cluster in time.
    The test stays in the suite as a known failure.
2   Frames shorter than about 1.5 KB cannot fill a port, because the pick-to-descriptor
    latency (about 45 cycles) exceeds their time on the wire and only one frame is fetched
    ahead.
3   A stream has one frame between pick and descriptor, which limits one stream to one frame
    per pick-to-descriptor latency.
4   Ready lists keep release order. A stream released late, for example right after a
    descriptor, can wait behind streams of its path with later ideal times.
5   The retransmission input of the port choice is tied off and not tested, and
    ``frame_start_i`` does not yet tell data frames from retransmissions.
6   The ageing of ideal times over 2^38-cycle boundaries is not tested, because a test would
    need hours of simulated time.
7   A mode commit between a pick and its grant can charge the bucket of the old path while
    the frame carries the new one.
8   The 64-stream case over 10,000 packets runs only in ``make test-pacer-long``.
9   The unit has not been through ``make synth`` or timing.
10  The path state (levels, update times, rates and depths of 64 buckets at full size) and
    the per-stream counts are in flops, several thousand flip-flops in all. A path table in
    RAM with only the token counts in flops would be smaller.
=== ========================================================================================
