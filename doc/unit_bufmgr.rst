==========================================
Buffer manager (``jsn_bufmgr``)
==========================================

1 Design
========

The buffer manager keeps the ring pointers of every stream and is the only
unit that changes them. Every request that reads or writes the state of a
stream (alloc, commit, departure grant, retransmit check, ACK point, mode
commit, status read and the age scan) is one operation in a four-stage
pipeline. One operation enters the pipeline per cycle, and an operation on a
stream is not issued while another operation on the same stream is in the
pipeline. The operations of a stream therefore run strictly one after the
other, so a grant and a reclaim of one slot cannot race, and no state is
forwarded between stages.

The per-stream state is held in two RAMs behind ``jsn_ram_1r1w``, the pointer
table and the ring configuration store. Reads of the same slot in flight are
tracked in a small flop table that every alloc searches in parallel. The void
slots left by write errors are kept in a second flop table of eight entries,
shared by every stream and searched by every operation. Release by age uses a
queue of five checkpoints per stream, kept in the pointer table, and a scan
that visits every stream holding checkpoints.

The unit is split into the modules in the table below.

======================= ===========================================================
Module                  Content
======================= ===========================================================
``jsn_bufmgr``          Holding registers, pipeline registers, table RAM, outputs
``jsn_bufmgr_arb``      Issue priority, per-stream stall, age scan schedule
``jsn_bufmgr_ops``      Operation logic of stage 2
``jsn_bufmgr_age``      Checkpoint queue step of a grant or a scan
``jsn_bufmgr_inflight`` Table of reads in flight
``jsn_bufmgr_void``     Table of void slots
``jsn_bufmgr_cfg``      Decode of the configuration bus and the configuration RAM
``jsn_bufmgr_pkg``      Table layout, operation and result types, serial arithmetic
======================= ===========================================================

2 Ports
=======

Every port is listed in the table below. The types are those of ``jsn_pkg``.
Directions are seen from the unit.

================== === =================== =======================================================
Port               Dir Type                Function
================== === =================== =======================================================
``clk``, ``rst_n`` in  logic               Clock and asynchronous reset
``time_i``         in  ``time_t``          Tick pulse and tick counter
``cfg_wr_valid_i`` in  logic               Configuration write, one cycle
``cfg_wr_i``       in  ``cfg_write_t``     ``RING_*`` and ``RETENTION`` are used
``alloc_req_*``    in  ``alloc_req_t``     Slot request of the ingest, valid and ready
``alloc_rsp_*``    out ``alloc_rsp_t``     Slot and address, valid only, in request order
``commit_*``       in  ``commit_req_t``    Commit of the ingest, valid and ready
``grant_req_*``    in  ``grant_req_t``     Departure grant of the pacer, valid and ready
``grant_rsp_*``    out ``grant_rsp_t``     One response per grant, in order
``retx_req_*``     in  ``grant_req_t``     Retransmit check, valid and ready
``retx_rsp_*``     out ``grant_rsp_t``     One response per check, in order
``read_req_*``     out ``frame_req_t``     Read of every ``GrantOk``, valid only
``read_done_*``    in  ``read_done_t``     Last beat of a registered read, valid only
``ack_*``          in  ``ack_t``           ACK point, valid and ready
``mode_commit_*``  in  ``mode_commit_t``   Active mode, valid and ready
``status_req_*``   in  stream              Status read, valid and ready
``status_rsp_*``   out ``stream_state_t``  Status, valid only
``sendable_*``     out ``sendable_note_t`` Commit (``dropped`` 0) or drop-oldest (``dropped`` 1)
``event_*``        out ``event_t``         ``EvDropOldest`` and ``EvDropWrite``
``count_o``        out ``count_pulse_t``   ``DROP_OLDEST``, ``PACKETS_GRANTED``, ``EARLY_RECLAIM``
================== === =================== =======================================================

The alloc and commit ports load a holding register and are ready when it is
empty. The grant, retransmit, ACK, mode commit and status ports are ready in
the cycle their operation is issued, which is combinational from the request.
Every ready is low while ``rst_n`` is low, and from the first cycle after
reset the ports are held off only by the rules of section 4.

3 Operations
============

3.1 Pointers
------------

Each stream holds the absolute slot counters ``head``, ``commit``, ``send``
and ``tail``, the next sequence number, the ACK point, the active mode and its
checkpoint queue. Every comparison of counters is made on 32-bit differences,
so the counters may wrap. The ring has ``N = 2^RING_SLOTS`` slots and is full
when ``head - tail >= N``.

3.2 Alloc
---------

An alloc takes slot ``h = head``. When the ring is full the first rule in the
table below that applies decides, and the alloc waits when none does.

===================================== ============================================ ==================================
Ring state                            Action                                        Reported
===================================== ============================================ ==================================
``tail != send``                      ``tail`` + 1, the oldest retained packet      ``EARLY_RECLAIM``
``send`` is a void slot               ``tail`` + 1 and ``send`` + 1, entry freed   Nothing
Drop-oldest and ``send != commit``    ``tail`` + 1 and ``send`` + 1                 ``EvDropOldest`` (slot), note, ``DROP_OLDEST``
Otherwise                             Wait                                          Nothing
===================================== ============================================ ==================================

In every case the alloc also waits while a read of slot ``h - N`` of the
stream is in flight. A waiting alloc has no effect at all. The response
carries the stream, ``h`` and ``RING_BASE + (h mod N) * RING_STRIDE * 64``, and
``head`` moves to ``h + 1``. The overflow policy is read from the active mode
of each attempt.

3.3 Commit and void slots
-------------------------

A commit without error moves ``commit`` and sends a sendable note. A commit
with ``write_error`` moves ``commit`` and sends ``EvDropWrite`` with its slot.
The slot becomes a void slot, which gets no sequence number and no note and
is never granted.

Slots in ``[tail, send)`` must keep consecutive sequence numbers, so a void
slot is never placed there. When ``send`` passes void slots, the retained
packets below them are released at once and each is counted with
``EARLY_RECLAIM``. A write-error commit handles its slot by the first rule in
the table below that applies.

======================================== ========================================================
Unsent slots of the stream               Action
======================================== ========================================================
None, or only void slots                 ``send`` and ``tail`` move to the slot + 1, the void
                                         slots passed leave the table
At least one packet, table entry free    The slot is recorded in the void table
At least one packet, table full          The commit waits in its holding register
======================================== ========================================================

A recorded void slot leaves the table when the first of the events below
reaches it:

* a grant finds it at ``send`` (section 3.4),
* an alloc reuses it at the front of a full ring (section 3.2),
* a write-error commit of its stream finds only void slots before its own
  slot (first row above).

The one bound is the table size. A write-error commit waits only while eight
void slots are recorded and its own stream has a committed packet before its
slot that has not been granted or dropped. The pacer holds a note for that
packet, so a grant of the stream is possible for as long as the commit
waits. The commit is tried again after every other operation on its stream
and after every freed entry, and it completes at the latest once its stream
has been granted or dropped up to its slot, because only void slots are then
left before it. It waits without end only when its stream is never granted
and its ring does not fill while no entry is freed. Every later commit of
every stream waits behind it.

3.4 Departure grant
-------------------

A grant first skips every void slot in a row at ``send``, as in section 3.3.
If ``send != commit`` it then assigns ``seq = next_seq``, moves ``send`` and
``next_seq``, registers the read of the slot, answers ``GrantOk`` and issues
the same ``frame_req_t`` as a read request. The frame carries the port,
``KindData``, the stream, ``path_a`` of the active mode as path, ``seq``,
``seq - ACK point`` saturated at 0xFFFF, the active mode, the slot, its
address and the read tag. The group fields are zero. ``PACKETS_GRANTED``
counts the grant. Otherwise the answer is ``GrantEmpty``. Disabled streams are
granted like any other.

3.5 Retransmit check
--------------------

A check of ``seq`` answers as in the table below, in serial-number order.

========================================================== ================= ====================================
Condition                                                  Answer            Effect
========================================================== ================= ====================================
``seq`` at or beyond ``next_seq``, or before the ACK point ``GrantBelowAck`` None
``d = next_seq - seq`` at most ``send - tail``             ``GrantOk``       Read of slot ``send - d`` registered
Otherwise                                                  ``GrantLeftRing`` None
========================================================== ================= ====================================

A ``GrantOk`` check answers with ``KindRetx``, the requested ``seq`` and the
same fields as a grant, and issues the read request.

3.6 ACK point, mode commit and status
-------------------------------------

An ACK point ``a`` is taken when it is after the current one and not after
``next_seq``. It then moves ``tail`` up to ``send - (next_seq - a)`` if that is
above ``tail``. Other ACK points are accepted and ignored.

A mode commit stores the mode as the active mode. Its handshake completes when
it is issued, and every later operation on the stream sees the new mode,
because the stream stays busy until the mode is written. A status read
answers with ``head``, ``commit``, ``send``, ``tail`` and ``next_seq`` after
every earlier operation on the stream.

3.7 Responses
-------------

Responses leave in issue order, four cycles after the operation is issued. A
response other than ``GrantOk`` carries the port, the kind, the stream and the
requested sequence number (zero for a grant) and zero in every other frame
field. The notes, events and counter pulses of an operation leave in the same
cycle as its response would.
``EARLY_RECLAIM`` may count several packets for one operation, so its
increments are queued and pulse one per cycle.

3.8 Read done
-------------

A read done clears the entry of its tag in the cycle after it arrives. It
needs no pipeline slot, because the table of reads in flight is in flops and a
read done touches no per-stream state, so it needs no queue either.

4 Pipeline
==========

4.1 Stages
----------

The stages are listed in the table below.

===== ============ =================================================================
Stage Name         Work
===== ============ =================================================================
0     Issue        Priority pick, stall check, pointer and configuration RAM read
1     Read         RAM data registered, alloc victim slot ``head - N`` computed, void table search
2     Operation    Operation logic, search of the reads in flight, holding register update
3     Write        Pointer table write of the changed field groups, read and void table update, slot address
===== ============ =================================================================

The outputs are registered after stage 3. An operation on a stream is not
issued while the stream is in stage 1, 2 or 3, so one stream takes at most
one operation every four cycles and a read never meets a write of the same
stream. The separate read stage gives the RAM access (5.3 ns for a two-port
macro at the slow corner) and the operation logic a cycle each.

4.2 Issue priority
------------------

One operation is issued per cycle, in the order below, among the requests
whose stream is free:

1. the age scan, when it is due (section 6.4),
2. a retransmit check, alloc, mode commit or status read that has waited 15
   cycles, in this order,
3. commit, ACK point, grant, retransmit check, alloc, mode commit, status
   read, age scan.

Rule 2 keeps a steady flow of higher requests on one stream from holding off
a lower one for good. A grant or retransmit check is not issued while every
entry of the read table is valid or reserved. Its entry is reserved at issue
and kept or freed in stage 3.

4.3 Holding registers
---------------------

The alloc and the commit each wait in a holding register. A held request
that fails in stage 2 is not issued again until something can have changed:

* an alloc that found its victim slot in flight waits for the read done of
  that tag,
* any other alloc waits for another operation on its stream or a
  configuration write,
* a held commit waits for another operation on its stream or a freed void
  table entry.

A waiting request therefore takes no pipeline slots from the operations that
free the ring.

5 Tables
========

5.1 Pointer table
-----------------

The pointer table holds one word per stream, with the fields in the table
below.

======================================== ==== =====================================
Field                                    Bits Use
======================================== ==== =====================================
``head``, ``commit``, ``send``, ``tail`` 128  Slot counters
``next_seq``                             32   Next sequence number
``ack_point``                            32   ACK point
``mode``                                 41   Active mode (``mode_t``)
Checkpoint head and count                6    Checkpoint queue position
Checkpoints                              320  Five entries of send counter and tick
======================================== ==== =====================================

Each field group is written only when it changes, so the macro columns of
unchanged fields stay idle. A stream never written since reset reads as all
zeros through a per-stream written bit, and its first write stores the whole
word. The RAM contents therefore need no reset pass.

5.2 Configuration store
-----------------------

The configuration RAM holds ``RING_BASE``, ``RING_SLOTS``, ``RING_STRIDE``,
``RETENTION`` and the checkpoint spacing ``Q`` (section 6.1) derived from it
when it is written, 97 bits per stream. Unwritten streams read as the
register reset values. A configuration write waits one cycle in a two-entry
queue when the pipeline reads the same stream in that cycle, because the
two-port macros do not define a read of the address being written.
``CTRL`` is not used, because disabled streams are granted and retained like
enabled ones.

5.3 Storage choice
------------------

At full size the two RAMs hold 128 x 559 and 128 x 97 bits (83,968 bits).
They map to 18 and 4 two-port macros of 256 x 32, about 2.1 mm2 from the macro
areas in the wrapper. As flops the same state needs 83,968 flops of 49 um2
(4.1 mm2) and a 128-to-1 read multiplexer for each of 656 bits, about 1 mm2
more, and every flop is clocked. One operation per cycle needs one read
and one write port, which the two-port macro gives without arbitration.

5.4 Reads in flight
-------------------

The read table has ``Cfg.num_reads_tracked`` entries of valid, reserved,
stream and absolute slot. The tag of a read is its entry index. Grants and
retransmit checks reserve an entry at issue and fill it in stage 3. The alloc
compares its stream and victim slot with every entry in stage 2. Two reads of
one slot (a first departure and its retransmission) may be in flight at
once, in two entries.

5.5 Void slots
--------------

The void table has ``VoidSlots`` entries (8, set in ``jsn_bufmgr_pkg`` for
every configuration) of valid, stream and absolute slot, 40 flops each. In
stage 1 every entry of the stream subtracts ``send`` from its slot, and the
offsets below eight give the run of void slots in a row at ``send``. Stage 2
uses the run and a free bit. Stage 3 writes a recorded slot to the lowest free
entry and clears the entries whose offset lies below the number of void slots
the operation passed.

Only operations on a stream change its entries, and the previous one has
left stage 3 before the next is read, so the search needs no forwarding.
Commits wait one at a time in the holding register, so an entry written in
stage 3 never meets a write-error commit in stage 2.

6 Release by age
================

6.1 Checkpoints
---------------

A checkpoint ``(S, T)`` states that every packet below slot ``S`` left at
tick ``T`` or before. The queue holds up to five checkpoints in tick order.
Its newest entry stays readable after it is released and is called the mark.
With retention ``R`` ticks the spacing is ``Q = floor(R/4) - floor(R/64)``.
Ticks are compared as 32-bit differences, so the tick counter may wrap.

* A grant at tick ``now`` pushes ``(send after the grant, now)`` when
  ``now - T(mark) >= Q`` or the queue is empty.
* Packets granted within ``Q`` of the mark stay uncovered. The first grant or
  scan at ``T(mark) + Q`` or later closes their window with ``(send,
  T(mark) + Q)``, which is pushed before the grant's own checkpoint.
* The scan releases every checkpoint with ``now - T >= R`` and sets ``tail``
  to the highest of their ``S`` when that is above ``tail``.
* A push to a full queue replaces the newest entry. The entry then covers
  later packets only, so nothing is ever released early.

6.2 Bound
---------

Let ``D`` be the largest number of tick steps between two visits of the scan
to a stream. A checkpoint covers only packets that left at or before its
tick, so no packet is released before ``R``. A packet that left at ``t`` is
covered by a checkpoint with tick ``t`` or ``T(mark) + Q <= t + Q``, and the
scan reaches that checkpoint within ``D - 1`` ticks after it expires. The age
at release is therefore

   ``R <= age <= R + Q + D - 1``.

With the ``Q`` above this is at most ``1.25 R`` whenever ``D <= floor(R/64) +
1``. Pushes are at least ``Q`` apart and an entry lives at most ``R + D - 1``
ticks, so a push finds at most ``floor((R + D - 1)/Q)`` live entries. Under
the same condition on ``D`` that is at most four for every ``R`` from 16 to
2^24 - 1, so the queue of five never fills and the replacement rule is never
used. The ``ops`` run of section 9 checks both statements for every such
``R``.

6.3 Stopped streams
-------------------

When a stream stops sending, its last packets are covered by the window
close of the next scan visit, and the scan keeps visiting while the stream
holds checkpoints or uncovered packets. A stream with neither is not
scanned.

6.4 Scan schedule
-----------------

The scan visits each scanned stream at most once per tick value, round robin
from the last stream visited. It takes idle issue cycles, and it takes the
first place after three cycles without a visit. A visit is therefore issued
at most four cycles after the previous one, or seven when the stream to visit
is still in the pipeline. The next stream to visit is held until it is
visited, so a due scan never moves to another busy stream. From a tick pulse,
every stream is therefore visited within ``L = 7 n + 1`` cycles for ``n``
scanned streams, which gives

   ``D <= 1 + floor(L / TICK_DIV)``.

The bound of section 6.2 holds for every ``R`` of 16 ticks or more when ``L``
is below ``TICK_DIV``. The resulting limits are shown in the table below for
the worst case, every stream scanned under a full pipeline.

==================== ========== ============== ========================================
Configuration        Streams    ``L`` (cycles) ``R`` for the 1.25 R bound
==================== ========== ============== ========================================
``JsnCfgSmall``      8          57             16 or more with ``TICK_DIV`` of 58 or more
``JsnCfgFull``       128        897            16 or more with ``TICK_DIV`` of 898 or more
``JsnCfgFull``       128        897            896 or more with ``TICK_DIV`` of 64
==================== ========== ============== ========================================

An idle pipeline visits one stream per cycle, so ``L`` is then ``n + 1``.

7 Reset
=======

Reset clears the holding registers, the pipeline, the read table, the void
table, the written bits of both RAMs, the scan state and the counter queue.
Every stream then reads as zero pointers, an empty checkpoint queue, mode 0
and the register reset values of its ring configuration.

8 Timing
========

The operation logic of stage 2 (``jsn_bufmgr_ops`` with its checkpoint step)
was synthesized alone with Yosys and ABC for the slow IHP SG13G2 corner
(1.08 V, 125 C) and timed with OpenROAD after ``repair_design`` without
placement, with its inputs 0.5 ns after the clock. The longest path arrives
at 18.1 ns against a 15.6 ns cycle. It includes two nets of fanout 65 that
were left unbuffered and take 6.7 ns together, and about 13 ns remain once
they are buffered. The read table search and the field group compares of
stage 2 were not part of this run. The figure is an estimate, not a sign-off
result. It was taken before the void table was added, which changes the
``send`` arithmetic of stage 2 and adds the table search to stage 1, and
it has not been taken again.

9 Verification
==============

``make test-bufmgr`` builds two testbenches and runs the cases in the table
below. Every run starts from random flop and RAM contents.

=================== ================================================================================
Run                 Content
=================== ================================================================================
``directed``        Grant and alloc of one stream in one cycle in both orders, a reclaim that waits
                    for a read, a retransmit check meeting a reclaim of its slot in both orders, ACK
                    points beyond ``next_seq`` and moving back, two write errors behind an unsent
                    packet, a void slot reused by a full ring, drop-oldest waiting for a commit,
                    backpressure, release by age, reset with requests in the first cycle after it,
                    and the void slot cases below
``random-1`` to 6   Random traffic on 8 streams with rings of 2, 4 and 8 slots, random read-done
                    delays, write errors, mode changes, resets in mid-traffic (run 4), tick periods
                    of 64, 32 and 16 cycles, and a grant, retransmit check and status read waiting
                    in every cycle (run 6), where most scan visits take their guaranteed place
``random-7``        As run 1 with 25% write errors, and streams 0 to 2 on rings of 16 slots with
                    drop-oldest and without grants in every other period of 3,000 cycles, so that
                    the table fills, commits wait and drop-oldest passes void slots
``ops``             Serial comparison, retransmit checks and ACK points across the sequence wrap,
                    and release by age across the tick wrap at several ``R`` and ``D``
=================== ================================================================================

The void slot cases of the ``directed`` run are listed in the table below.
No stream is granted until the step that says so, and after each group of
commits a status read of every stream is compared with the model.

============================================= ============================================================
Case                                          Expected
============================================= ============================================================
10 packets on a ring of 32, write errors on   No commit waits, 8 sendable notes, ``EvDropWrite`` with
packets 3 and 6                               packets 3 and 6
12 packets, write errors on packets 2, 7 and  No commit waits, then grants skip packet 2 and the pair 7 and
8, behind two retained packets                8 and release the retained packets
Write errors with nothing or only void slots  Skipped at commit, three times, without a table entry
unsent
Write errors on two streams, interleaved      No commit waits, then grants on both streams
Eight void slots on four streams              The table is full, and a write error with nothing unsent
                                              still completes
A ninth write error behind an unsent packet   Waits, then completes when its own stream is granted
A ninth write error again                     Waits, then completes when a grant of another stream frees
                                              an entry
Grants of every stream, one more packet each  The table is empty, counter totals as predicted
Drop-oldest on a full ring of 4 with a void   The void slot is reused without an event, the table is empty
slot at packet 1
============================================= ============================================================

The reference model (``dv/bufmgr/jsn_bufmgr_ref_pkg.sv``) follows sections 3
and 6.2. It predicts every response, note, event and counter total. The time
of an alloc, a held commit and a release by age is the design's choice, so
the testbench observes it (the alloc response, the commit note or event, and
the scan decision in stage 2) and the model checks that it was allowed then,
and that no alloc or commit waits longer than 200 cycles once allowed. A
write-error commit that fails in stage 2 must belong to a stream for which
the model counts a noted packet not yet granted or dropped. Every
released packet is checked against ``R <= age <= 1.25 R``, and every retained
packet must be gone by ``1.25 R``.

10 Assertions
=============

The assertions at the end of the modules are listed in the table below.

========================== =========================================================
Assertion                  Checks
========================== =========================================================
``a_*_stable``             Valid held and data stable until ready, on every input port
``a_ready_low_in_reset``   No ready in reset
``a_commit_in_order``      A commit names the stream's ``commit`` slot
``a_pointer_order``        ``tail <= send <= commit <= head`` after every operation
``a_ring_bound``           ``head - tail <= N`` after every alloc
``a_void_unsent``          Every void slot lies in ``[send, commit)`` of its stream
``a_void_not_granted``     No grant takes a void slot
``a_void_hold``            A held commit has a write error, a full table and a packet before it
``a_void_set_alone``       No commit reads the table while a slot is recorded
``a_void_set_free``        A slot is recorded only with a free entry
``a_void_unique``          No slot is recorded twice
``a_void_clear_valid``     Only valid entries are cleared
``a_checkpoint_count``     Checkpoint head and count in range
``a_alloc_not_in_flight``  No alloc of a slot whose previous occupant is being read
``a_no_double_register``   A read tag is registered only when free
``a_clear_valid``          A read done names a read in flight
``a_issue_not_busy``       No issue for a stream in the pipeline
``a_scan_gap``             A due scan with a free stream is issued
``a_scan_interval``        The held scan target is visited within seven cycles
``a_queue_no_overflow``    The configuration write queue never overflows
``a_early_debt``           The early reclaim count does not overflow
========================== =========================================================

11 Decisions and open points
============================

The design departs from the first description of the unit in the places
below, each for the reason given:

* Void slots are kept in one table of eight entries for all streams instead
  of one register per stream. With one register, a second write error of a
  stream that was not granted held the commit port for every stream.
* A write-error commit with only void slots unsent before it skips them and
  its own slot at once, so a stream that is not granted takes no entry for
  them and no grant is needed to pass them.
* A full ring reuses a void slot at ``send`` without a drop, so a void slot is
  never reported a second time as ``EvDropOldest``.
* A read stage was added before the operation stage for timing, so the
  per-stream stall covers three stages.
* A read done clears its entry directly instead of taking a pipeline slot,
  which also removes its queue.
* Lower requests that have waited 15 cycles go first, because a retrying
  alloc starved status reads of its stream in simulation.

The points in the list below are open.

* With eight void slots recorded, a write-error commit of a stream that is
  never granted and whose ring does not fill waits without end (section 3.3),
  and the commit port is blocked for every stream. The specification does not
  state this limit.
* A void slot at ``send`` with no committed packet after it stays in the table
  until the next commit of its stream. While a commit waits, that next commit
  waits behind it, so such entries are not freed by grants. Moving these void
  slots into a count in the pointer table would leave in the table only void
  slots that a grant can pass.
* A void slot that ``send`` passes releases the retained packets below it at
  once, including packets that the ACK point or the age would have kept.
* The specification states the 1.25 R bound for every ``R`` of 16 ticks or
  more. It holds only under the condition of section 6.4, which depends on
  ``TICK_DIV`` and the number of scanned streams.
* ``EARLY_RECLAIM`` also counts the retained packets released at a void slot,
  which the counter table of the specification does not mention.
* The ``ops`` run ties the void slot inputs of the operation logic to an empty
  table. The void rules are exercised by the ``directed`` and ``random`` runs.
* Grants, ACK points and commits have no starvation guard. A steady flow of
  commits on one stream could delay its grants.
* The timing of section 8 is an estimate. ``make synth`` and ``make pnr`` have
  not been run on this unit.
