==============================
Jacksnipe-CC protocol models
==============================

1 Models
========

Three Rumur models check the report, retransmit and ring protocol at the
smallest sizes at which requests collide. ``make model`` turns each model into
a C verifier with ``rumur``, compiles it with ``cc -O2 -mcx16`` and runs it
with two threads and a limit of 300 s. A run passes only if the verifier exits
cleanly, reports no error and prints its completion line. Rumur also counts a
``cover`` property that is never reached as an error, so every case listed in
section 7 or 9.5 is known to occur in the run.

The three models are listed in the table below.

.. list-table:: Models
   :header-rows: 1
   :widths: 22 39 39

   * - File
     - Contents
     - Checks
   * - ``model/jsn_protocol.m``
     - One stream with its retransmit scheduler, its ring and the buffer
       manager's answers, two paths, a lossy network, a receiver that
       follows section 7.9 of the specification and an event queue of one
       entry.
     - Every sequence number delivered or reported unrecoverable, no second
       event, no retransmission sent again while an earlier one arrived or
       may arrive, ACK point never moves back, no ring slot overwritten
       while it is read, every packet can still settle.
   * - ``model/jsn_bufmgr_pipe.m``
     - The buffer manager pipeline cycle by cycle: five stages, the pointer
       table, the read table with entries reserved at issue, read done
       outside the pipeline, the alloc holding register, the issue priority,
       the per-stream stall, and write errors with the rewind of ``head``
       and the count of commits to discard.
     - No slot written while its read is in flight, counter order, retained
       slots carry consecutive sequence numbers, a live commit names the
       commit point, every packet being written is live or to be discarded,
       no operation lost, the pipeline can always drain.
   * - ``model/jsn_retx_pipe.m``
     - The retransmit scheduler's engine cycle by cycle: choice, the two
       load stages and execute around the context register, the context,
       ``N``, record and wait RAMs, the grant register, stamps, the event
       and close registers and the ports that hold checks.
     - Loads return the last write, ``N`` in the register is current, a
       stamp marks only its own record, no re-arm before the departure, no
       second read, every event names its waiting packet, the engine can
       always drain.

The message model follows sections 5, 6.3, 6.7, 7 and 9.1 of the
specification as changed for the full release point, the per-packet
departure record, probes and the event queue. The pipeline model follows the
buffer manager of this release, write errors included (section 3).

2 Message model
===============

2.1 Contents
------------

The sender holds ``next_seq``, the ACK point, the window base ``B`` and the
state of every sequence number in the window. The retransmitted state is
split into granted and departed, and a pending packet whose answer was
"left the ring" waits for the event queue. The buffer manager holds one ring
slot, which carries the newest packet. A new packet reclaims it, age releases
it at any time, and the ACK release reaches the buffer manager in a later
step than the one in which the scheduler takes the ACK point. A retained
answer registers a read of the slot until the retransmission departs, and a
new packet waits for that read.

One retransmit check is in progress at a time, from the selection of the
oldest pending packet until its answer. Any number of reports can arrive in
between. An unrecoverable event enters a queue of one entry, which software
empties and other streams fill at any time. The packet is closed in the step
in which the queue takes the event.

A new packet goes on either path with ``B`` as its release point.
Retransmissions and probes leave on path 0, the retransmit path.
A retransmission carries ``B`` of its check, and a probe carries ``next_seq``
and ``B``. Each path holds one frame in flight and delivers in departure
order. The network loses any frame or report and reorders reports freely.

The receiver follows section 7.9 of the specification. It keeps its ACK point,
the packets received above it and ``seen``, the number after the highest it
knows to exist (data, retransmission, or a probe's own number). Its map starts
at its ACK point and marks every number from there to ``seen`` that has not
arrived, including copies still in flight on the other path. It sends a
report on either path at any time. A report of path 0 carries, for every
departed retransmission, whether the newest frame received on path 0 left
after it. This flag stands for the echo comparison of section 7.6.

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
     - 3 bits
     - 256 bits
   * - Retransmissions awaiting outcome
     - 2
     - 12
   * - Retained packets in the ring
     - 1
     - ring slots
   * - Sequence numbers in use behind ``next_seq``
     - 3
     - 2^31
   * - Frames in flight
     - 1 per path
     - no limit
   * - Reports in flight
     - 2
     - 16 in the FIFO, any number in the network
   * - Event queue
     - 1
     - 64

The loss map is longer than the window, so a loss bit at ``B + 2`` (``B +
1,024`` at full size) is reached. The limit of retransmissions awaiting
outcome equals the window, so it never holds back a selection.

Every state is stored with its sequence numbers rotated so that ``next_seq``
is zero, with the reports sorted and with fields that can no longer matter
cleared. The model only uses differences and serial comparison, so the
rotation keeps every behaviour. A loss bit below ``B`` or of a closed packet
is cleared, a report of path 0 that re-arms nothing is stored as one of path
1, and a report that can act no more is kept only as present. A frame that
can no longer deliver or release anything keeps only its effect on the echo.

2.2 Checks
----------

The checks are listed in the table below.

.. list-table:: Message model checks
   :header-rows: 1
   :widths: 45 55

   * - Check
     - Where
   * - Every sequence number delivered or reported unrecoverable
     - When the number lies below both the receiver's ACK point and ``B``
   * - No second unrecoverable event, no second delivery
     - At the event and at delivery
   * - No number passed by a release point without an event
     - At the receiver
   * - No retransmission granted while an earlier retransmission of the
       same number arrived, is in flight or is granted
     - At every retained answer
   * - No unrecoverable event for a number below the ACK point
     - At the event
   * - ACK point never moves back
     - At every report
   * - No ring slot overwritten while a retransmission reads it
     - At departure
   * - Sender ACK point not past the receiver's, ``A <= B <= next_seq``,
       closed packets settled
     - Invariants
   * - Every packet can still settle (both ACK points and ``B`` at
       ``next_seq``, nothing checked or granted)
     - Liveness, from every state
   * - A message that no state expects
     - Assertions (ACK point or loss bit beyond ``next_seq``, check of a
       number not sent)

A packet delivered and also reported unrecoverable is allowed. The receiver
marks a packet whose first copy is still in flight on the other path, the
packet can leave the ring, and the late copy then arrives after the event
(reached, section 7). For the same reason a first retransmission of a packet
whose first copy is still in flight or already delivered is not an error.
Only a retransmission sent again is checked.

The ring slot check covers the wait of a new packet for a retransmission read
(section 5.3 of the specification) at the level of messages. Its timing
against the buffer manager's pipeline belongs to the pipeline model.

2.3 Decisions
-------------

The specification left these points open. The model takes them as follows.

#. A loss bit 0 for a departed retransmission with a later echo on the
   retransmit path closes the packet without an event, and ``B`` passes it
   like any closed packet (section 4.1). The specification returns it to
   idle.
#. A check answer changes the packet only while it is still pending in the
   window. Any other answer is dropped, because the scheduler may have taken
   a newer ACK point while the buffer manager's still lags (section 4.2).
#. A packet waiting for the event queue returns to idle with no event when
   the ACK point passes it.
#. A probe shows that every number below its own exists. The receiver does
   not mark the probe's own number.
#. The ACK point of a report is taken before its loss bits are applied, and
   ``B`` moves at once when a bit closes a packet.
#. The receiver's map base is its ACK point.
#. A retained answer always sends the frame, because the read is already
   registered, even if the packet was acknowledged meanwhile.

2.4 Left out
------------

The following are not in the message model:

* sender reset and session numbers, and ``NEXT_SEQ`` writes,
* parity groups and recovery from parity,
* mode commits, so the retransmit path never changes (section 5.3),
* reordering within a path,
* maps whose base lies above the receiver's ACK point (several reports for
  one map),
* the retransmit budget, pacing, the probe interval and the report FIFO,
  which only delay steps that the model already orders freely,
* wrap of the 32-bit departure time,
* a second retained packet and more than one retransmission read at a time.

3 Pipeline model
================

3.1 Contents
------------

The pipeline model follows the buffer manager as described in
``doc/unit_bufmgr.rst`` and built in ``rtl/core/jsn_bufmgr*.sv`` (five stages,
issue register in front of the address stage, write errors by rewind of
``head`` and a count of commits to discard). Both were read again before the
results below were taken. The RTL names its stage registers ``s0_q`` to
``s3_q`` for stages 1 to 4.

Each clock step does the work of one cycle. The operation in stage 1 reads
the pointer table, the operation in stage 3 searches the table of reads in
flight (an alloc) and runs, the operation in stage 4 fills or frees its read
table entry, and a read done that arrived in the cycle clears its entry at
the end of it. The issue logic then picks one request by the fixed priority
commit, ACK, grant of port 0, grant of port 1, retransmit check, alloc, age
scan, among the requests whose stream is not in stages 1 to 3. A grant or
check is issued only while an entry is neither valid nor reserved, and
reserves it at issue.

The alloc waits in its holding register as in the RTL. When its victim slot
is read it waits for the read done of that tag, unless that read done came in
the same cycle, and otherwise it waits for another operation of its stream in
stage 4. The pointer table of the main stream is written in stage 3 rather
than stage 4. No operation of the stream reads it in between, which the model
asserts at every table read, so the two are the same.

The main stream takes every operation. A second stream takes only grants,
which is all it needs to share the read table and the issue slot with the
main stream. The read engine returns the last beat of a read at any time and
then gives its read done, one per cycle. The checker keeps its own view of
every slot (free, being written, committed, sent with its sequence number,
or still written by a packet to be discarded) and of every read.

The segmenter keeps the slots of its packets in allocation order, up to
``2N - 1`` of them (``N`` live and ``N - 1`` to be discarded), and hands each
commit over with or without a write error, chosen freely. Any number of
errors in a row, an error on a packet already being discarded, a second
failure of the failed slot and an error under a waiting drop-oldest alloc
are therefore all reached. The stop itself is a matter of the ingest and is
not modelled, so the segmenter goes on allocating after it.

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
     - ``Cfg.num_reads_tracked``
   * - Grant ports
     - 2
     - 2
   * - Streams
     - 1 full, 1 with grants only
     - 128
   * - Optional requests waiting at once
     - 1
     - one per source
   * - Packets being written
     - 3 (``2N - 1``)
     - ``N`` per stream plus those to discard

Allocs, retransmit checks, age scans and grants of the second stream start
only while no other of them waits. Commits, grants of the main stream and
ACKs are never held, because a held alloc waits for them. The pacer asks for
no grant while the ACK point or a waiting retransmit check lags ``next_seq``
by more than 2, which keeps serial comparison valid modulo 16. The main
stream is stored rotated so that ``tail`` and ``next_seq`` are zero. Both
overflow policies are checked, one per start state.

With two optional requests waiting at once the run took 298 s under
``make model`` (7,937,833 states), too close to the limit, so the limit is
one. An alloc and a retransmit check therefore never wait at the same time,
and a check that meets a reclaim of its slot is not covered. An alloc still
meets the reads of first departures and of checks that were registered
before it.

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
   * - No table read of a stream before its previous write
     - At every table read in stage 1
   * - ``tail <= send <= commit <= head``, ``head - tail <= N``
     - Invariant
   * - Retained slots hold consecutive sequence numbers, the slot of ``q``
       is ``send - (next_seq - q)``
     - Invariant, and at every retransmit check that finds ``q`` retained
   * - Unsent slots committed or being written, grants only of committed
       slots, drops only of committed packets
     - Invariant and assertions
   * - A live commit names the commit point and a written slot, a discarded
       commit never does
     - At every commit
   * - Packets being written number ``head - commit`` plus the count to
       discard
     - Invariant
   * - No slot still written by a discarded packet is read
     - Invariant
   * - Every read holds its own entry, a reserved entry belongs to a grant or
       check in the pipeline, an entry is filled only when reserved
     - Invariants and assertions
   * - No operation lost
     - Invariant (an issued request is in stages 1 to 3 until it completes
       or waits again)
   * - The pipeline can drain
     - Liveness (every request served and every read done from every state)

3.3 Left out
------------

The following are not in the pipeline model:

* the packet numbers, the drop event counts and the stop of a stream, which
  are covered only by ``make test-bufmgr``,
* probes, mode commits, status reads, ``NEXT_SEQ`` writes, configuration
  writes and the window base,
* the register request classes, the promotion after 15 cycles and the scan
  schedule. An age scan is a plain request that releases the oldest retained
  slot, without the checkpoint queue,
* the full ring state of the second stream,
* fairness. Liveness is checked as reachability, so it finds a path on which
  every request is served. A copy in which the read done of the same cycle
  is ignored, so the alloc waits for a later read done of its tag, still
  passes, because a later grant can reuse the tag.

4 Counterexamples
=================

Each counterexample is given with its stimulus, the expected and the seen
outcome, and the test that should cover it. Sequence numbers are absolute.

4.1 Stale report after a delivered retransmission
-------------------------------------------------

**Stimulus.** Found with the rule of section 7.6 as written (retransmitted,
bit 0, condition met, to idle). Packet 0 leaves on path 0 and is lost, packet
1 leaves on path 1 and is delayed. A probe (sequence number 2) reaches the
receiver, which marks 0 and 1. Report R1 makes both pending. The check of 0
answers "left the ring", the check of 1 answers "retained" and its
retransmission departs on path 0. The receiver sends report R2, still
marking 1. The retransmission of 1 arrives, then a probe on path 0, and the
receiver sends R3 with 1 present and an echo later than the retransmission.
R3 arrives and packet 1 returns to idle. R2 arrives and its bit for 1 makes
it pending again.

**Expected.** No second retransmission of 1, because its retransmission was
delivered.

**Seen.** The check of 1 answers "retained" and 1 is granted a second time
(147,514 states, copy ``idle_on_zero``). The RTL
(``rtl/core/jsn_retx_window.sv``) applies the same rule. With the adopted
rule (closed with no event) the run passes.

**Test.** Two-path stream, drop q-1 so the ACK point stays below q, delay the
first copy of q on path B. Let the receiver send a report marking q before
the retransmission of q arrives and hold it. Deliver the retransmission and a
probe on path A, deliver a report showing q present with the later echo, then
release the held report. Expected: ``RETX_GRANTED`` counts q once and no
second retransmission of q appears on the wire.

4.2 Check answer after the ACK point passed the packet
------------------------------------------------------

**Stimulus.** A copy applies "left the ring" to the checked packet whatever
its state. Packet 0 is marked and pending and its check is issued. A report
moves the ACK point past 0 while the buffer manager's ACK point still lags,
and the check answers "left the ring".

**Expected.** No unrecoverable event for an acknowledged packet.

**Seen.** An event for 0 below the ACK point (7,225 states, copy
``answer_any``). Section 10 of the specification says that the answer
applies after the report, but not that it is then dropped.

**Test.** Report q lost after q has left the ring, then a report with ACK
point q+1 that reaches the scheduler while the check of q is in the buffer
manager. Expected: no unrecoverable event for q and ``UNRECOVERABLE``
unchanged.

4.3 Stream that stops without probes
------------------------------------

**Stimulus.** A copy lets the stream send three packets and stop, and sends
no probe. The last packet is lost.

**Expected.** Every packet settles.

**Seen.** Liveness fails (6,621 states, copy ``stop_no_probe``). The receiver
never learns the last number, so it never marks it. The same copy with probes
passes (578,919 states, copy ``stop_probe``). In the model of ``make model``
new data can always follow, so its liveness check does not need probes.

**Test.** A stream sends three packets and stops, and the MAC sink drops the
last one. Expected: a probe on path A, one retransmission or one
unrecoverable event for the last packet, and the receiver's ACK point at
``next_seq``.

4.4 Pipeline counterexamples of the first plan
----------------------------------------------

The two cases below were found by the pipeline model of the first plan. Both
rules are in the current buffer manager (drop-oldest waits for a commit, and
an entry is reserved at issue), and the current model passes with them.

4.4.1 Drop-oldest with nothing committed
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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

4.4.2 One entry taken by two reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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

5 Rules removed in copies
=========================

To show that a rule is needed, it was changed in a copy of the message model
and the copy was run by hand with ``rumur`` and ``cc -O2 -mcx16`` outside
``make model``, at the sizes of section 2. These are deliberate faults for
this check only. The results are listed in the table below.

.. list-table:: Rules removed from the message model
   :header-rows: 1
   :widths: 18 42 40

   * - Copy
     - Change
     - Result
   * - ``idle_on_zero``
     - Bit 0 with the re-arm condition returns the packet to idle (the
       rule as written)
     - Retransmission sent again after the earlier one arrived (section 4.1)
   * - ``rearm_any_path``
     - Re-arm also from reports of the other path
     - Retransmission sent again while the earlier one may arrive (10,483
       states)
   * - ``rearm_granted``
     - Loss bit re-arms a retransmission granted but not departed
     - Second read of a slot already being read (13,580 states)
   * - ``answer_any``
     - "Left the ring" applied whatever the packet's state
     - Event for an acknowledged packet (section 4.2)
   * - ``stop_no_probe``
     - No probes, stream stops after three packets
     - Liveness (section 4.3)
   * - ``answer_not_pending``
     - "Left the ring" applied to any packet still in the window
     - None (558,517 states). A packet in the window at the answer is
       always still pending, so this copy changes nothing
   * - ``no_window_limit``
     - Loss bits at or beyond ``B + 2`` not ignored
     - None (558,517 states). See section 8

Two copies of the pipeline model were run the same way. Stalling a stream
only in stages 1 and 2 gives a table read before the stream's last write
(1,762 states, copy ``pipe_stall12``). Ignoring a read done in the cycle of
the alloc's search passes (7,937,833 states with two optional requests, copy
``pipe_lost_wake``), for the reason given in section 3.3. The copies of the
first plan's pipeline model were not run again. A copy in which a write
error of a packet being discarded also sets ``head`` back, to that packet's
slot, fails the invariant that unsent slots are committed or being written
(4,640 states, copy ``pipe_rewind_twice``).

6 Results
=========

The results of ``make BUILD=build_model model`` are listed in the table
below. The times were measured by ``make model`` on a machine shared with
other jobs (load average 6 to 12 on 8 cores) and vary with its load. The
message model took 118 s and 101 s in the two runs of ``make model``.

.. list-table:: Model runs
   :header-rows: 1
   :widths: 28 18 18 12 24

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - ``jsn_bufmgr_pipe``
     - 3,440,107
     - 10,098,400
     - 219 s
     - No error
   * - ``jsn_protocol``
     - 558,517
     - 4,634,683
     - 101 s
     - No error
   * - ``jsn_retx_pipe``
     - 1,382,266
     - 4,285,682
     - 115 s
     - No error

The ``jsn_retx_pipe`` row was measured by ``make model-jsn_retx_pipe`` alone,
with a load average of about 33 on 8 cores.

7 Cases reached
===============

The cases reached in the same runs are listed in the table below, with the
number of states in which each holds.

.. list-table:: Cases reached
   :header-rows: 1
   :widths: 20 60 20

   * - Model
     - Case
     - States
   * - Pipeline
     - Alloc waits for the read done of its victim
     - 11,200
   * - Pipeline
     - Read done in the cycle of the alloc search
     - 9,720
   * - Pipeline
     - Held alloc woken by a read done
     - 43,552
   * - Pipeline
     - Held alloc woken by another operation
     - 29,267
   * - Pipeline
     - Reclaim of the oldest retained slot
     - 5,694
   * - Pipeline
     - Drop of the oldest unsent packet
     - 3,150
   * - Pipeline
     - Drop-oldest waits for a commit
     - 1,620
   * - Pipeline
     - Alloc refused under backpressure
     - 4,770
   * - Pipeline
     - Write error with a packet behind it
     - 7,356
   * - Pipeline
     - Write error of a packet being discarded
     - 9,438
   * - Pipeline
     - Failed slot fails again
     - 33,126
   * - Pipeline
     - Write error frees the slot a drop-oldest alloc waits for
     - 360
   * - Pipeline
     - Alloc of the failed slot
     - 5,094
   * - Pipeline
     - Grant held, every entry valid or reserved
     - 526,374
   * - Pipeline
     - Two reservations in flight
     - 5,952
   * - Pipeline
     - Grant finds nothing to send
     - 24,560
   * - Pipeline
     - Retransmit check of a retained packet
     - 4,044
   * - Pipeline
     - Retransmit check of a packet no longer retained
     - 27,324
   * - Pipeline
     - Slot released while its read is in flight
     - 276,778
   * - Pipeline
     - Main stream issued again in its write stage
     - 1,044,374
   * - Message
     - Late report with an older ACK point
     - 67,804
   * - Message
     - Loss map that starts below the window base
     - 186,414
   * - Message
     - Loss bit at or beyond base plus the window
     - 41,728
   * - Message
     - Loss map across the sequence wrap
     - 309,044
   * - Message
     - Report for a retransmission granted but not departed
     - 16,210
   * - Message
     - Stale report against a retransmission that left
     - 128,962
   * - Message
     - Report re-arms a lost retransmission
     - 63,620
   * - Message
     - Report shows a retransmission delivered
     - 23,738
   * - Message
     - Two retransmissions awaiting outcome
     - 46,016
   * - Message
     - Two departure records
     - 39,906
   * - Message
     - Loss map that covers a closed packet
     - 26,933
   * - Message
     - Event waits for the queue
     - 121,933
   * - Message
     - ACK point passes a packet waiting for the queue
     - 36,368
   * - Message
     - Retransmit check below the ACK point
     - 14,086
   * - Message
     - Retransmit check of a packet that left the ring
     - 102,915
   * - Message
     - Retransmission of an acknowledged packet granted
     - 72
   * - Message
     - New packet waits for a retransmission read
     - 13,886
   * - Message
     - Receiver waits on a closed packet
     - 78,304
   * - Message
     - Unrecoverable packet delivered by a late copy
     - 6,193
   * - Message
     - First retransmission while the original is in flight
     - 4,368

8 Open points
=============

* The rule that ignores loss bits at or beyond ``B + 1,024`` is reached but
  not shown to be needed. Maps start at the receiver's ACK point, which is at
  or below ``B``, so the bit of ``B`` is always applied before the bit 1,024
  above it that shares its window entry. Only a map whose base lies above the
  ACK point (one of several reports for a long map) can reach the entry
  first, and the model has none. The rule still needs a directed test.
* The retransmit path is path A of the active mode when the report is taken.
  After a mode commit that changes path A, a report of the new path with an
  echo later than a retransmission that left on the old path re-arms it
  while it may still arrive. The RTL compares the report's path with the
  current path A in the same way. This is reasoned, not checked, because
  the model has no mode commits.
* The receiver of section 7.9 marks packets whose first copy is still in
  flight on the other path. This causes first retransmissions of packets
  that arrive anyway (reached) and unrecoverable events for packets that
  arrive late (reached). Neither breaks a rule, but software must accept an
  event for a packet that the receiver has.
* The re-arm rule relies on each path delivering in departure order. A path
  that reorders can overtake a retransmission with a later frame, and the
  packet is then sent once more. This is reasoned, not checked.
* The limit of 12 retransmissions awaiting outcome is not reached, and
  neither are sender reset, sessions, parity recovery and the wrap of the
  departure time (section 2.4).
* The pipeline model leaves out a retransmit check meeting a reclaim of its
  slot, the stop of a stream after a second failure of its failed slot, the
  packet numbers and the event counts (section 3). The numbers and counts
  are checked by the unit testbench against its reference model.
* The pipeline model took 219 s of its 300 s limit on a loaded machine
  (section 6), so a further source of requests will need a smaller model.

9 Retransmit pipeline model
===========================

9.1 Contents
------------

The retransmit pipeline model follows the window engine of
``doc/unit_retx.rst`` (section 2) cycle by cycle. An operation is chosen in
stage C in the fixed order close, check answer, report, selection. A choice
of the stream in the context register goes on to execute in the same
cycle. A choice of another stream reads the context and ``N`` RAMs in L1,
in the cycle after the choice, together with the write-back of the register
when it was changed, and fills the register in L2. These are the stages of
the RTL, which registers the chosen stream before the RAM read. A report
executes in two cycles (handshake with the record read, then the base move
and the map), the other operations in one.

Data grants of either stream arrive in any cycle, enter the grant register
and reach the ``N`` RAM one cycle later. A load forwards ``N`` from the grant
register when it names the loaded stream and takes the grants of L1 and L2
at L2, as the RTL does. Departures of retransmissions are stamped through a
one-entry register behind allocations, the event register loads from the
wait RAM and is offered only while no report of its stream waits or runs,
and a taken event is closed through the close register.

The main stream takes every operation. The other stream takes grants and
one report, which is enough to move the register away from the main stream
and force loads and write-backs. The sizes are listed in the table below.

.. list-table:: Retransmit pipeline model sizes
   :header-rows: 1
   :widths: 45 25 30

   * - Item
     - Model
     - Full size
   * - Sequence numbers in the window
     - 2
     - 1,024
   * - Departure records per stream
     - 1
     - 12
   * - Ports holding a check
     - 2
     - 2
   * - Streams
     - 1 full, 1 with grants and a report
     - 128
   * - Reports of the main stream
     - 2
     - any
   * - Departure times
     - 12, renumbered after every step
     - 2^32

9.2 Checks
----------

The checks are listed in the table below.

.. list-table:: Retransmit pipeline model checks
   :header-rows: 1
   :widths: 45 55

   * - Check
     - Where
   * - A load returns the stream's last written context
     - At L2
   * - ``N`` in the register is the stream's ``N`` before the grant of the
       cycle
     - At every execute step
   * - A stamp marks only the record of its own packet
     - At every stamp
   * - No re-arm before the retransmission departed and the echo is later
     - At every re-arm
   * - No second read of a packet whose retransmission has not departed
     - At every retained answer
   * - Every event names the waiting packet, one event per packet
     - At every event taken
   * - One record per retransmitted packet, its record busy, no check for a
       waiting stream
     - Invariants
   * - The engine can drain
     - Liveness (a state with no request, answer, event or check reachable)

9.3 Left out
------------

The following are not in the retransmit pipeline model:

* the shadow register, its prefetch and the swap,
* ``NEXT_SEQ`` writes, probes, the probe scan and the ACK output,
* the window words, their valid bits and hints, the walk and map word steps
  and the zero writes. Codes are kept per sequence number and a report's
  base move and map take one step,
* the round robin over streams, the budget and the registered path and
  lengths of the candidate. A selection is wanted two cycles after the main
  stream asks for one, for the pick and the budget compare, and a mode
  commit changes the path of the next selection only,
* charges, claims, counters and rejected ACK points,
* more than one record and two sequence numbers, so the record limit is
  never reached.
