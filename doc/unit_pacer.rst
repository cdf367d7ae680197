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
to it whose token bucket covers the stream's largest frame on top of the
path's frames still on their way to the port, the ready stream whose ideal
time plus the wire time of its largest frame is earliest, and fetches it
ahead as long as the frames it holds fit in its 8 KB data buffer. The bucket is charged when the frame departs. Every grant request carries the frame's
deadline, which the framer uses to order retransmissions against data frames.
The path rate controller (``jsn_pathrate``) keeps the token buckets.

Parity frames take the stream's pacing slots like data frames. When the
buffer manager closes a parity group, the stream owes the group's parity
frames, and the scheduler sends them at its next slots ahead of new data
(section 4.5). A two-path stream sends each data frame on path A or path B of
its mode from the sign of a per-stream accumulator (section 4.6).

The top level instantiates both units side by side and connects them as in
section 11.

The blocks of the scheduler are listed in the table below.

================== ==================== ==============================================
Block              Module               Function
================== ==================== ==============================================
Stream control     ``jsn_pacer``        Configuration, releases, grants
Mode table         ``jsn_pacer_mode``   Committed mode per stream
Sendable counts    ``jsn_pacer_count``  Sendable packets per stream
Stream states      ``jsn_pacer_state``  Scheduling state, age and next frame per stream
Reciprocal unit    ``jsn_pacer_recip``  Cycles per byte from ``RATE``, one stream at a time
Ideal-time update  ``jsn_pacer_sched``  Pacing table, departure updates, start decisions
Phase search       ``jsn_pacer_place``  Free place on the wheel for a restarting stream
Timing wheel       ``jsn_pacer_wheel``  Bucket lists and releases
Ready lists        ``jsn_pacer_ready``  One list of released streams per path
Port choice        ``jsn_pacer_port``   Earliest eligible stream per port, deadline
Fetch-ahead        ``jsn_pacer_fetch``  Port budgets, granted frames, path reservations, charges
Parity groups      ``jsn_pacer_parity`` Owed parity frames, slot waits, corrections
Two-path split     ``jsn_pacer_split``  Split accumulator per stream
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
Maximum frame   14 bits   64 x segment bound plus the header bytes of the stream's mode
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
tests are below 0.005 % (section 12).

2.3 Reciprocal unit
-------------------

A ``RATE`` write stores the value in a rate RAM (``jsn_ram_1r1w``, 32 bits
per stream) and marks the stream pending. One shared restoring divider takes
pending streams in round-robin order and computes 2^48 / ``RATE`` in 49
steps. With the divider free, the reciprocal reaches the pacing table 52 to
56 cycles after the write. A second write to the same stream before its turn
replaces the first, so the last value written always applies. A ``RATE``
of 0 writes a reciprocal of 0 into the pacing table and marks the stream as
stopped.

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
when its next descriptor returns, unless it owes parity frames. A frame
already in a ready list still leaves. A later non-zero ``RATE`` starts the
stream again (section 3.3).

A stopped stream that owes parity frames keeps running for them. It starts
from idle when a group closes, its releases carry the parity frames in index
order, and it parks once nothing is owed. Its reciprocal of 0 leaves the
ideal time unchanged by every update, so each parity frame is released as
soon as the previous one has been granted and waits in the ready list only
for its path's bucket. The first parity frame after a start is placed as in
section 3.3 with a gap of 0, at most one frame time ahead.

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
An insert whose bucket has already been detached is released at once. For
an empty wheel this is decided when the stream control registers the
insert, against the cycle counter plus one, which is the counter of the
cycle in which the wheel takes it. A bucket is due while the bucket of the
cycle counter differs from the last bucket detached, because the current
bucket is never more than one past the counter's (except in the cycle of
known issue 21).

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

A wheel that holds no stream, with no operation and no walk in progress,
has detached every bucket up to the current one. Its current bucket is then
taken from the cycle counter as the next bucket after the current time, and
the first insert into the empty wheel stores it. The position is therefore
right after any time with the clock stopped (section 8).

Two wheel operations on one slot in consecutive cycles would read a head
that the RAM has not yet written. The head of the previous cycle's insert is
forwarded in that case.

3.3 Restart and phase placement
-------------------------------

A stream starts when it is idle and has a sendable packet and a non-zero
rate, or owes parity frames.
This happens at its first commit, when it ran out of packets and a new one
commits, after an empty or stale grant, and when a non-zero ``RATE`` follows
0.

If the stream's stored ideal time is still ahead of the current time, the
stream keeps its schedule and is inserted at that time. Otherwise its
schedule restarts: the phase search places the new ideal time where the
wheel shows no other stream of the same port within one frame time, if such
a place exists within one gap of the stream.

The search works in buckets. The frame time f is the stream's maximum frame
divided by 512 bytes (16 cycles at 32 bytes per cycle), rounded to the
nearest bucket and at least 1, plus 7 buckets when the maximum frame exceeds
4,194 bytes (half the data buffer plus the largest headers). The read engine
presents a data frame only once its whole payload has returned, and such a
payload can be read in full only as the frame ahead leaves the buffer, so
two such frames start about 340 cycles apart on a port instead of 259. An
8,266-byte frame has f = 23 buckets (368 cycles). A bucket x fits when buckets x - f + 1 to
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

A released stream whose finish key (section 4.2) is earlier than the head's
is pushed in front of the head instead, and its node takes the old head's
stream, key and maximum frame. This is not done while the head is loading or
is taken in the same cycle. Behind the head the list keeps release order,
because finding a place further down would need a walk of the links. A port
whose pick pipeline holds the old head sees the new head in its second stage
and picks nothing in that turn.

The kind, slot and path of a released stream's next frame are decided at its
release (sections 4.5 and 4.6), and the stream joins the ready list of that
path. The mode is the one of the last mode commit seen on the mode commit
handshake (valid and ready both high), which is the mode the buffer manager
uses for its next grant. The header bytes of the maximum frame come from the
same commits. The segment bound comes from the buffer manager
(``seg_bound_i``), which keeps it at least as large as every packet of the
stream that a data or parity frame can still carry, so a frame whose
``SEGMENT`` was lowered after its packet was cut is still covered. A parity
frame is listed with its maximum frame plus 16 bytes.

4.2 Port choice
---------------

The two ports are offered a pick in alternate cycles. A pick has two
pipeline stages:

#. The eligible paths of the port are found: a ready head, the path bound to
   the port by its ``PORT`` register, and a bucket that holds the head's
   maximum frame on top of the bytes reserved on the path (section 6.3).
   Each head gets a finish key, its release key plus its maximum frame in
   cycles of 32 bytes. Groups of eight paths are reduced to their earliest
   finish key.
#. The group winners are reduced to one path. If the winner fits the port's
   fetch-ahead budget (section 4.4), the head is taken, a grant request is
   queued and the budget is charged.

The finish key is the latest end of the frame that the 260-cycle bound
allows, less 260. Frames are never interrupted, and an order on the ideal
time alone lets a long frame go ahead of shorter frames due a few cycles
later, which can then start beyond the bound. The order applies to the
heads of the ready lists, and within a list only between a new stream and
the head (section 4.1).

Keys compare as signed differences modulo 2^24, and ties go to the lower
path number. An earliest frame that does not fit waits, and no smaller frame
passes it, because frames leave the port in the order they are granted.

The deadline of a grant request is the low 32 bits of the frame's ideal time
plus 260 cycles, in units of ``time_i.cycle``. It is formed from the finish
key less the frame cycles and from the cycle counter of the cycle before the
pick, which stage 1 registers with the group winners. This gives the exact
value while the ideal time is within 2^23 cycles of the pick.

4.3 Grants and sendable counts
------------------------------

A grant request carries the stream, the port, the kind (``KindData`` or
``KindParity``), the picked path, the slot and the deadline. A queue of four
entries keeps the pick of every outstanding request (stream, port, path,
kind, slot and reserved bytes), because responses return in request order.
Each stream has a 17-bit count of sendable packets: a sendable note adds one,
a note with ``dropped`` set removes one, and a ``GrantOk`` of a data frame
removes one. ``GrantEmpty`` of a data frame sets the count to zero, plus a
commit note of the same cycle, because nothing was committed when the buffer
manager looked. The stream is then idle and starts again at its next commit.
Parity answers leave the count as it is. A stream starts when it has a
sendable packet or owes parity frames.

The buffer manager answers ``GrantStale`` when a mode commit has moved path A
of the stream away from the picked path since the pick. Nothing was granted,
so the count is kept. The pick's fetch-ahead bytes and its path reservation
are removed at once, as for ``GrantEmpty``. The stream becomes idle with its count
unchanged, starts again at once (section 3.3) and is released onto the ready
list of the path of its new mode, where it waits until that path's bucket
covers it.

The stream states and their events are listed in the table below. Each event
moves a stream out of exactly one state, so the events of one cycle never
meet on a stream.

========= ========================================= ==========================================
State     Left by                                   Next state
========= ========================================= ==========================================
Idle      Start taken by the pipeline               Start
Start     Keep or placement written                 Wheel
Wheel     Release                                   Ready, Hold for a waiting slot, or Idle at
                                                    ``RATE`` 0 with no parity frame owed
Ready     Pick                                      Flight
Flight    Descriptor info of a data frame           Sched
Flight    ``GrantOk`` of a parity frame             Sched
Flight    ``GrantWait``                             Sched (requeue)
Flight    ``GrantEmpty`` or ``GrantStale``          Idle
Sched     Ideal time written or requeue issued      Wheel, or Idle with nothing to send. At
                                                    ``RATE`` 0 only owed parity frames count.
Hold      Correction of the held slot's parity done Wheel, or Idle with nothing to send
========= ========================================= ==========================================

A stream therefore has one frame between its pick and its descriptor (or
its parity grant), and may have more frames fetched ahead after their
descriptors.

4.4 Fetch-ahead budget
----------------------

Each port may hold granted data frames that have not started, up to the
bytes of its data buffer (``Cfg.egress_buf_beats`` x 64, 8,192 bytes) and up
to 7 frames, one fewer than the 8 data frames the read engine holds per port,
because the frame on the wire keeps its entry in the read engine until its last beat. A frame counts from its pick to its first beat, as in the table
below. A port with nothing counted takes one frame of any size, because a
maximum frame of 8 KB of payload and its headers is longer than the buffer.

================== ======================================================
Event              Bytes counted for the frame
================== ======================================================
Pick               Maximum frame of the mode the ready list holds, plus
                   16 for a parity frame
``GrantOk``        Maximum frame of the granted mode, plus 16 for a
                   parity frame
``GrantEmpty``     None, and the frame no longer counts
``GrantStale``     None, and the frame no longer counts
``GrantWait``      None, and the frame no longer counts
Descriptor info    Frame length (payload length plus the granted headers)
Departure          None, and the frame no longer counts
================== ======================================================

Granted frames are kept per port in grant order, which is the order in which
they leave. A descriptor of kind ``KindData`` updates the one frame of its
stream that has no descriptor yet, so descriptors may return in any order. A
parity frame has no descriptor and keeps its grant bytes until it departs. A departure of either kind (``depart_valid_i`` with
``depart_i``) removes the oldest frame of its port. Descriptors and
departures of kind ``KindRetx`` or ``KindProbe`` are ignored, because a
retransmission or a probe starts without a pick and uses the port's
retransmit area. The order between a retransmission and the next data frame
is decided in the framer from the data frame's deadline.

A port also waits with its next pick until the frames counted and the rest
of the frame on its wire hold it for at most ``PickAhead`` cycles (192, in
``jsn_pacer_pkg``). Each frame counts its bytes divided by 32, and the frame
on the wire counts from its departure to its end, taken as its length
divided by 32 rounded up. The end is kept as a cycle count and compared with
``time_i.cycle``, so no clock edge is needed while the frame leaves. A later
pick sees the streams released in the meantime. A port that picked its
next frame when the frame ahead started saw only the streams released by
then, and a shorter frame due a few cycles after a long one waited behind
it. The 192 cycles cover the time from a pick to a 2 KB frame ready to
start in the read engine, which presents a data frame once its whole
payload has returned (``unit_dram_rd.rst`` section 7.1). A longer frame
waits for buffer space as the frame ahead leaves in any case.

4.5 Parity frames
-----------------

A group close (``group_close_valid_i`` with ``group_close_i``) sets the owed
count of its stream and slot to the group's ``count`` and keeps the group's
path. The path stays with the group whatever later commits do to the mode.
At each release the next frame is chosen as follows:

#. A parity frame of slot A if slot A owes frames, else of slot B if slot B
   owes frames. The frame goes to the ready list of the group's path with
   the maximum frame plus 16 bytes.
#. Otherwise a data frame on the slot of section 4.6 (slot A for a
   single-path stream). If that slot waits for a parity done, the stream is
   held and joins no list.

A ``GrantOk`` of a parity frame takes one from the owed count and advances
the ideal time as a frame of P bytes, where P is the maximum frame of the
granted mode plus 16. The stream then goes back to the wheel without a
descriptor, because the read engine sends none for a parity frame. After the
``GrantOk`` of the last owed frame the slot waits until ``parity_done_i`` of
its stream and slot arrives on the group's port. A held stream is requeued at
its unchanged ideal time when the correction of that parity done passes the
ideal-time pipeline. The time has passed by then, so the wheel releases the
stream at once.

A data grant answered ``GrantWait`` met a group that the buffer manager
closed after the release (a timeout or a commit). Nothing was granted. The
stream is requeued at its unchanged ideal time, sends the parity frames that
the close has made owed, and then holds its data frame until the parity done.
A ``GrantEmpty`` of a parity frame clears the owed count of the slot and
leaves the stream idle. ``GrantStale`` and ``GrantWait`` are never expected
for a parity frame.

Each port keeps a queue of ten group records (stream, slot and P), written
at the ``GrantOk`` of a group's last parity frame. A port sends its groups'
parity frames in grant order, so a parity done always belongs to the oldest
record of its port. At the parity done, the bytes paced in excess of the
true length L are C = ``count`` x max(P - L, 0). A correction operation adds
C to the stream's correction field in the pacing table (section 5). The path
bucket needs no such correction, because each parity frame is charged its
own length at its departure (section 6.2).

Each later ideal-time update of the stream (descriptor or parity grant) of
F bytes takes back min(correction, F - 64) bytes and advances the ideal time
by the rest, so an update always advances by at least 64 bytes. The ideal
time therefore never moves back, and the bytes are taken back within the
frames that follow a group, because every frame is longer than 64 bytes. The
correction is exact with the reciprocal in the pacing table at those updates.
A ``RATE`` write between the parity grants and those updates applies the new
reciprocal to the bytes taken back. A parity frame is never longer than P,
because the segment bound covers every member of a group until its parity
frames have been sent. A placement clears the correction field.

4.6 Two-path split
------------------

Each stream has a signed 49-bit accumulator D in byte x 8.24 rate units,
kept in a ``jsn_ram_1r1w`` of one word per stream, with its sign (D above
zero) in flops. When the descriptor of a data frame of a stream that is
two-path at that moment returns, D grows by the frame length (headers
included) times ``path_rate_i`` of path B if the frame was granted on slot
A, and shrinks by the length times ``path_rate_i`` of path A if the frame
was on slot B. The paths are those of the stream's current mode, and the
result saturates at plus and minus 2^47. At its release the stream's next
data frame takes slot B while D is above zero, and slot A otherwise. Parity
frames, retransmissions and probes leave D unchanged.

The update has two stages after the descriptor cycle, in which D is read and
the multiplier inputs are loaded. Stage 1 forms the 46-bit product of the
14-bit length and the 32-bit rate between two registers. The multiply of the
pacing table, 14 by 48 bits, has 3.8 ns of slack in the last synthesis run
(``doc/synthesis.rst``), so the smaller product is given one cycle and is not
split further. This unit has not been synthesized with it. Stage 2 adds or
subtracts, saturates and writes D and its sign. A stream is released only
after its descriptor has passed the ideal-time pipeline, which takes longer
than the update, so every release sees the update of its previous frame. An
assertion checks this.

A taken mode commit (``mode_commit_valid_i`` and ``mode_commit_ready_i``)
zeroes D through a per-stream flag. An update in flight at the commit lands
on zero, and a commit in the cycle of the write wins over the write. Every
update moves D towards the other sign, so D stays within one product
(below 2^46), and the saturation is never reached in normal operation.

A data grant on slot B answered ``GrantStale`` met a commit that changed
path B or left two-path mode. The stream restarts as after a stale path A
(section 4.3) and takes the slot and path of its new mode at its next
release.

5 Ideal-time pipeline
=====================

The pacing table holds the ideal time, the reciprocal and the 18-bit
correction of every stream in one ``jsn_ram_1r1w`` of 130 bits per stream,
written with a bit mask. One operation issues per cycle, in the priority
descriptor, parity advance or requeue, correction, reciprocal, placement
result, start. An operation waits while another one of its stream is in the
pipeline, so a read never overtakes a write of the same stream. The updates
are those of data frames at their descriptor and of parity frames at their
grant. A requeue reads the ideal time and writes nothing. A correction adds
its bytes to the correction field.

The stages are listed in the table below.

====== =========================================================================
Stage  Work
====== =========================================================================
0      Arbitration and table read
1      Bytes taken back from the correction, table output register
2      Frame length (or maximum frame for a start) times the reciprocal
3      Ideal-time sum, start decision, table write, wheel insert request
====== =========================================================================

The multiplier inputs are registers that load only with a valid operation,
so they hold still while the pipeline is idle.

The insert request is registered once more in the stream control, which adds
the release time and the port. A start that must be placed goes to the phase
search and comes back as a placement result, which writes the new ideal time.
Only one start is in the pipeline or the search at a time.

6 Path buckets
==============

6.1 Buckets
-----------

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
Tokens          17 bits      Whole bytes of the level, 0 when negative, saturating
=============== ============ =================================================

The buckets are updated lazily. Every operation takes one bucket, multiplies
its rate by the cycles since that bucket's last update (at most 65,535),
adds the product, caps the sum at the depth and then applies its debit. The
operations are, in priority order: a charge, the path charge of a departed
retransmission or probe, a share charge of a granted one, a recomputation
of a share rate after a ``RATE`` or ``RETX_FRACTION`` write, and a refresh
of the next bucket in turn. The refreshes fill idle cycles, so the tokens
seen by the pacer trail the exact level by at most one round of refreshes,
and by one more cycle because they are registered in ``jsn_pathrate``. A
full bucket is not refreshed, because its next operation caps the refill at
the depth whatever the elapsed time. A ``DEPTH`` write clears the full mark of
both buckets of its path.

The pipeline has four stages, as in the table below. Operations on one
bucket in consecutive cycles see each other's result through a forward from
stage 4 into the level register of stage 3.

====== =========================================================================
Stage  Work
====== =========================================================================
1      Selection, elapsed cycles, ``last`` update
2      Rate times elapsed cycles, ceiling and debit
3      Level select of the 64 buckets into a register, or the forwarded level
4      Refill, cap, debit or credit, level write
====== =========================================================================

A charge reaches the tokens six cycles after the pacer sends it. The
buckets fill at ``RATE_NOW``, which the rate law sets (``unit_pathrate.rst``).

6.2 Charges
-----------

The pacer charges a data or parity frame to its path when the frame departs
(``depart_valid_i`` of its port with ``depart_i`` of kind ``KindData`` or
``KindParity``). The charge is the frame length that its headers give,
which the framer sends with the departure (``depart_i.bytes``). For a data
frame this equals the length from its descriptor, which ``a_data_charge``
checks. A parity frame is charged its own length, at most P. An aborted
frame departs like any other and is charged its length, and a parity frame
of a poisoned group is charged its headers plus the 16 bytes of payload
they give. Both ports may depart in one cycle, so each port keeps its last
departure in a register and a round-robin pick sends one charge per cycle.
A charge leaves the pacer one or two cycles after its departure. Grant
answers charge nothing, and the pacer never credits a path.

The retransmit scheduler charges the share once for every granted
retransmission or probe (``retx_charge_valid_i``), at the grant. Its path
charge follows at the departure (section 6.4).

6.3 Reservations
----------------

Every picked frame reserves bytes against its path until its charge shows in
the tokens, as in the table below. A pick needs the tokens to cover all
reservations of the path plus the head's maximum frame.

================== ======================================================
Event              Bytes reserved for the frame
================== ======================================================
Pick               Maximum frame of the mode the ready list holds
``GrantOk``        Maximum frame of the granted mode
``GrantEmpty``     None
``GrantStale``     None
``GrantWait``      None
Descriptor info    Frame length (data frames)
Departure          Frame length, or P for a parity frame, until 8 cycles
                   after the charge is sent, whatever the charge
================== ======================================================

The charge takes six cycles to reach the tokens, so the reservation is held
two cycles longer than needed (``ChargeDelay``). The tokens exceed the level
only by charges that are still reserved, and the reservations cover every
frame between pick and charge, so the level before every data or parity
charge holds the frame. The bytes of data and parity frames leaving a path
in any window of W cycles are therefore at most ``DEPTH`` plus the path rate
times W, with an error of one cycle of the path rate for the wait of a charge
behind the other port. A mode commit that moves a stream to another path
between its pick and its grant is answered ``GrantStale``, and the frame is
picked again against the bucket of the new path.

Retransmissions and probes are held in ``jsn_pathrate`` instead (section
6.4). The tokens that the pacer sees already lack their bytes, and the
retransmit scheduler compares its budget with ``retx_path_tokens_o``, the
tokens less the reservations, less a pick of the cycle and less every head
that the cycle's port turn may pick in the next one. A check and a pick
therefore never count on the same bytes, whichever cycle each falls in, and
the bound holds for frames of every kind.

6.4 Retransmit holds
--------------------

The retransmit scheduler sends a claim in the cycle after it compares the
budget of a retransmission (when the engine takes the selection) or of a
probe, with the path and the maximum frame or probe length. ``jsn_pathrate``
keeps one hold per port, because the scheduler has at most one frame per
port from its check to its departure. The stages of a hold are given in the
table below.

=================== ================================================================
Event               Effect
=================== ================================================================
Claim               Subtracted from the path's tokens in its own cycle and held from
                    the next
Release             A selection that finds no packet or a non-OK answer ends the hold
Grant               ``retx_charge_valid_i`` charges the share. The hold stays.
Departure           The first beat of a retransmission or probe on the port turns the
                    hold into a debit of the path bucket, still subtracted from the
                    tokens
Debit written       The path bucket is charged, and the bytes leave the holds in the
                    same cycle
=================== ================================================================

The retransmission's actual length is not known to the unit, so the path is
charged the maximum frame. ``a_hold_single``, ``a_hold_release`` and
``a_hold_departure`` check the order of these events.

6.5 Depth
---------

``DEPTH`` must cover the frames a path holds between pick and departure.
A path whose ``DEPTH`` is below the largest maximum frame of its streams
never sends. With ``DEPTH`` below twice that frame, a frame is picked only
after the previous frame of the path has been charged. Software must set
``DEPTH`` to at least the largest maximum frame of the path's streams plus
8,192 bytes (the port's fetch-ahead budget), so that the bucket never holds
back a frame the port would fetch. Twice the maximum frame is enough for the
rate but not for the pacing bound: ``many_reads`` run with ``+DEPTH=4292``
(twice its 2,146-byte frame) kept its rates and had 16,540 of 96,017
departures beyond 260 cycles (up to 634), and 0 with ``+DEPTH=10338``.

The tokens saturate at 131,071 bytes (``TokenW``), above the largest
reservation of a path (65,535 bytes) plus a maximum frame, so the pick and
the retransmit check see every byte that the rule needs at any ``DEPTH``.
The remainder given to the retransmit scheduler is cut to 16,383 bytes,
which is above every maximum frame.

All path registers reset to 0, so no stream leaves until its path has a
``RATE`` and a ``DEPTH``.

7 Reset
=======

Reset clears every stream to idle with a count of zero, a stale ideal time,
a ``RATE`` of 0 and the register reset values, and empties the wheel, the
ready lists, the queues and the buckets. The empty wheel takes its position
from the cycle counter (section 3.2). A configuration write in the first
cycle after reset is taken. The tables in RAM are not cleared, because every
entry is written before it is read.

8 Clock gating
==============

The scheduler runs on its own gated clock (gate 3), which ``active_o``
requests. The output is combinational from the inputs and the flops of the
unit, and it is high in every cycle in which a flop or a RAM of the unit can
change. It is the OR of the terms in the table below.

================= ===========================================================================
Group             Terms
================= ===========================================================================
Inputs            Configuration write, sendable note, mode commit, grant response, group
                  close, descriptor, departure and parity done valids
Time              Bit 31 of ``time_i.cycle`` differing from its last sampled value, and the
                  cycle at which the ideal times age (section 3.3)
Streams           A stream that can start (idle, with a sendable packet or parity owed, and a
                  non-zero rate)
Pipelines         Reciprocal unit busy or a rate pending, descriptor and event queues not
                  empty, ideal-time stages, phase search, wheel insert register, split stages
Wheel             A bucket due for detach, a head write in flight or just written, the walker
                  busy
Ready lists       A head load from the node RAM
Port choice       A ready head whose bucket covers it after the path's reservations, or a
                  group winner waiting in stage 1
Grants            A request queued for the buffer manager, a request waiting for its response
Fetch-ahead       A departure charge waiting, a reservation still to be released
Parity            A parity done queued, a correction in progress
================= ===========================================================================

A stream on the wheel, held on its slot, waiting for a descriptor or for
its parity done needs no edge, because the cycle counter, the descriptor or
the parity done opens the gate. A wheel with streams in future buckets is
clocked once per bucket of 16 cycles, in the cycle in which the next bucket
becomes due. A ready head that its bucket does not cover waits with the
clock stopped until the tokens from ``jsn_pathrate`` cover it.

Every value that the unit measures against the cycle counter (ideal times,
deadlines, due buckets) is formed from ``time_i.cycle`` in the cycle of
use or, for the deadline and for an insert into an empty wheel, from a
register loaded in the cycle before. Such a register is used only in the
cycle right after a clock edge loaded it, which is always the next cycle
of the counter. Apart from these, only the wrap detector's copy of bit 31
and the wire ends of the fetch-ahead hold values taken from it. The wrap
detector of the 40-bit time is kept up to date by the first term of the time group. The wheel's current
bucket is kept up to date by the due detaches while the wheel holds a
stream, and is taken from the cycle counter while it is empty (section
3.2). The port turn of section 4.2 advances only in clocked cycles, which
changes the order of the two ports' offers but no rule.

The RAMs are enabled only by a rate write, a divider load, a pipeline
operation, a wheel operation, a ready-list push or pop and a split update,
so none is enabled while ``active_o`` is low. A block whose streams are
enabled but have nothing to send holds no stream on the wheel or in a ready
list, and ``active_o`` is then low. The testbench clocks the unit through
``jsn_clock_gate`` enabled by ``active_o`` alone (section 12).

9 Limits
========

The limits of the unit are listed in the table below.

========================================== =============================================
Item                                       Limit
========================================== =============================================
Frames between pick and descriptor         One per stream, so one frame per stream per
                                           pick-to-descriptor latency (44 cycles with
                                           26-cycle reads, interface section 11)
Data frames fetched ahead                  8,192 bytes and 7 frames per port, or one
                                           frame of any size
Ready order within a path                  Release order behind the head. A stream
                                           released late goes in front of the head
                                           when its finish key is earlier, and
                                           otherwise joins the end of the list.
Ready keys and deadlines                   Correct while all heads of a port lie within
                                           2^23 cycles of each other and of the pick
Path number of a stream                    Below ``Cfg.num_paths``; higher bits are ignored
========================================== =============================================

The per-stream state kept in flops is listed in the table below for the
full-size configuration (128 streams). No array exceeds 4,096 bits, the size
above which a RAM maps to SRAM macros, so each stays in flops. Most of them
are also read for two or more streams in one cycle (the count for a note and
a response, the state for a release, a pick and a response), which a
one-read RAM could not serve. The pacing table, the wheel's heads and
entries, the ready-list links, the rates and the split accumulators are in
``jsn_ram_1r1w``.

=============================== ==================== ===========
Array                           Module               Bits
=============================== ==================== ===========
Sendable counts                 ``jsn_pacer_count``  2,176
Group paths (two slots)         ``jsn_pacer_parity`` 1,280
Owed parity counts (two slots)  ``jsn_pacer_parity`` 768
Path A and path B               ``jsn_pacer_mode``   640 each
States                          ``jsn_pacer_state``  384
Ages                            ``jsn_pacer_state``  256
One-bit flags (14 vectors)      Several              128 each
=============================== ==================== ===========

10 Assertions
=============

The concurrent assertions are listed in the table below.

===================== ====================================================================
Module                Checks
===================== ====================================================================
``jsn_pacer``         Grant request stable until taken; response only with a request
                      outstanding, for the requested stream and port; a ``GrantOk`` only on
                      the picked path and of the requested kind; no other status on a data
                      grant and no wait or stale answer on a parity grant; descriptor and
                      event queues never overflow; descriptor only for a stream in flight; no
                      drop note or data grant on a zero count; count never overflows; no
                      release with a split update in flight; no hold with parity owed; every
                      state event from its expected state; ``active_o`` high with any input
                      valid and with any rate write, update, insert, push or pick; an
                      insert's precomputed release equal to the counter's, outside the
                      cycle after a wrap
``jsn_pacer_recip``   Result stable until taken; remainder below the divisor; rate RAM read
                      only while busy
``jsn_pacer_sched``   No placement request while the search is busy; never two operations
                      of one stream in flight; the correction field never saturates; table
                      enabled only with an operation
``jsn_pacer_parity``  A close only on a slot with nothing owed or waiting; a parity grant
                      only with frames owed; every parity done matches its port's oldest
                      group record and a waiting slot; record and done queues never overflow
``jsn_pacer_split``   One update of a stream in flight at a time; the accumulator within
                      plus and minus 2^47
``jsn_pacer_place``   Request only when idle; frame time at least one bucket and within the
                      wheel
``jsn_pacer_wheel``   Detach only with the walker idle; re-inserted entries are ahead of the
                      current bucket; RAMs enabled only while busy or with an insert; the
                      current bucket at most one past the counter's
``jsn_pacer_ready``   Pop only of a ready head; push only to a configured path
``jsn_pacer_port``    A pick within the fetch-ahead budget and covered by its bucket after
                      the path's reservations; picked head unchanged; the deadline equal to
                      the one from the counter of the pick
``jsn_pacer_fetch``   Every data descriptor matches exactly one granted frame;
                      every data or parity departure is the port's oldest described frame
                      of that stream; no grant or pick beyond 7 frames; bytes in range;
                      no departure charge lost before it is sent; a data frame's
                      departure length equals its descriptor length
``jsn_pathrate``      Charge and retransmit queues never overflow; the level never
                      above the depth after an update
===================== ====================================================================

11 Interfaces
=============

11.1 jsn_pacer
--------------

The ports of ``jsn_pacer`` are listed in the table below. It takes ``Cfg``
and the type parameters ``sendable_note_t``, ``mode_commit_t``,
``grant_req_t``, ``grant_rsp_t``, ``desc_info_t``, ``depart_t``,
``path_debit_t``, ``group_close_t`` and ``parity_done_t``, with the
``jsn_pkg`` types as defaults.

======================== ===== ===================== ==============================================
Port                     Dir   Type                  Function
======================== ===== ===================== ==============================================
``clk``, ``rst_n``       in    1
``time_i``               in    ``time_t``            Cycle counter only
``cfg_wr_valid_i``       in    1                     Configuration bus
``cfg_wr_i``             in    ``cfg_write_t``       ``RATE``, ``PACER_LEAD``
``seg_bound_i``          in    8 bits x streams      Segment bound of every stream, from the buffer manager
``sendable_valid_i``     in    1
``sendable_i``           in    ``sendable_note_t``   Commit or drop-oldest of one packet
``mode_commit_valid_i``  in    1                     Observed only
``mode_commit_ready_i``  in    1                     Observed only, high only for a commit taken
``mode_commit_i``        in    ``mode_commit_t``     Paths, two-path bit and header of the stream
``grant_req_valid_o``    out   1
``grant_req_ready_i``    in    1
``grant_req_o``          out   ``grant_req_t``       Stream, port, kind, path, slot, deadline
``grant_rsp_valid_i``    in    1                     One per request, in order
``grant_rsp_i``          in    ``grant_rsp_t``       ``GrantOk``, ``GrantEmpty``, ``GrantStale``
                                                     or ``GrantWait``
``group_close_valid_i``  in    1                     One close per cycle at most
``group_close_i``        in    ``group_close_t``     Stream, slot, path and parity frames owed
``desc_valid_i``         in    1
``desc_i``               in    ``desc_info_t``       Port, kind, stream and payload length
``depart_valid_i``       in    ``[num_ports]``       First beat of a frame taken by the MAC
``depart_i``             in    ``depart_t [ports]``  Kind, stream and length of that frame
``parity_done_valid_i``  in    ``[num_ports]``       Last parity frame of a group sent
``parity_done_i``        in    ``parity_done_t``     One per port: stream, slot, count and
                                                     length of each parity frame
``charge_valid_o``       out   1                     Charge of a data or parity departure
``charge_o``             out   ``path_debit_t``      Path of the grant and frame length
``path_port_i``          in    ``[num_paths][1]``    ``PORT`` of every path
``path_tokens_i``        in    ``[num_paths][17]``   Whole bytes in every path bucket
``path_rate_i``          in    ``[num_paths][32]``   ``RATE_NOW`` of every path, 8.24
``retx_path_tokens_o``   out   ``[num_paths][14]``   Tokens left to a retransmit check (section 6.3)
``count_o``              out   ``count_pulse_t``     No counters, always zero
``active_o``             out   1                     Clock gate request (section 8)
======================== ===== ===================== ==============================================

11.2 jsn_pathrate
-----------------

The ports of ``jsn_pathrate`` are given in its own datasheet
(``unit_pathrate.rst``, section 2), which also describes its clock gating and
its count of rate decreases per path.

11.3 Top-level connection
-------------------------

The top level connects the two units as below, besides the common ports.
The departures come from the framers and the path samples from the report
path.

::

  jsn_pacer    .depart_valid_i (depart_valid)    .depart_i       (depart)
               .charge_valid_o (charge_valid)    .charge_o       (charge)
               .path_port_i    (path_port)       .path_tokens_i  (path_tokens)
               .path_rate_i    (path_rate)       .retx_path_tokens_o (retx_path_tokens)
               .group_close_valid_i (group_close_valid) .group_close_i (group_close)
               .parity_done_valid_i (parity_done_valid) .parity_done_i (parity_done)
               .count_o        (count_pacer)

  jsn_pathrate .clk (clk) .rst_n (rst_sync_n) .time_i (time_now)
               .cfg_wr_valid_i (cfg_wr_valid)    .cfg_wr_i       (cfg_wr)
               .charge_valid_i (charge_valid)    .charge_i       (charge)
               .retx_charge_valid_i (retx_charge_valid) .retx_charge_i (retx_charge)
               .retx_claim_valid_i (retx_claim_valid) .retx_claim_i (retx_claim)
               .retx_release_i (retx_release)
               .depart_valid_i (depart_valid)    .depart_i       (depart)
               .rate_sample_valid_i (rate_sample_valid) .rate_sample_i (rate_sample)
               .path_port_o    (path_port)       .path_tokens_o  (path_tokens)
               .retx_tokens_o  (retx_tokens)     .path_rate_o    (path_rate)
               .count_o        (count_pathrate)

12 Verification
===============

12.1 Testbench
--------------

``dv/pacer/tb_pacer.sv`` instantiates both units with stand-ins for the
buffer manager, the read engine and the framers, and a reference computed
from sections 2 to 4. The stand-ins behave as in the table below.

================ ===================================================================
Stand-in         Behaviour
================ ===================================================================
Buffer manager   Keeps a backlog of committed packets per stream and sends one
                 sendable note per cycle at most. Takes grant requests with random
                 ready and answers in order after 2 to 5 cycles, with the mode it
                 holds since the last mode commit handshake: ``GrantStale`` when the
                 request's path is not the path of its slot in that mode,
                 ``GrantWait`` on a slot whose group is closed and has not had its
                 parity done, else ``GrantOk`` while a packet is committed. Forms
                 parity groups per stream and slot as in interface section 6.9,
                 closes them at the k-th grant, at a commit, and with the group
                 timeout at a random cycle past ``GROUP_TIMEOUT`` once every member
                 has departed, and sends one close per cycle. Grants the owed parity
                 frames on the group's path. Drives ``seg_bound_i`` with the larger
                 of the stream's ``SEGMENT`` and the size of the packets it commits.
Read engine      Returns descriptor info 26 to 42 cycles after ``GrantOk``, one per
                 cycle, in grant order per port. In ``many_reads`` a read channel
                 shared by both ports instead delivers one 64-byte beat on 90 % of
                 cycles, taken in turn from the reads whose latency (26 to 52 cycles)
                 has passed. The descriptor comes with a read's first beat, so
                 descriptors return out of grant order.
Framer           Starts the port's oldest granted frame 2 cycles after its
                 descriptor, once its data has arrived and the previous frame has
                 left at 32 bytes per cycle. Adds 1 to 4 cycles of MAC backpressure
                 after 12 % of the frames. In ``retx_departure`` a retransmission or
                 probe of 74 to 1,600 bytes follows 20 % of the data frames, goes
                 first at the port and sends its own descriptor info. These frames
                 claim no budget, so their departures are not passed to
                 ``jsn_pathrate``. The holds are tested by ``make test-pathrate``.
                 A parity frame
                 starts 2 cycles after its grant with the headers, 16 bytes and the
                 group's longest payload, and the parity done follows the tlast of
                 the group's last parity frame.
================ ===================================================================

The reference computes every reciprocal as floor(2^48 / ``RATE``) and every
ideal time from the previous one and the frame length of the granted mode.
It checks every ideal time the pipeline writes for a departure, and every
kept schedule, for exact equality, and the deadline of every grant request
against its own ideal time plus 260. A placed start is the one value taken
from the design. The reference checks that the stream was late, that the new
time lies within one gap and one frame time of the rule in section 3.3, and
counts other streams of the port placed closer than a frame time less two
buckets. Every departure is checked against its ideal slot (260 cycles on
either side), and every stream's mean rate is measured from its departures
over 10,000 frames as the bytes of the first 9,999 over the time from the
first to the last start. Bucket conformance is checked at every grant and at
every departure as bytes(i..j) <= ``DEPTH`` + path rate x (t(j) - t(i)).
Every charge that the scheduler sends must match the oldest data or parity
departure of its path not yet charged, with that frame's length in bytes.
After a stale answer the next request of the stream must carry its new path,
unless another mode commit has moved it since, and every request's port must
be the port of its path.

The reference also models the choice at every release from interface
sections 6.6 and 6.9 and compares kind, slot and hold with the design's. It
knows an owed parity frame from the cycle after its close and a waiting slot
from the cycle after the last parity grant to the cycle of its parity done.
Its accumulator follows the rule of 6.6 from the stand-ins' frame lengths
and the ``path_rate_i`` of the descriptor cycle. Parity frames enter the
ideal-time check with P bytes, and each parity done adds count x max(P - L,
0) to a reference correction, which later updates take back as in section
4.5. The design's correction operations give only the order in which the
reference applies its own values. A data request with parity owed or on a
waiting slot known at the stream's release, a parity request with nothing
owed or for slot B with slot A owed, and a retry of a ``GrantWait`` before
its parity done are errors.

The plusarg ``+DEPTH=<bytes>`` replaces the ``DEPTH`` of every path, which
is used to probe the rule of section 6.5.

The scheduler is clocked through ``jsn_clock_gate`` from the testbench
clock, enabled by its ``active_o`` alone, and ``jsn_pathrate`` runs on the
free clock. The plusarg ``+UNGATED`` holds the gate open. On the free clock
the testbench fails a cycle in which ``active_o`` is low while an input valid
is high or a RAM of the scheduler is enabled. Every test that ends with a
drain also requires ``active_o`` to stay low for 256 cycles after it, with
the streams still enabled and their sources stopped. Each test prints the
share of cycles in which the gate was open.

A model of section 4.4 counts the bytes and frames fetched ahead per port
from the picks, responses, descriptors and departures. It checks the budget
in every cycle and compares both counts with the design's in every cycle,
except in ``rate_change`` after its mode change. Tests that end with a drain
stop the sources and check that the budgets and path reservations return to
zero.

A build with the macro ``JSN_TB_TIME_HOOK`` adds the task
``preset_wraps`` to ``jsn_pacer`` and the task ``preset_cycle`` to
``jsn_timebase``. A top-level test calls them right after reset to start the
time just before bit 31 of the cycle counter or the 40-bit time wraps, which
simulation cannot reach by counting. Each task sets an offset that is added
to the register's output (the cycle counter, the wrap count), so every
register keeps its one driver. The top-level testbench builds of ``make
test-top`` define the macro, and the product build, lint, elaboration and
synthesis do not.

12.2 Tests and results
----------------------

The tests and their results are listed in the table below. Ports are loaded
to 90 % of their capacity for the frame size used unless stated. The figures
were measured by ``make test-pacer``, and each test reports as
``pacer_<test>``. Every test also checks the deadline of every grant.

================== ======= ================================================ ==============================================
Test               Config  Stimulus                                         Result
================== ======= ================================================ ==============================================
``one_stream``     Small   One stream, 8 KB payloads, 28.6 bytes per cycle  Offsets -219 to 0, none beyond 260,
                                                                            rate error below 0.000001 %
``eight_streams``  Small   Four streams per port at equal rates, 4 KB,      Offsets -219 to 0, none beyond 260,
                           IPv6 with 802.1Q on port 0, IPv4 on port 1       worst rate error 0.00032 %
``drift``          Small   Four streams per port at 0.31 to 0.19 of the     28 of 104,120 departures beyond 260 (up to
                           port, payloads of 8 KB down to 3 KB              304), worst rate error 0.0037 %. Known issue.
``many_streams``   Full    64 streams, 32 per port on 8 paths, 2 KB,        Offsets -219 to 0, none beyond 260 over
                           equal rates, 1,500 packets per stream            96,040 departures, rate error 0.00064 %
                                                                            (not judged), 3 frames fetched ahead at most
``many_mixed``     Full    As ``many_streams`` at 73 % load, rates          Offsets -219 to 48, none beyond 260,
                           spread by up to a fifth                          rate error 0.0039 % (not judged)
``many_reads``     Full    As ``many_streams`` at 61 % load (10 Gb/s per    Offsets -183 to 122, none beyond 260 over
                           port) with the shared read channel               96,005 departures
``rate_change``    Small   ``RATE`` 4 to 9 written 100 cycles into a        New rate from the next departure, 9.0075
                           frame on the wire, a change inside the           bytes per cycle over the next 1,200. ``RATE``
                           descriptor window of a 24 bytes per cycle        0 stops the stream and a new rate restarts
                           stream, a mode change, ``RATE`` 0 and back       it. None beyond 260.
``restart``        Small   Idle longer than a gap, idle shorter than a      7 placements, 2 kept schedules, 1 empty
                           gap, the only packet dropped while its grant     grant, 0 close placements. The stream with
                           is in flight, a stream with a gap of four        a gap of 16,572 cycles made 32 departures.
                           wheel turns                                      Offsets -219 to 124, none beyond 260.
``idle_wake``      Small   One stream at 8 bytes per cycle, stopped three   Gate closed in every cycle of the three idle
                           times and idle for 100,000, 107,919 and          periods. 4 placed starts, offsets -217 to 0,
                           115,838 cycles, then restarted                   none beyond 260 over 400 departures.
``bucket``         Small   Two streams asking 20 bytes per cycle of a       Path granted 12.013 bytes per cycle, 480
                           path of 12 and depth 40,000, bursts after        bytes under the bound at grants and 460 at
                           the bucket fills, a stream on path 1 beside      departures. Share tokens 16,000, then
                           it, a 5,000-byte retransmit charge on a          11,000. None beyond 260 on path 1.
                           share of a quarter
``reset``          Small   Reset in traffic with grants and descriptors     11.512 bytes per cycle after reset for a
                           in flight, ``RATE`` written in the first         write of 11.5 in the first cycle. None
                           cycle after reset                                beyond 260.
``short_frames``   Small   Four streams per port, payloads of 1,408 bytes   Offsets -219 to 0, none beyond 260 over
                           on port 0 and 256 bytes on port 1, 3,000         62,229 departures. Port 1 held up to 7 frames
                           packets per stream                               (2,310 bytes), port 0 up to 2 (2,964 bytes).
``retx_departure`` Small   Four streams per port at 70 % load, 2 KB, with   3,233 retransmissions and probes, offsets
                           retransmissions and probes between data frames   -219 to 0, budget equal to the model in
                                                                            every cycle and empty after draining
``mode_race``      Small   Two paths of 10 bytes per cycle and depth        270 requests answered ``GrantStale``, none
                           20,000 on port 0, four streams asking 6 each,    granted off its picked path. Path 0 stayed
                           two of them moved between the paths at a         450 bytes under the bound at grants and 380
                           quarter of their grant requests                  at departures, path 1 380 and 382.
``parity_groups``  Small   Four streams, k and r of 4 and 2, 8 and 1, 3     4,099 parity frames in 2,595 groups, 310 data
                           and 4, 1 and 1, payloads of 64 bytes to the      frames held for a parity done, 2,593
                           2 KB segment, 35 % of a port each                corrections of 2,593,510 bytes in all. Offsets
                                                                            -245 to 91, none beyond 260 over 10,911
                                                                            departures, no bucket exceeded, budget,
                                                                            reservations and groups empty after draining
``parity_charge``  Small   Stream 0 held by a path of 1.3122 bytes per      240 parity frames in 80 groups, each charged
                           cycle and depth 972, 704-byte segments with      its own length, 400 charges checked. Path 0
                           VLAN headers, k 2 and r 3, payloads of 64 to     stayed 456 bytes under the bound at grants and
                           410 bytes, 9.36 bytes per cycle asked            417 at departures. Budget, reservations and
                                                                            groups empty after draining
``zero_rate``      Small   Streams 0 (k 8, r 2, 8 bytes per cycle) and 2    In each of three rounds every group finished
                           (k 6, r 4, 2.5 bytes per cycle on a path of 3    and no data frame left at ``RATE`` 0. 1 to 4
                           bytes per cycle and 12,000 bytes), ``RATE`` 0    parity frames per stream and round left after
                           written three times in traffic with a group      the write, no bucket exceeded
                           timeout of 50, then the rates written again
``parity_wait``    Small   Four streams with k of 32 and r of 2 or 1,       5,309 parity frames in 3,958 groups, 409
                           2 to 2.75 bytes per cycle, groups closed by      ``GrantWait`` answers, each retried after its
                           the timeout at random past 20 cycles, then       parity done. Offsets -245 to 0, none beyond
                           sources stopped with groups open                 260 over 9,506 departures, groups empty
``two_path``       Small   Stream 0 on paths 0 and 1 (8 and 8, then 8 and   Every data frame on the slot of the reference
                           16 bytes per cycle), a commit zeroing its        accumulator over 9,620 updates. Stream 1
                           accumulator, then path B moved between paths 1   ratio 2.9969 for rates 12:4, lag 412.8 cycles
                           and 3 at a quarter of its slot B requests.       of path rate for a bound of 530.5. 33 slot B
                           Stream 1 on paths 2 and 3 (12 and 4) with        requests answered ``GrantStale``. Offsets -245
                           groups of 4 and r of 1 on both slots             to 76, none beyond 260 over 11,027 departures
``segment_bound``  Small   Stream 0 with ``SEGMENT`` 21 and 8 KB packets    Path 0 stayed 152 bytes under the bound at
                           (bound 128), 20 bytes per cycle asked, on a      grants and 146 at departures over 40 frames
                           path of 3.3054 bytes per cycle and depth 8,948,
                           started twice on a full bucket
================== ======= ================================================ ==============================================

Every test ran with the scheduler behind its clock gate (section 8). No cycle
had an input valid or a RAM enabled with ``active_o`` low, and in the seven
tests that end with a drain ``active_o`` stayed low for the 256 cycles after
it. The share of cycles with the gate open is listed in the table below.

================== ==========
Test               Gate open
================== ==========
``one_stream``     12.9 %
``eight_streams``  36.7 %
``drift``          50.8 %
``many_streams``   56.1 %
``many_mixed``     49.0 %
``many_reads``     71.3 %
``rate_change``    13.4 %
``restart``        29.3 %
``idle_wake``      4.5 %
``bucket``         13.2 %
``reset``          15.6 %
``short_frames``   85.9 %
``retx_departure`` 44.5 %
``mode_race``      21.8 %
``parity_groups``  52.9 %
``parity_charge``  4.8 %
``parity_wait``    38.8 %
``two_path``       21.1 %
``segment_bound``  0.9 %
================== ==========

``many_streams``, ``many_mixed`` and ``many_reads`` run 1,500 packets per
stream to keep the test within a minute, and ``short_frames`` 3,000. Their
mean rates are printed but not judged, because the target is defined over
10,000 packets. ``many_long`` (``make test-pacer-long``) runs the 10,000
packets outside CI and was not run in this revision.

13 Known issues
===============

The known issues of the unit are listed in the table below.

=== ========================================================================================
No. Issue
=== ========================================================================================
1   ``pacer_drift`` fails the 260-cycle bound on 28 of 104,120 departures (up to 304). At
    90 % load, streams of different rates drift into clusters of four frames of 3 KB to 8 KB
    within a frame time. In the misses examined, the frame with the earliest ideal time is
    the longest of its cluster and the only one released when its port falls idle. It starts
    at once, and the shorter frames released after it start behind it. Only an order that
    holds the long frame back (so a port waits with a frame released) or a lead that lets it
    start closer to 260 cycles early would serve them, and the pick sees only the streams
    released a lead before their ideal time. The later pick (section 4.4) and the push in
    front of a head (section 4.1) took the count down from 57 (up to 330). ``make
    check-pacer-feasibility`` finds none of the 28 in an interval whose frames need more
    port time than it has (the closest falls 94 cycles short), so the misses come from the
    pick and not from the load. The test stays in the suite as a known failure.
2   The bucket bound with retransmissions on a path limited by its bucket is measured in
    ``make test-pathrate`` against a stand-in pacer and retransmit scheduler, not with this
    unit. The top-level measurement is owned by the top-level tests.
3   A stream has one frame between pick and descriptor, which limits one stream to one frame
    per pick-to-descriptor latency.
4   Ready lists keep release order behind their head. A stream released late, for example
    right after a descriptor, goes in front of the head when its finish key is earlier, but
    otherwise waits behind every stream of its path released before it.
5   Up to 7 data frames are fetched ahead per port, one fewer than the read engine holds. Frames
    below 1,024 bytes are limited by this count rather than by bytes.
6   The count of a frame at its pick uses the maximum frame of the ready list. A mode commit
    or a rise of the segment bound (a larger ``SEGMENT`` and a packet allocated at it) after
    the release changes it at the grant, and the budget can then be exceeded by the
    difference (24 bytes for a change of headers).
7   Path reservations are released eight cycles after the departure charge is sent, which
    assumes the five-cycle charge latency of ``jsn_pathrate``. A longer charge path needs a
    larger ``ChargeDelay``.
8   The ageing of ideal times over 2^38-cycle boundaries is not tested, because a test would
    need hours of simulated time.
9   The 64-stream case over 10,000 packets runs only in ``make test-pacer-long``.
10  ``make synth-unit UNIT=jsn_pacer UNIT_SIZE=small`` on commit 30ea188 gives 117,056
    cells, 9,284 flops, no macros and a worst slack of -0.812 ns before and -0.953 ns after
    buffering, with 61 failing endpoints (``synthesis.rst`` section 3.3). 57 lie on the
    input-to-output path from ``path_tokens_i`` to ``retx_path_tokens_o`` and ``active_o``,
    which the port delays of 4.0 ns each leave 7.6 ns for. In ``jsn_top`` it lies between
    the bucket levels of ``jsn_pathrate`` and the budget compare of ``jsn_retx`` without a
    register. The other 4 run from ``desc_i`` to the top bits of the reservations and byte
    counts (-0.507 ns). The full size was not synthesized, and its 128-way stream and 32-way
    path selections are deeper than those of the reduced size.
11  The path state (levels, update times, rates and depths of 64 buckets at full size) and
    the per-stream counts are in flops, several thousand flip-flops in all. A path table in
    RAM with only the token counts in flops would be smaller. The parity state adds about
    2,600 flops at full size (owed counts, waits and group paths per stream and slot) and
    the modes about 800 (path B and the two-path bit).
12  ``jsn_pacer.sv`` has 1,043 lines after the mode table, the sendable counts and the
    stream states moved to their own modules. Most of the rest are the port lists of its
    submodules. The grant FIFOs and the release decisions could move out as well.
13  The saturation of the split accumulator is never reached in operation (section 4.6) and
    no test forces it. It is covered only by the range assertion.
14  A parity ``GrantEmpty``, a parity frame longer than P and a ``RATE`` write between a
    group's parity grants and the updates that take its correction back are not tested.
15  The offsets of parity frames sent at ``RATE`` 0 are not checked against an ideal time,
    because that time no longer advances.
16  After a group with short frames the correction lets the stream's next frames follow at
    intervals down to 64 bytes' worth, so the stream catches up at up to the port rate.
    The 260-cycle bound is kept in ``parity_groups`` but is not shown for streams near the
    port rate.
17  The clock gate terms of the time group (a change of bit 31 of ``time_i.cycle`` and the
    ageing cycle) are not exercised by any test, because they occur every 2^31 and 2^38
    cycles.
18  A wheel that holds a stream is clocked in the first cycle of every 16-cycle bucket to
    skip the empty buckets one by one, so a slow stream keeps the gate open about 6 % of
    the time between its frames.
19  The late check of the ideal-time pipeline, the wheel's due compare and insert check and
    the fetch-ahead wire checks take ``time_i.cycle`` directly, so they switch in every
    cycle also with the gate closed.
20  The port turn advances only in clocked cycles, so the order in which the two ports are
    offered picks differs from an ungated run and the figures of section 12.2 differ
    slightly from those measured without the gate.
21  The wrap count of the 40-bit time follows the cycle counter one cycle late, so in the
    cycle at counter 0 the time reads one turn of the counter (2^32 cycles) early. An insert
    into an empty wheel in that cycle sets the current bucket a turn behind, and the wheel
    then detaches one empty bucket per cycle for about 2^28 cycles before it releases a
    stream. This was found by reading the RTL and is not tested. Only the current-bucket
    assertion leaves that cycle out.
=== ========================================================================================
