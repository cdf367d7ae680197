==============================
Jacksnipe-CC protocol models
==============================

1 Models
========

Two Rumur models check the report, retransmit and ring protocol at the
smallest sizes at which requests collide. ``make model`` turns each model into
a C verifier with ``rumur``, compiles it with ``cc -O2 -mcx16`` and runs it
with two threads and a limit of 300 s. A run passes only if the verifier exits
cleanly, reports no error and prints its completion line. Rumur also counts a
``cover`` property that is never reached as an error, so every case listed in
section 7 is known to occur in the run.

The two models are listed in the table below.

.. list-table:: Models
   :header-rows: 1
   :widths: 22 39 39

   * - File
     - Contents
     - Checks
   * - ``model/jsn_protocol.m``
     - One stream with its retransmit scheduler and ring, two paths, a lossy
       network that reorders across paths, a receiver, sender reset and
       parity recovery at the receiver.
     - Every sequence number delivered or reported unrecoverable exactly
       once, ACK point never moves back, no repeated retransmission from a
       stale report, every packet can still settle.
   * - ``model/jsn_bufmgr_pipe.m``
     - The buffer manager pipeline cycle by cycle, with the pointer table,
       the table of reads in flight, the issue priority and the per-stream
       stall.
     - No slot written while its read is in flight, counter order, retained
       slots carry consecutive sequence numbers, no operation lost, the
       pipeline can always drain.

2 Message model
===============

2.1 Contents
------------

The sender holds ``next_seq``, the ACK point, the window base and the
two-bit state of every sequence number in the window (idle, pending,
retransmitted, closed). Sequence numbers are taken at first departure.
The ring is seen as the number of retained packets below ``next_seq``. Age
release removes the oldest retained packet at any time. The ACK release
reaches the buffer manager in a later step than the one in which the
scheduler takes the ACK point, so the buffer manager's ACK point can lag.

A new packet goes on either path. Every data frame carries its sequence
number, the window base as release point and its departure time. A
retransmission always leaves on the first path. Departure times are kept
only as before, at or after the round mark, which is all the re-arm rule
compares. The network loses any frame or report, reorders reports freely
and delivers frames of one path in departure order. A sender reset clears
the sender and starts a new session, whose sequence number zero can lie
anywhere against the old numbers. Frames and reports in flight stay in the
network and the receiver is not reset.

The receiver keeps its ACK point, the packets received above it and a lost
flag per missing packet. It sends a report on either path at any time, with
its ACK point as map base, a loss map and, on the first path, the newest
departure time it has received on that path. It restarts at sequence number
zero when the first frame of a new session arrives, and it can recover the
packet at its ACK point from parity.

The sizes are listed in the table below.

.. list-table:: Message model sizes
   :header-rows: 1
   :widths: 40 30 30

   * - Item
     - Model
     - Full size
   * - Sequence number
     - modulo 8
     - 32 bits
   * - Retransmit window
     - 2
     - 1,024
   * - Loss map
     - 2 bits
     - 256 bits
   * - Retained packets in the ring
     - 1
     - ring slots
   * - Sequence numbers in use behind ``next_seq``
     - 3
     - 2^31
   * - Paths of the stream
     - 2, one frame in flight each
     - 2
   * - Reports in flight
     - 2
     - no limit
   * - Session numbers
     - 2
     - 256

Every state is stored with its sequence numbers rotated so that ``next_seq``
is zero, and with the reports sorted. The model only uses differences and
serial comparison, so the rotation keeps every behaviour. Any report whose
window runs from the top of the sequence space to ``next_seq`` therefore
crosses the wrap. A report that can no longer act (old session, or an ACK
point not ahead and every loss bit below the base) is kept only as present,
because the ACK point and the base never move back.

2.2 Checks
----------

The checks are listed in the table below.

.. list-table:: Message model checks
   :header-rows: 1
   :widths: 45 55

   * - Check
     - Where
   * - Delivered or reported unrecoverable, never twice, never both unless
       recovered from parity (section 5.5)
     - At delivery, at the unrecoverable event, at release by a release
       point and when the number leaves both windows
   * - ACK point never moves back, never beyond ``next_seq``
     - At every report
   * - No repeated retransmission from a stale report
     - At every re-arm, and a pending packet has no copy that can still
       arrive
   * - Sender ACK point not past the receiver's
     - Invariant
   * - Every packet can still settle (both ACK points and the base at
       ``next_seq``, nothing checked or granted)
     - Liveness, from every state
   * - A message that the state does not expect
     - Assertions (loss bit for a number not sent, check of a number not
       sent, ACK point beyond ``next_seq``)

2.3 Left out
------------

The following are not in the message model:

* parity groups and parity frames, which appear only as recovery of a
  missing packet,
* the retransmit budget, pacing and the path rate, which only delay events
  that the model already orders freely,
* more than one stream, because streams share no protocol state,
* RTT and loss fraction, which steer rates and not the protocol,
* per-path sequence numbers. The receiver notices a loss as soon as no copy
  is left in flight and keeps the flag until the packet arrives, which
  covers every receiver that notices later,
* reordering within a path (section 8),
* a second retained packet. With one, only the newest packet can be sent
  again, and a check of any older one finds it left the ring. A second
  retained packet brought the run close to the limit,
* a report base other than the receiver's ACK point (section 8).

3 Pipeline model
================

3.1 Contents
------------

One operation is issued per cycle by the fixed priority read done, commit,
ACK, grant of port 0, grant of port 1, retransmit check, alloc, age scan.
An operation is not issued while its stream is in stage 1 or stage 2. In
stage 1 it reads the pointer table and searches the table of reads in flight.
In stage 2 it writes both tables. Stage 1 reads before stage 2 writes in the
same cycle.

The main stream takes every operation. A second stream takes only grants
and read done, which is all it needs to meet the main stream in the
pipeline and in the table of reads in flight. Each request source holds one
request. A refused alloc, grant or retransmit check leaves the pipeline with
no effect and waits to be issued again. The read engine returns the last
beat of a read at any time and then raises its read done. The checker keeps
its own view of every slot (free, being written, committed, sent with its
sequence number) and of every read.

The sizes are listed in the table below.

.. list-table:: Pipeline model sizes
   :header-rows: 1
   :widths: 45 25 30

   * - Item
     - Model
     - Full size
   * - Ring slots
     - 2, counters modulo 4
     - power of two
   * - Sequence number
     - modulo 16
     - 32 bits
   * - Reads in flight
     - 2 entries
     - 16
   * - Grant ports
     - 2
     - 2
   * - Streams
     - 1 full, 1 with grants only
     - 128
   * - Optional requests waiting at once
     - 2
     - one per source

Allocs, retransmit checks, age scans and grants of the second stream start
only while fewer than two requests wait, which still fills both stages and
the issue slot. Commits, grants of the main stream, ACKs and read done are
never held, because a refused alloc waits for them. The pacer asks for no
grant while the ACK point or a waiting retransmit check lags ``next_seq`` by
more than 2, which keeps serial comparison valid modulo 16. The main stream
is stored rotated so that ``tail`` and ``next_seq`` are zero, as in the
message model. Both overflow policies are checked, one per start state.

3.2 Checks
----------

The checks are listed in the table below.

.. list-table:: Pipeline model checks
   :header-rows: 1
   :widths: 45 55

   * - Check
     - Where
   * - No slot written while its read is in flight
     - At every alloc and as an invariant
   * - ``tail <= send <= commit <= head``, ``head - tail <= N``
     - Invariant
   * - Retained slots hold consecutive sequence numbers, the slot of ``q``
       is ``send - (next_seq - q)``
     - Invariant, and at every retransmit check that finds ``q`` retained
   * - Unsent slots committed or being written, grants only of committed
       slots, drops only of committed packets
     - Invariant and assertions
   * - Every registered read holds its own entry
     - Invariant, and no entry is written twice
   * - No operation lost
     - Invariant (an issued request is in stage 1 or 2 until it completes
       or is refused)
   * - The pipeline can drain
     - Liveness (every request served and every read done from every state)

3.3 Left out
------------

The following are not in the pipeline model:

* the mode commit, which only writes the overflow policy,
* the age checkpoint queue. An age scan releases the oldest retained slot,
* the full ring state of the second stream,
* fairness. The liveness check finds a path on which every request is
  served and does not show that a low-priority request is never starved,
* the four-stage pipeline of the buffer manager RTL, which reserves its
  entry at issue, clears an entry on read done outside the pipeline and
  holds a refused alloc until something has changed (Buffer manager,
  section 4). The model checks the two-stage plan.

4 Decisions
===========

The rules left these points open. The models take them as follows.

#. An operation issued in cycle t enters stage 1 in cycle t+1. The stall
   looks at stages 1 and 2 in the issue cycle.
#. The issue logic skips a stalled request and issues the highest one that
   is free.
#. A read done carries the index of its entry, returned when the read was
   registered, so clearing needs no search.
#. An entry holds the stream and the slot index, the low bits of the slot
   counter.
#. Every alloc searches for a read of slot ``head - N``, not only a reclaim,
   because a slot released by ACK or age can still be read.
#. A grant that finds ``send = commit`` completes with no departure. A grant
   or retransmit check that finds no free entry is refused and issued again.
#. The window base only moves forward. A new ACK point moves it only when it
   is ahead, and then it moves on past closed packets. A base recomputed
   from the ACK point falls back below cleared states (section 6).
#. Loss bits are placed from the report base after the report's ACK point
   has been taken.
#. A stream has one retransmission in progress at a time, from selection
   until departure.
#. The receiver's map base is its ACK point.
#. A receiver drops frames of an older session and restarts at zero on the
   first frame of a newer one. The sender passes reports of another session
   to software.
#. A retained result of a check always sends the frame, because the read is
   already registered. The packet state changes only if it is still pending.

5 Counterexamples and adopted rules
===================================

Every counterexample the checker found is listed here with the rule it broke
and the rule adopted. Sequence numbers and slots are absolute.

5.1 Drop-oldest with nothing committed
--------------------------------------

**Trace.** Ring of two slots, drop-oldest. An alloc takes slot 0 and a second
alloc takes slot 1. Neither is committed, so ``tail = send = commit = 0``
and ``head = 2``. A third alloc finds the ring full and nothing retained, and
drop-oldest moves ``tail`` and ``send`` past slot 0, whose payload is still
being written.

**Rule broken.** ``send <= commit``. A packet being written is dropped and its
later commit refers to a freed slot.

**Rule adopted.** Drop-oldest drops only a committed packet (``send !=
commit``). Otherwise the alloc is refused and issued again, as under
backpressure. The stated rule is wrong on this point.

**Test.** Stream with drop-oldest and a ring of two slots. Hold the write
responses of two packets, then offer a third. Expected: the third alloc
waits until the first packet commits, then one drop event with the first
packet's ingest number, and the counter order holds throughout.

5.2 One entry taken by two reads
--------------------------------

**Trace.** Both entries are free. Cycle 1: a grant of stream B on port 0 is
issued. Cycle 2: it picks entry 0 in stage 1, and a grant of stream A on
port 1 is issued. Cycle 3: B writes entry 0 at the end of the cycle, and A
in stage 1 still sees entry 0 free and picks it. Cycle 4: A overwrites B's
entry. B's read is no longer registered, so an alloc can overwrite its slot
while the read is in flight.

**Rule broken.** Every read is registered from grant until read done.

**Rule adopted.** Stage 1 skips the entry that a grant or retransmit check in
stage 2 is writing (one compare with the stage 2 entry index). The stated
pipeline needs this bypass. Reserving the entry at issue, as the RTL does,
closes the same hazard.

**Test.** Grants of two streams on the two ports in consecutive cycles with
every entry free, then with one entry free. Expected: distinct entries, or
the second grant refused, and an alloc that reaches either slot waits for
that slot's read done.

5.3 Idle stream leaves packets unsettled
----------------------------------------

**Trace.** Packets 0, 1 and 2 are sent, all three are lost, and the stream
has no more data. The receiver's reports (ACK point 0, map of 0 and 1) let
the sender close 0 and 1, which have left the ring, and the base moves to 2.
Packet 2 is still retained but lies outside the map, whose base stays at 0
because no later data frame carries release point 2. Packet 2 is never
reported, sent again or closed.

**Rule broken.** Every sequence number is delivered or reported
unrecoverable. Release points and departure times reach the receiver only in
data frames, so progress needs new data. At full size the same holds for a
loss 256 or more above a closed packet, and for a lost retransmission on an
idle stream, which is never re-armed because no later departure is echoed
(the second case is reasoned, the model shows the first).

**Rule adopted.** A probe frame is added to the specification. While the ACK
point is below ``next_seq`` and the stream has no packet to send, the stream
sends a probe on its retransmit path once per probe interval. A probe has no
payload and carries the release point and its departure time. The receiver
takes both as from a data frame and answers with a report.

**Test.** A stream sends three packets and stops, and the MAC sink drops all
three. Expected: probes leave on the retransmit path, every packet that left
the ring gives exactly one unrecoverable event, and the receiver's ACK point
reaches ``next_seq``. Second case: drop a packet and its retransmission, then
stop the stream. Expected: the packet is sent a third time after a probe's
departure time is echoed.

5.4 Check result after the ACK point passed the packet
------------------------------------------------------

**Trace.** Packet 0 leaves on path 0 and packet 1 on path 1. The ring keeps
only packet 1. Packet 0 is lost, a report marks it, it becomes pending and
its check is issued. The receiver recovers 0 from parity and reports ACK
point 1. The scheduler takes ACK point 1 and clears 0, but the buffer
manager's ACK point is still 0. The check finds 0 neither retained nor below
the buffer manager's ACK point and returns left the ring.

**Rule broken.** An unrecoverable event would be raised for a packet that
the receiver has acknowledged.

**Rule adopted.** The scheduler applies a check result only while the
sequence number is still pending in its window. Otherwise the result is
dropped like a packet below the ACK point. The stated three-way check is not
enough on its own, because the buffer manager's ACK point lags the
scheduler's.

**Test.** Report q lost after q has left the ring, then a report with ACK
point q+1 that reaches the scheduler while the check of q is in the buffer
manager pipeline. Expected: no unrecoverable event for q.

5.5 Recovered packet reported unrecoverable
-------------------------------------------

**Trace.** Packet 0 is sent, released by age and lost. A report marks it
pending and its check is issued. The receiver recovers 0 from parity, but
its next report has not arrived when the check finds 0 left the ring, and 0
is closed with an unrecoverable event.

**Rule broken.** Never both delivered and reported unrecoverable. The check
as stated cannot hold once the receiver recovers packets, because the engine
learns of a recovery only from the next report.

**Rule adopted.** An unrecoverable event means that the engine could not send
the packet again. A packet recovered by the receiver may also get one. The
model checks exactly-once for reception and for events, and allows a
recovered packet to get one event. Software and the receiver model must
accept this.

**Test.** In a parity group, drop one data packet, let it leave the ring,
and delay the receiver's report after recovery. Expected: one unrecoverable
event for the packet and the packet present at the receiver, with no second
event.

5.6 Limits of the models themselves
-----------------------------------

The checker also found the counterexamples below in the models' own
environment. Each was fixed in the model, not in the rules.

.. list-table:: Model counterexamples
   :header-rows: 1
   :widths: 40 60

   * - Counterexample
     - Change to the model
   * - A refused alloc and a waiting age scan fill the request limit, so
       the grant that frees the ring is never asked for
     - Grants of the main stream are not held by the limit
   * - The pacer waits for an ACK while the ACK request is held by the limit
     - ACK requests are not held
   * - A refused alloc waits for a commit that is held by the limit
     - Commits are not held
   * - A packet lost before the receiver has seen the new session is never
       noticed
     - The receiver notices every missing packet of the new session when it
       switches
   * - A run stuck on a closed packet still settles by a reset, which hides
       the stuck state (found by the copy without release points in section 6)
     - No reset or recovery until every packet has settled after the last one

6 Rules removed in copies
=========================

To show that each rule is needed, it was removed in a copy of the model and
the copy was run by hand with ``rumur`` outside ``make model``. These are
deliberate faults for this check only. The rows on the ACK point, the base,
re-arming, release points and sessions are the fixes of the design review's
cases of an unrecoverable packet at the ACK point, reports reordered over two
paths, a report for a retransmission in flight and a reset in mid-traffic.
The results are listed in the table below.

.. list-table:: Rules removed
   :header-rows: 1
   :widths: 45 55

   * - Rule removed
     - Check that fails
   * - ACK point taken only if ahead
     - ACK point moved back
   * - Base only moves forward (recomputed from the ACK point instead)
     - A settled number becomes pending again
   * - Re-arm only with no retransmission granted and not departed
     - Repeated retransmission while the last one may arrive
   * - Re-arm only from the retransmit path (other path's echo taken as
       later)
     - Repeated retransmission while the last one may arrive
   * - Re-arm only with an echo later than the round mark
     - Repeated retransmission while the last one may arrive
   * - Receiver passes packets below a release point
     - Liveness
   * - Base moves past closed packets
     - Liveness
   * - Closed packets ignore loss bits
     - Second unrecoverable event
   * - Report of another session goes to software, and the ACK point beyond
       ``next_seq`` is rejected
     - Loss reported for a number not sent
   * - Probe frame
     - Liveness
   * - Check result applied only while pending
     - Unrecoverable event for an acknowledged packet
   * - Loss bits at or beyond base plus window ignored
     - None (section 8)
   * - Per-stream stall
     - Grant of a slot not committed
   * - Search of reads in flight by alloc
     - Slot overwritten while its read is in flight
   * - Drop-oldest only of a committed packet
     - Drop of a packet being written
   * - Stage 1 skips the entry of stage 2
     - Entry taken twice
   * - Age scan completes when nothing is retained
     - No operation lost

7 Results
=========

The results of ``make model`` are listed in the table below. The times were
measured by ``make model`` on a machine shared with other jobs and vary with
its load.

.. list-table:: Model runs
   :header-rows: 1
   :widths: 28 18 18 12 24

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``jsn_bufmgr_pipe``
     - 3,979,622
     - 11,459,088
     - 127 s
     - No error
   * - ``jsn_protocol``
     - 1,130,271
     - 10,607,764
     - 152 s
     - No error

The cases reached in the same runs are listed in the table below, with the
number of states in which each holds.

.. list-table:: Cases reached
   :header-rows: 1
   :widths: 20 60 20

   * - Model
     - Case
     - States
   * - Pipeline
     - Alloc refused while a read of its slot is in flight
     - 65,900
   * - Pipeline
     - Reclaim of the oldest retained slot
     - 20,592
   * - Pipeline
     - Drop of the oldest unsent packet
     - 10,440
   * - Pipeline
     - Drop-oldest waits for a commit
     - 3,576
   * - Pipeline
     - Alloc refused under backpressure
     - 14,016
   * - Pipeline
     - Stage 1 meets the entry reserved by stage 2
     - 57,440
   * - Pipeline
     - Grant refused, no free entry
     - 587,696
   * - Pipeline
     - Grant finds nothing to send
     - 109,188
   * - Pipeline
     - Retransmit check of a retained packet
     - 83,276
   * - Pipeline
     - Retransmit check of a packet no longer retained
     - 279,696
   * - Pipeline
     - Slot released while its read is in flight
     - 401,466
   * - Pipeline
     - Back-to-back operations of the two streams
     - 1,040,760
   * - Message
     - Late report with an older ACK point
     - 152,182
   * - Message
     - Loss bit below the window base
     - 162,012
   * - Message
     - Loss map across the sequence wrap
     - 750,146
   * - Message
     - Report for a retransmission granted but not departed
     - 135,306
   * - Message
     - Stale report against a retransmission that left
     - 132,894
   * - Message
     - Other path reports a retransmitted packet
     - 202,714
   * - Message
     - Report re-arms a lost retransmission
     - 24,284
   * - Message
     - Loss bit for a closed packet
     - 48,942
   * - Message
     - Retransmit check below the ACK point
     - 39,825
   * - Message
     - Retransmit check of a packet that left the ring
     - 228,306
   * - Message
     - Retransmission of an acknowledged packet granted
     - 56,484
   * - Message
     - Receiver waits on a closed packet
     - 65,025
   * - Message
     - Old session frame reaches the receiver
     - 14,235
   * - Message
     - Old session report reaches the sender
     - 61,576

8 Open points
=============

* The rule that ignores loss bits at or beyond base plus window is never
  reached, because the receiver model puts its map base at its ACK point and
  the map is no longer than the window. Removing the rule changes nothing in
  the run. It needs a directed test with a report base above the window.
* The re-arm rule relies on each path delivering in departure order. A path
  that reorders can overtake a retransmission with a later frame, and the
  packet is then sent once more. This is reasoned, not checked.
* A receiver that reports a gap caused by the other path's delay as a loss
  can make the engine close a packet that still arrives. The receiver model
  must report a loss only after a later frame on the same path has arrived.
  This is reasoned, not checked.
* A retained check result for a packet that was acknowledged meanwhile still
  sends the frame once (reached, see section 7). It costs retransmit budget
  only.
* Progress is checked without fairness, so starvation of a low-priority
  operation under fixed priority is not covered.
* Resets and parity recoveries happen one at a time, and a recovery only of
  the packet at the receiver's ACK point while the sender holds it pending
  or checks it.
* The message model retains one packet and has one frame in flight per path.
* The pipeline model follows the two-stage plan, not the four-stage RTL.
