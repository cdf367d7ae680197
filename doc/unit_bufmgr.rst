==========================================
Buffer manager (``jsn_bufmgr``)
==========================================

1 Design
========

The buffer manager keeps the ring pointers of every stream and is the only
unit that changes them. Every request that reads or writes the state of a
stream (alloc, commit, departure grant, retransmit check, probe, ACK point,
mode commit, status read, ``NEXT_SEQ`` write and the age scan) is one
operation in a five-stage pipeline. One operation enters the pipeline per
cycle, and an operation on a stream is not issued while another operation on
the same stream is between the address and the operation stage. The
operations of a stream therefore run strictly one after the other, so a grant
and a reclaim of one slot cannot race, and no state is forwarded between
stages.

The per-stream state is held in two RAMs behind ``jsn_ram_1r1w``, the pointer
table and the ring configuration store. Reads of the same slot in flight are
tracked in a small flop table that every alloc searches in parallel. A DRAM
write error never leaves an empty slot in the ring. The stream's head is set
back to the failed slot, and a count in the pointer table discards the
packets allocated behind it at their commits. Release by age uses a queue of
five checkpoints per stream, kept in the pointer table, and a scan that
visits every stream holding checkpoints.

The unit also forms the parity groups of every stream and path slot, answers
the parity frame grants and keeps the binding of parity contexts to streams
(section 7). Group membership is decided by the grant operation in the same
pipeline, so a group close, a grant and a mode commit of one stream never
race.

The unit is split into the modules in the table below.

======================= ===========================================================
Module                  Content
======================= ===========================================================
``jsn_bufmgr``          Issue request, pipeline registers, table RAM, write mask
``jsn_bufmgr_hold``     Holding registers of alloc, commit and ``NEXT_SEQ``
``jsn_bufmgr_arb``      Issue priority, per-stream stall, age scan schedule
``jsn_bufmgr_ops``      Operation logic of the operation stage
``jsn_bufmgr_age``      Checkpoint queue step of a grant or a scan
``jsn_bufmgr_inflight`` Table of reads in flight
``jsn_bufmgr_cfg``      Decode of the configuration bus and the configuration RAM
``jsn_bufmgr_out``      Slot address, frame and registered outputs of the write stage
``jsn_bufmgr_group``    Group RAM, slot flops, close pulses
``jsn_bufmgr_bind``     Parity context binding and commit refusal
``jsn_bufmgr_walk``     Group timeout walk, tick RAM and close request
``jsn_bufmgr_bound``    Segment bound of every stream (section 3.9)
``jsn_bufmgr_pkg``      Table layout, operation and result types, serial arithmetic
======================= ===========================================================

2 Ports
=======

Every port is listed in the table below. The types are those of ``jsn_pkg``.
Directions are seen from the unit.

========================= === =================== ==================================================================================
Port                      Dir Type                Function
========================= === =================== ==================================================================================
``clk``, ``rst_n``        in  logic               Clock and asynchronous reset
``time_i``                in  ``time_t``          Tick pulse and tick counter
``cfg_wr_valid_i``        in  logic               Configuration write, one cycle
``cfg_wr_i``              in  ``cfg_write_t``     ``SEGMENT``, ``RING_*``, ``RETENTION``, ``NEXT_SEQ`` and ``GROUP_TIMEOUT`` are used
``alloc_req_*``           in  ``alloc_req_t``     Slot request of the ingest with the packet's segment, valid and ready
``alloc_rsp_*``           out ``alloc_rsp_t``     Slot and address, valid only, in request order
``commit_*``              in  ``commit_req_t``    Commit of the ingest, valid and ready
``commit_rsp_*``          out ``commit_rsp_t``    Outcome of every commit (kept, dropped, stream stopped), valid only, in order
``grant_req_*``           in  ``grant_req_t``     Data (``KindData``) or parity (``KindParity``) grant of the pacer, valid and ready
``grant_rsp_*``           out ``grant_rsp_t``     One response per grant, in order
``retx_req_*``            in  ``grant_req_t``     Retransmit check or probe (``KindProbe``), valid and ready
``retx_rsp_*``            out ``grant_rsp_t``     One response per check or probe, in order
``read_req_*``            out ``frame_req_t``     Frame of every ``GrantOk``, valid only
``read_done_*``           in  ``read_done_t``     Last beat of a registered read, valid only
``ack_*``                 in  ``ack_t``           ACK point and window base, valid and ready
``mode_commit_*``         in  ``mode_commit_t``   Active mode, valid and ready
``mode_commit_refused_o`` out logic               Refusal, valid with ``mode_commit_ready_o``
``path_port_i``           in  port per path       ``PORT`` of every path, for the context binding
``group_close_*``         out ``group_close_t``   Closed group, one-cycle pulse, no ready
``parity_done_*``         in  ``parity_done_t``   Last parity frame of a group sent, one per port
``depart_*``              in  ``depart_t``        First beat of a frame accepted, one per port
``status_req_*``          in  stream              Status read, valid and ready
``status_rsp_*``          out ``stream_state_t``  Status, valid only
``sendable_*``            out ``sendable_note_t`` Commit (``dropped`` 0) or drop-oldest (``dropped`` 1)
``event_*``               out ``event_t``         ``EvDropOldest``, ``EvDropWrite`` and ``EvDropWriteStop``
``count_o``               out ``count_pulse_t``   ``DROP_OLDEST``, ``PACKETS_GRANTED``, ``EARLY_RECLAIM``, ``COMMIT_REFUSED``
``stat_reclaim_*``        out ``stat_stream_t``   Stream of a packet released early, amount 1, valid only
``seg_bound_o``           out 8 bits x streams    Segment bound of every stream in 64-byte units, from flops (section 3.9)
``active_o``              out logic               Clock gate request (section 9)
========================= === =================== ==================================================================================

The alloc and commit ports load a holding register and are ready when it is
empty. The grant, retransmit, ACK, mode commit and status ports are ready in
the cycle their operation is issued, which is combinational from the request.
A ``NEXT_SEQ`` write on the configuration bus loads a third holding register.
Every ready is low while ``rst_n`` is low, and from the first cycle after
reset the ports are held off only by the rules of section 4.

3 Operations
============

3.1 Pointers
------------

Each stream holds the absolute slot counters ``head``, ``commit``, ``send``
and ``tail``, the next sequence number, the ACK point, the window base ``B``,
the active mode, its checkpoint queue and the write error state of section
3.3: the ingest count ``number``, the count ``discard`` of commits to
discard and the ``watch`` bit. Every comparison of counters is made on
32-bit differences, so the counters may wrap. The ring has ``N = 2^RING_SLOTS`` slots and is full
when ``head - tail >= N``.

3.2 Alloc
---------

An alloc takes slot ``h = head``. When the ring is full the first rule in the
table below that applies decides, and the alloc waits when none does.

===================================== ============================================ ==================================
Ring state                            Action                                        Reported
===================================== ============================================ ==================================
``tail != send``                      ``tail`` + 1, the oldest retained slot        ``EARLY_RECLAIM``
Drop-oldest and ``send != commit``    ``tail`` + 1 and ``send`` + 1                 ``EvDropOldest`` (slot), note, ``DROP_OLDEST``
Otherwise                             Wait                                          Nothing
===================================== ============================================ ==================================

In every case the alloc also waits while a read of slot ``h - N`` of the
stream is in flight. A waiting alloc has no effect at all. The response
carries the stream, ``h``, ``RING_BASE + (h mod N) * RING_STRIDE * 64`` and the
packet number ``number``, and ``head`` and ``number`` move on by one. The overflow policy is read from the active mode
of each attempt.

3.3 Commit and write errors
---------------------------

Every write uses one AXI ID, so commits arrive in allocation order and the
packet of a failed write is always at its stream's commit point. Every
commit completes in the operation stage and is answered on ``commit_rsp_*``
five cycles after its issue, in the cycle its note or event leaves. A commit
is handled by the first rule in the table below that applies.

=============================== ============================================== ================================
Stream state and commit         Action                                         Reported
=============================== ============================================== ================================
``discard != 0``                ``discard`` - 1, the packet is dropped         ``dropped``
No write error                  ``commit`` + 1, ``watch`` cleared              Note
Write error, ``watch`` clear    Rewind (below), ``watch`` set                  ``EvDropWrite``, ``dropped``
Write error, ``watch`` set      Rewind (below)                                 ``EvDropWriteStop``, ``dropped``,
                                                                               ``stopped``
=============================== ============================================== ================================

A rewind drops the failed packet and every packet of the stream allocated
after it, ``k = head - commit`` packets in all. It sets ``head`` to
``commit`` and ``discard`` to ``k - 1``. Those ``k - 1`` packets are still
being written and commit next, each of them dropped whatever its own write
response, so an error on a packet already being discarded never rewinds
again. The next alloc of the stream takes the failed slot. The event
carries the failed packet's number, ``number - k``, and the count ``k``
saturated at 4,095. The ``watch`` bit marks the commit slot as one that
failed. It is cleared by the next packet that commits there, so only a
second failure of the same slot sets ``stopped``.

``discard`` never exceeds ``N - 1``, and a live commit finds it at zero, so
a rewind never meets discards of an earlier one. The slots in ``[tail,
commit)`` stay contiguous, no retained packet is released and no other
stream is held, whatever the number of write errors.

The buffer manager does not stop anything itself. The ingest discards the
stream's later transfers on ``stopped`` (``doc/unit_ingest.rst``), and counts
``WRITE_ERROR`` on every ``dropped`` answer and ``PACKETS_INGESTED`` and the
byte statistics on every other. A packet already accepted by the ingest when
its stream stops is still allocated and written, into the failed slot, and a
failure there sends another ``EvDropWriteStop``. This takes at most as many
events as the ingest has records (16).

A drop-oldest alloc that waits because every slot of a full ring is still
being written is woken by the commit of its stream. A write error of that
commit frees slots by the rewind, so the alloc takes the failed slot and no
``EvDropOldest`` is sent. The drop-oldest event number is the slot of the
dropped packet, because the packet numbers of the unsent packets are not
consecutive after a rewind and are not kept.

3.4 Departure grant
-------------------

If ``send != commit`` a grant assigns ``seq = next_seq``, moves ``send`` and ``next_seq``, registers the read
of the slot, answers ``GrantOk`` and issues the same ``frame_req_t`` as a read
request. The frame carries the port, ``KindData``, the stream, the path of
its slot in the active mode (``path_a`` for slot 0, ``path_b`` for slot 1),
``seq``, the window base ``B`` as release point, the deadline of the request,
the active mode, the slot, its address and the read tag. ``group_slot`` is
the slot of the request, and the other group fields are those of section 7.1,
or zero when the frame joins no group. ``PACKETS_GRANTED`` counts the grant.
Otherwise the answer is ``GrantEmpty``. Disabled streams are granted like any
other.

The request carries the path and slot that the pacer picked the frame for. A
grant whose path differs from the path of its slot in the active mode, or
that names slot 1 of a mode without two paths, was picked before a mode
commit that moved the stream. It answers ``GrantStale`` and has no other
effect: no pointer, checkpoint or read entry changes, and nothing is
counted. A grant for a port other than that of the stream's probe in flight
(section 3.5) answers ``GrantStale`` in the same way, and the pacer restarts
the stream as after a mode commit. A grant that is not stale and whose slot
waits for parity frames (section 7.2) answers ``GrantWait`` with the same
lack of effect. The path field of retransmit checks and probes is ignored.

3.5 Retransmit check and probe
------------------------------

A check of ``seq`` answers as in the table below, in serial-number order.

========================================================== ================= ====================================
Condition                                                  Answer            Effect
========================================================== ================= ====================================
``seq`` at or beyond ``next_seq``, or before the ACK point ``GrantBelowAck`` None
Slot of ``seq`` at or above ``tail``                       ``GrantOk``       Read of the slot registered
Otherwise                                                  ``GrantLeftRing`` None
========================================================== ================= ====================================

The slot of ``seq`` is found from ``d = next_seq - seq`` as ``send - d``,
because retained packets carry consecutive sequence numbers. A ``GrantOk``
check answers with ``KindRetx``, the requested ``seq`` and the same fields as
a grant with a deadline of zero, and issues the read request.

A request of kind ``KindProbe`` on the same port is a probe. Its ``seq`` is
the retransmit scheduler's ``N``. When it equals ``next_seq`` the probe
answers ``GrantOk`` with ``KindProbe``, ``seq = next_seq``, ``path_a``, the
release point ``B`` and the active mode, and zero slot, address, read tag and
deadline. It issues the read request, which the read engine passes to the
port's retransmit area without a DRAM read. Otherwise a data grant came
between the scheduler's ``N`` and the probe, and the probe answers
``GrantEmpty`` with no read request. A probe registers no read, moves no
pointer and is not counted. It takes a read table entry at issue like a check
and frees it in the write stage.

A granted probe is held in a register of its port, with its stream, until a
departure of kind ``KindProbe`` of that stream on the port. Meanwhile data
grants of the stream for any other port answer ``GrantStale`` (section 3.4),
so no data frame carries the probe's sequence number on another port before
the probe leaves. Data grants for the probe's own port are granted, and the
framer sends the probe ahead of them.

3.6 ACK point, window base, mode commit and status
--------------------------------------------------

An ACK point ``a`` is taken when it is after the current one and not after
``next_seq``. It then moves ``tail`` up to the slot of ``a`` (section 3.5, or
``send`` when ``a = next_seq``) if that is above ``tail``. The window base of
the same request is taken when it is after ``B`` and not after ``next_seq``,
independently of the ACK point. Other values are accepted and ignored. Both
are 0 after reset.

A mode commit stores the mode as the active mode. Its handshake completes when
it is issued, and every later operation on the stream sees the new mode,
because the stream stays busy until the mode is written. A commit refused by
the rules of section 7.4 is answered in the same cycle with
``mode_commit_refused_o`` and passes the pipeline as an operation without
effect. A status read
answers with ``head``, ``commit``, ``send``, ``tail`` and ``next_seq`` after
every earlier operation on the stream.

A configuration write of ``NEXT_SEQ`` (offset 0x34) with value ``v`` sets
``next_seq``, the ACK point and ``B`` to ``v``. It waits in its holding
register until it is issued like any other operation of its stream. The
register unit forwards it only while the ring is empty, so no retained
packet is affected.

3.7 Responses
-------------

Responses leave in issue order, five cycles after the operation is issued. A
response other than ``GrantOk`` carries the port, the kind, the stream and the
requested sequence number (zero for a grant) and zero in every other frame
field. The notes, events and counter pulses of an operation leave in the same
cycle as its response would.

Only an alloc into a full ring releases a packet early, one at a time. It
pulses ``EARLY_RECLAIM`` and sends one ``stat_reclaim_*`` pulse with its
stream and an amount of 1, in the cycle its response would leave.

3.8 Read done
-------------

A read done clears the entry of its tag in the cycle after it arrives. It
needs no pipeline slot, because the table of reads in flight is in flops and a
read done touches no per-stream state, so it needs no queue either.

3.9 Segment bound
-----------------

``SEGMENT`` may be lowered while a ring still holds packets cut at the
larger size (interface specification, section 8.3). The read engine sizes
the first burst and the read-ahead of a frame from the segment, the pacer
picks data and parity frames against the maximum frame, and the retransmit
scheduler checks and charges a retransmission at the maximum frame. Each of
them therefore uses the segment bound ``B`` of the stream, which the unit
keeps in ``jsn_bufmgr_bound`` and drives on ``seg_bound_o``. ``B`` is never
below ``SEGMENT`` or the segment of a packet in ``[tail, head)``.

The ingest sends the segment of each packet, as sampled at its first beat,
with its alloc request. The unit keeps the state in the table below per
stream, in flops. It is updated in the write stage of every operation from
the pointers after the operation, and on every ``SEGMENT`` write.

============ ====== ===================================================================
State        Bits   Meaning
============ ====== ===================================================================
``segment``  8      ``SEGMENT``, reset 128
``last``     8      Segment of every packet in ``[mark, head)``
``mark``     18     Slot of the first packet allocated at ``last``
``older``    8      At least the segment of every packet in ``[tail, mark)``
Live bits    2      ``older`` and ``last`` still count
``B``        8      ``max(segment, older if live, last if live)``, the output register
============ ====== ===================================================================

An alloc whose segment equals ``last`` changes nothing. An alloc of another
segment moves ``last`` into ``older`` (the larger of the two when ``older``
is live), and takes its own segment as ``last`` and its slot as ``mark``. An
alloc into an empty ring starts afresh. ``older`` stops counting in the
operation that moves ``tail`` to ``mark`` or beyond, and ``last`` in the
operation that empties the ring. Neither stops while a parity group of the
stream is open or waits for its parity frames (section 7.5), because a
parity frame is as long as the longest member of its group, which may
already have been released. A mark that the tail has passed moves up to the
tail. The 18 bits of ``mark`` therefore keep the sign of ``mark - tail``,
because a live mark is at most one ring of 2^16 slots ahead of the tail and
one operation moves the tail by at most one ring.

A ``SEGMENT`` write sets ``B`` at its own edge from the new value and the
live state, so a raised ``SEGMENT`` reaches the other units in the next
cycle. A packet allocated at a larger segment raises ``B`` in the cycle
after its write stage, which is the cycle its alloc response leaves and
long before it can be committed, granted or checked. ``B`` falls only when
the packets that needed it can no longer be read or grouped. A read request
therefore always finds its packet covered in the cycle it reaches the read
engine.

One larger size per stream was chosen over a count per segment size, which
would need a counter for each of 128 sizes, and over a bound that only
rises, which would hold a stream at its old maximum frame for good. After
one change of ``SEGMENT``, ``B`` is exact. After several changes with
packets of each size still in the ring, ``B`` stays at the largest of the
earlier sizes until the tail reaches the first packet of the latest size.
The state takes 52 flops per stream, 6,656 at full size, and replaces the
``SEGMENT`` copies of the read engine, the pacer and the retransmit
scheduler (3,072 flops). It has not been synthesized.

4 Pipeline
==========

4.1 Stages
----------

The stages are listed in the table below.

===== ============ =================================================================
Stage Name         Work
===== ============ =================================================================
0     Issue        Priority pick and stall check, operation registered
1     Address      Pointer and configuration RAM read from the registered stream
2     Read         RAM data registered, alloc victim slot ``head - N`` computed
3     Operation    Operation logic, search of the reads in flight, holding register update
4     Write        Pointer table write of the changed field groups, read table update, slot address
===== ============ =================================================================

The outputs are registered after stage 4. An operation on a stream is not
issued while the stream is in stage 1, 2 or 3, so one stream takes at most
one operation every four cycles. A stream in stage 4 may be issued again,
because its table write lands at the end of that cycle and the new read
follows one cycle later. The RAMs therefore never see a read and a write of
one address in a cycle. The issue register (``s0_q``) keeps the arbiter's
busy check and pick off the address pins of the pointer table and the
configuration RAM, and the read stage gives the RAM access (5.3 ns for a
two-port macro at the slow corner) and the operation logic a cycle each.

The issue register costs one cycle in every operation. A response, note or
event leaves five cycles after the issue instead of four. One stream still
takes one operation in four cycles, because the busy check covers the issue
register, the read and the operation stage, and a write lands before the
next read of its stream. The grant, retransmit, ACK, mode commit and status
readies stay in the issue cycle. The group RAM is addressed from the same
register.

4.2 Issue priority
------------------

One operation is issued per cycle, in the order below, among the requests
whose stream is free:

1. the age scan, when it is due (section 6.4) and its stream has no register
   request or promoted ACK point waiting,
2. a ``NEXT_SEQ`` write, a mode commit, a status read, in this order,
3. an ACK point that has waited 15 cycles (promoted),
4. a timeout close request (section 7.3),
5. a retransmit check or alloc that has waited 15 cycles, in this order,
6. commit, ACK point, grant, retransmit check, alloc, age scan.

A waiting register request (class 2) reserves its stream, so no request of
class 4 to 6 and no scan is issued on it. Nothing is issued in the cycle
after a mode commit or a timeout close, because either can close the groups
of both slots and their two close pulses leave in consecutive cycles. Rules 3
and 5 keep a steady flow of higher requests from holding off a lower one for
good. A grant or retransmit check is not issued while every entry of the
read table is valid or reserved. Its entry is reserved at issue and kept or
freed in stage 4. A parity grant takes an entry in the same way and always
frees it.

A register request waits for its stream to be free. On it only the register
requests before it and one promoted ACK point can go first, each holding the
stream for four cycles, while a due scan of another stream takes one cycle in
four. The bound stated for any other traffic is 32 cycles
(``a_register_wait``). The ``arb`` proof shows it while mode commits and
status reads come one at a time, 5 cycles or more after the issue of the one
before. The register unit gives this spacing, the shortest case being an
access that follows a refused mode commit.

An ACK point is promoted after 15 cycles of waiting. A promoted ACK point
holds the register requests and the age scan off its stream and stops
timeout closes, so that it is issued in the first cycle in which its stream
is free, unless a due scan of another stream, a register request of another
stream or the empty cycle after a mode commit takes that cycle. It is issued
within 40 cycles of its arrival (``AckWait``, the handshake at most 39 cycles
after the first cycle of ``ack_valid_i``) under the same spacing of register
requests (``RegisterGap``). The ``arb`` proof shows the bound and
``a_ack_wait`` checks it in simulation. The slots that the ACK point passes
are released in its write stage, four cycles after the issue.

4.3 Holding registers
---------------------

The alloc, the commit and the ``NEXT_SEQ`` write each wait in a holding
register. A commit always completes in stage 3. A held alloc that fails in
stage 3 is not issued again until something can have changed:

* an alloc that found its victim slot in flight waits for the read done of
  that tag or a commit of its stream, which can set ``head`` back and so
  change the victim,
* any other alloc waits for another operation on its stream or a
  configuration write.

A waiting request therefore takes no pipeline slots from the operations that
free the ring. A ``NEXT_SEQ`` write is issued within 32 cycles. The register
unit sends the next one only after a status read of that stream, which is
issued after it, so one register is enough (``a_seq_no_overwrite``).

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
``window_base``                          32   Window base ``B``, the release point
``mode``                                 41   Active mode (``mode_t``)
``number``                               32   Ingest count, the next packet number
``discard`` and ``watch``                17   Commits to discard and the failed-slot bit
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
two-port macros do not define a read of the address being written
(``a_no_collision`` in the wrapper).
``CTRL`` is not used, because disabled streams are granted and retained like
enabled ones.

5.3 Storage choice
------------------

At full size the two RAMs hold 128 x 640 and 128 x 97 bits (94,336 bits).
They map to 20 and 4 two-port macros of 256 x 32, about 2.3 mm2 from the macro
areas in the wrapper. The group RAM (128 x 168) and the tick RAM (128 x 64)
of section 7.5 add 6 and 2 macros of 256 x 32, about 0.77 mm2. As flops the
same state needs 94,336 flops of 49 um2 (4.6 mm2) and a 128-to-1 read
multiplexer for each of 737 bits, about 1.0 mm2 more (scaled from 1.2 mm2
for the 888 bits of the earlier word), and every flop is clocked. The RAMs
are enabled only in the cycles of
a read or a write, and a write enables only the columns of changed fields. One operation per cycle needs one read
and one write port, which the two-port macro gives without arbitration.

No per-stream or per-path array of the unit is held in flops above 4,096
bits at full size. The largest are the counts of members not departed
(1,536 bits), the binding table (640 bits) and the open and wait bits of the
group slots (512 bits), which stay in flops for the reasons of section 7.5.

5.4 Reads in flight
-------------------

The read table has ``Cfg.num_reads_tracked`` entries of valid, reserved,
stream and absolute slot. The tag of a read is its entry index. Grants and
retransmit checks reserve an entry at issue and fill it in stage 4. The alloc
compares its stream and victim slot with every entry in stage 3. Two reads of
one slot (a first departure and its retransmission) may be in flight at
once, in two entries.

5.5 Rewind state
----------------

The write error state is part of the pointer table word, so it is read and
written with the other fields and needs no search or forwarding. A rewind
changes ``head``, ``discard`` and ``watch`` and nothing else, and the drop
event's number and count come from ``number``, ``head`` and ``commit``. The
slot mapping of section 3.5 is a single subtraction. A per-stream count was
chosen over an allocation epoch carried by the ingest, because the count
needs no field in the alloc response or the commit request and the epoch
would still need the stream's current value at the commit.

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
used. The ``ops`` run of section 11 checks both statements for every such
``R``.

6.3 Stopped streams
-------------------

When a stream stops sending, its last packets are covered by the window
close of the next scan visit, and the scan keeps visiting while the stream
holds checkpoints or uncovered packets. A stream with neither is not
scanned.

An operation that moves ``tail`` up to ``send`` (an ACK point, a release by
age, a reclaim or a drop-oldest) empties the checkpoint queue, because no retained packet is left for it to cover. A stream whose
packets have all been acknowledged or released is therefore not scanned,
and its next grant pushes a fresh checkpoint.

6.4 Scan schedule
-----------------

The scan visits each scanned stream at most once per tick value, round robin
from the last stream visited, except after a period with no stream scanned
(section 9). It takes idle issue cycles, and it takes the
first place after three cycles without a visit. A visit is therefore issued
at most four cycles after the previous one, or seven when the stream to visit
is still in the pipeline. The next stream to visit is held until it is
visited, so a due scan never moves to another busy stream. A register
request or a promoted ACK point waiting on the stream to visit holds the
scan until it has issued, and its pass through the pipeline adds three
cycles. Register requests come one at a time from APB, several cycles apart,
an ACK point is promoted at most once in 16 cycles, and ``L`` below leaves
both out. From a tick pulse, every stream is therefore visited within
``L = 7 n + 1`` cycles for ``n`` scanned streams, which gives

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

7 Parity groups
===============

7.1 Membership
--------------

A data grant answered ``GrantOk`` on a stream whose active mode has ``k`` and
``r`` both above zero makes its frame a member of the open group of its path
slot (0 for path A, 1 for path B). A slot with no open group opens one with
the stream's next group number, a 16-bit count per stream that is 1 after
reset and skips 0, and stores the group's ``k``, ``r``, context (``ctx_a`` or
``ctx_b`` of the slot), path and the sequence number of its first member. The
group keeps these values through later mode commits. The group fields of
member and parity frames are given in the table below.

=============================== ========================= ================================
Field                           Member ``i``              Parity frame ``j`` (0 to r-1)
=============================== ========================= ================================
``group``                       Group number              Group number
``group_index``                 ``i`` (0 to k-1)          ``k + j``
``group_last``                  ``i = k - 1``             ``j = r - 1``
``group_slot``                  Slot of the request       Slot of the group
``group_k``, ``group_r``        Those of the group        Those of the group
``group_ctx``                   Context of the group      Context of the group
``group_sent``                  0                         Members granted
``seq``                         Its own sequence number   Sequence number of member 0
=============================== ========================= ================================

A mode with ``k`` of 0 forms no groups, even with ``r`` above zero. Its
contexts are still bound (section 7.4).

7.2 Close, parity grants and wait
---------------------------------

A group closes at the grant of its ``k``-th member, when a mode commit of its
stream is taken (both slots, short), or by the timeout of section 7.3. A
group is opened only by a member, so a group with no member never closes.
At the close the slot owes ``r`` parity frames and its wait bit is set, and
``group_close_o`` carries the stream, the slot, the group's path and
``count = r`` for one cycle. A commit or timeout close of both slots sends
slot 0 first and slot 1 in the next cycle.

A ``KindParity`` grant for a slot that waits and owes frames answers
``GrantOk`` with frame kind ``KindParity``, the port and deadline of the
request, the group's path, the fields of section 7.1, the window base ``B``
as release point and the current active mode. The frame has no slot, address
or read tag, and no read is registered. It is issued as a read request like
every granted frame, and the slot owes one frame less. A parity grant for a
slot that owes nothing answers ``GrantEmpty``. Parity grants move no pointer
and are not counted.

The wait bit is cleared by ``parity_done_i`` of the stream and slot on
either port. While it is set, every data grant of the slot answers
``GrantWait``. A slot with no open group also waits while the context it
would open a group on is busy with the closed group of the other slot, which
happens after a commit that moves a context from one slot to the other.
Both rules keep a context from being written by a new group before its
parity frames have been read out.

A departure with ``in_group`` set counts down the members of its stream and
slot that were granted and have not left. The count is used only by the
timeout.

7.3 Group timeout
-----------------

``GROUP_TIMEOUT`` (bits 23:0 of the write to 0x44) is taken from the
configuration bus, and 0 turns the timeout off. An open group is due for a
timeout close when every member granted has departed and ``time_i.ticks``
minus the tick of its last member grant is at least ``GROUP_TIMEOUT``. The
tick of a grant is the tick count in the cycle the grant is issued.

A walk visits one stream per cycle in round-robin order. It reads the grant
ticks of the stream from the tick RAM only when one of its slots has an open
group with every member departed, and compares them in the next cycle. A
stream that is due loads the close request register with the due slots, and
the arbiter issues the request as a timeout close (section 4.2). The request
drops every slot that a later grant or close of its stream touches in stage
4, and the close operation closes only slots that are still open. A candidate
found while the register still holds another request sends the walk back to
it. The walk stops while the timeout is off. The longest time from a group
becoming due to its close decision in each run is listed in section 11.

The walk runs in sweeps over every stream and rests in between. A group can
become due only at a tick, at the departure of a member or at a
``GROUP_TIMEOUT`` write, so each of these starts a sweep, a tick only while a
group is open. A sweep in progress starts again from its full length. A
return to a candidate adds one visit to the sweep.

7.4 Context binding
-------------------

The binding table holds, for each port and context, the bound bit, the owner
stream, a named bit (the owner's active mode names the context) and a busy
bit (a group on the context is open or waits for its parity frames). The
port of a context is ``path_port_i`` of the path that names it. A commit is
refused in its issue cycle, with ``mode_commit_refused_o`` and one
``COMMIT_REFUSED`` count, when any of the following holds:

* it names a context bound to another stream,
* it is a two-path mode whose paths are equal, or
* it is a two-path mode with ``r`` above zero that names one context of one
  port for both slots.

A refused commit changes no mode, group or binding. A taken commit binds the
contexts it names to its stream (context A on the port of path A, and
context B on the port of path B for a two-path mode, when ``r`` is above
zero) and clears the named bit of every other context its stream owns. The
busy bit is set when a group opens on the context and cleared by
``parity_done_i`` of that port and context. A binding ends in the cycle after
it is neither named nor busy, so a commit of another stream issued two cycles
after the last parity done can take the context. Paths and contexts beyond
the configured numbers are refused by the register unit and bind nothing
here.

7.5 Group state
---------------

The state of the groups is kept as in the table below, with the bits per
stream.

=========================================================== =========== ====
State                                                       Storage     Bits
=========================================================== =========== ====
Last group number                                           Group RAM   16
Per slot: number, members, first sequence number, k, r,     Group RAM   152
context, path, frames owed
Per slot: tick of the last member grant                     Tick RAM    64
Per slot: open bit and wait bit                             Flops       4
Per slot: members not departed                              Flops       12
Written bit of the group RAM                                Flops       1
=========================================================== =========== ====

The group RAM is read in stage 1 by grants, parity grants, mode commits and
timeout closes only, and written in stage 4 with a mask of the bits that
change. A stream never written reads as zero. The open, wait and departure
state is in flops because departures and parity done arrive on two ports in
any cycle without a handshake, and the walk reads them for every stream it
visits. The binding table takes 640 flops at full size (two ports, 32
contexts, 10 bits).

8 Reset
=======

Reset clears the holding registers, the pipeline, the read table, the
written bits of the pointer, configuration and group RAMs, the scan state,
the counter queue, the open, wait and departure state of every slot, the
binding table, the timeout walk and ``GROUP_TIMEOUT``, and sets the segment
bound of every stream to its ``SEGMENT`` reset value of 128 with nothing
live. Every stream then
reads as zero pointers, sequence numbers, packet number and window base,
nothing to discard, no watched slot, an empty checkpoint queue, mode 0, no group (next group number 1) and the
register reset values of its ring configuration.

9 Clock gating
==============

The unit runs on its own gated clock (gate 1), and ``active_o`` requests it.
The output is high in every cycle in which a flop or a RAM of the unit can
change, the parity group state included, and it is combinational from the
inputs and the flops of the unit. It is the OR of the terms in the table
below.

================= ===========================================================================
Group             Terms
================= ===========================================================================
Requests          Configuration write, an alloc or commit the holding register takes, the
                  grant, retransmit check, ACK point, mode commit and status read valids, read
                  done, parity done and departures
Held requests     Alloc held and free to issue, commit held, ``NEXT_SEQ`` write held,
                  configuration write queued
Pipeline          Stage 0 to 3 valid
Outputs           Every registered response, commit answer, note, event, counter and
                  reclaim pulse
Age scan          A tick while a stream is scanned, a held scan target or a stream left to
                  visit in this tick, visits still marked with no stream scanned, the scan
                  and promotion wait counters, the idle cycle after a mode commit or close
Parity groups     A sweep starting or running, a walk read being compared, a close request
                  held, a binding that ends, a group state write and a close pulse
================= ===========================================================================

A held alloc that waits for another operation on its stream or for a read
done needs no edge until then, because either one opens the gate.
The RAMs are read by operations in stage 0 and by the walk, and written in
stage 3 and from the configuration queue, so no RAM is enabled while
``active_o`` is low.

A scanned stream holds retained packets with checkpoints (section 6.3). The
visits of a tick are forgotten once no stream is scanned, because the ticks
that would clear them no longer open the gate, so a stream that becomes
scanned again may be visited twice in one tick. With no open group a tick
starts no sweep. An idle block, whose rings are
empty or acknowledged and whose groups are closed and sent, therefore keeps
``active_o`` low also at its ticks, whether its streams are enabled or not.
Every run of ``tb_bufmgr`` (section 11) clocks the unit through
``jsn_clock_gate`` enabled by ``active_o``, with the gate held open only
while ``rst_n`` is low.

10 Timing
=========

The operation logic of the operation stage (``jsn_bufmgr_ops`` with its
checkpoint step) was synthesized alone with Yosys and ABC for the slow IHP
SG13G2 corner (1.08 V, 125 C) and timed with OpenROAD after
``repair_design`` without placement, with its inputs 0.5 ns after the clock.
The longest path arrived at 18.1 ns against a 15.6 ns cycle, with two
unbuffered nets of fanout 65 taking 6.7 ns. That run predates the window
base and the probe, which change the ``send`` and ``tail`` arithmetic of the
stage, and has not been taken again. The void records that came after it
are gone. The slot mapping of a check or ACK point is one 32-bit subtraction
from ``send`` again, and the rewind adds to the commit only a 32-bit
subtraction for the event number and a 12-bit saturation for its count,
neither on the slot mapping.

``make synth`` of the whole design found the worst path of the unit (0.029 ns
of slack before placement) from the arbiter's busy check and pick to the
address pins of the table macros. The issue register of stage 0 now ends
that path, and the address of the 24 macros of the pointer table (20) and
the configuration RAM (4) is driven by a register. ``make synth-unit
UNIT=jsn_bufmgr`` of the split unit gives -2.629 ns of worst slack before
buffering and 0.602 ns after it, with no failing endpoint (8,093 flops, 32
macros). The worst path runs from the tick RAM of the timeout walk through
the due comparison to the walk's stream registers, and the issue register
is not on it. It is below the 2 ns aimed at and has not been changed.

11 Verification
===============

``make test-bufmgr`` builds ``tb_bufmgr`` with 8 and with 64 streams and
``tb_bufmgr_ops``, and runs the cases in the table below. Every run starts from random flop and RAM contents and prints
``PASS name`` or ``FAIL name: reason``.

``tb_bufmgr`` clocks the unit through ``jsn_clock_gate`` enabled by
``active_o``, and ``TB_UNGATED`` builds it on the free clock instead. On the
free clock the testbench fails a run when a request it offers, or an enable
of any of the four RAMs, meets ``active_o`` low, and it prints the share of
cycles with the gate open. After the drain of every random run, when every
packet has been released by age and every group sent, ``active_o`` must fall
within two ticks and 200 cycles and stay low for three ticks. The gate is
also held open while ``rst_n`` is low (section 13).

=================== ================================================================================
Run                 Content
=================== ================================================================================
``directed``        Grant and alloc of one stream in one cycle in both orders, a reclaim that waits
                    for a read, a retransmit check meeting a reclaim of its slot in both orders, ACK
                    points beyond ``next_seq`` and moving back, drop-oldest waiting for a commit,
                    backpressure, release by age, reset with requests in the first cycle after it,
                    and the named cases below
``ack-commits``     Rings of 16 slots. One stream commits 14 packets as fast as the port takes
                    them, with 20 status reads of it queued, and its ACK point must be taken
                    within 40 cycles
``segment-bound``   Three packets of 128 units, ``SEGMENT`` lowered to 8 and two packets of 8
                    units behind them. ``B`` must stay 128 until the first three are
                    acknowledged, then be 8. ``SEGMENT`` writes of 20, 4, 64 and 2 with and
                    without packets in the ring, and an unsent packet of 64 units
``random-1`` to 6   Random traffic on 8 streams with rings of 2, 4 and 8 slots, random read-done
                    delays, write errors, probes, window bases, mode changes that move path A,
                    grants for a wrong path (one in 16), resets in mid-traffic
                    (run 4), tick periods of 64, 32 and 16 cycles, and a grant and retransmit check
                    waiting in every cycle with status reads as fast as APB allows (run 6)
``random-7``        As run 1 with 25% write errors, and streams 0 to 2 on rings of 16 slots with
                    drop-oldest and without grants in every other period of 3,000 cycles, so that
                    write errors meet full rings and drop-oldest
``random-8``        As run 7 with 40% write errors and six streams without grants in every other
                    period
``random-9``        As run 1 with 40% write errors, every stream granted throughout
``parity-1`` to 4   As run 1 with parity modes: random commits of one or two paths, ``k`` of 1 to 5,
                    ``r`` of 0 to 3 and random contexts (many refused), data grants on both slots,
                    parity grants for the owed frames and one in 200 for a random slot, framers
                    that send departures and parity done in grant order per port, and a
                    ``GROUP_TIMEOUT`` of 3 ticks. Run 2 has ticks of 16 cycles, ``R`` from 192
                    and a timeout of 2, run 3 two resets and a timeout of 5, run 4 the load of
                    run 6 with ticks of 32 cycles and ``R`` from 64
``write-burst-1``,  As run 6 with no random write errors, rings of 128 slots and allocs in 15% of
8 and 64            the cycles. Every 1,000 to 4,000 cycles a burst of 50 to 300 cycles fails every
                    packet of 1 or 8 streams (64 of the 64-stream build) allocated in it. Ticks of
                    512 cycles in the 64-stream build
``write-random``    As the burst runs with 1% random write errors and no bursts, for at least
                    20,000 packets
``ops``             Serial comparison, retransmit checks and ACK points across the sequence wrap,
                    stale grants against the full pointer word, and release by age across the
                    tick wrap at several ``R`` and ``D``
=================== ================================================================================

Every run checks two rules on top of the model. Every commit on the port
must be taken within 64 cycles, and no commit may wait in the holding
register. Every run also checks the segment bound. In the cycle a grant or
a retransmit check answers ``GrantOk``, ``B`` of its stream must be at least
the segment that the packet of its slot was allocated with, and ``B`` must
never be below ``SEGMENT``. The random runs write a random ``SEGMENT`` to a
random stream in about one cycle in 1,000, and each alloc request carries
the stream's ``SEGMENT`` of the cycle it is driven. The ``write-*`` runs also check that every release of a retained
packet comes from its ACK point or its age, so a packet released for a new
packet of a full ring fails the run. Their traffic keeps the rings from
filling, so that case does not arise. ``write-burst-64`` is built with 64
streams (``-DTB_STREAMS=64``).

The named cases of the ``directed`` run are listed in the table below. After
each group of commits a status read of every stream is compared with the
model.

============================ ===================================================================
Case                         Expected
============================ ===================================================================
``idle-after-ack``           Every stream granted and then acknowledged up to ``next_seq``, with
                             ``R`` of 4,000 ticks. ``active_o`` falls within 100 cycles of the
                             last ACK point and stays low for three ticks
``rewind-behind-unsent``     Two write errors in a row behind a retained and an unsent packet
                             give one event of count 2, ``head`` at the failed slot, the next
                             packet in that slot with a number four above the first, no
                             release, and checks that find every retained packet
``release-point-and-probe``  A window base is taken, a base beyond ``next_seq`` or behind is
                             not, grants and checks carry it, a probe answers ``next_seq`` and
                             the base with no slot and moves no pointer or counter
``next-seq``                 A ``NEXT_SEQ`` write on an empty ring sets the next sequence
                             number, ACK point and base, across the sequence wrap
``rewind-many-streams``      Write errors on all eight streams at once, interleaved, six of them
                             behind a committed packet, with grants on half of them, then
                             packets in every failed slot, checks of every retained packet, no
                             release and no commit held
``rewind-consecutive``       Two errors in a row with a packet behind them (one event of count
                             3), then three in a row starting at the failed slot, which stops
                             the stream (``EvDropWriteStop``, count 4), then a good commit in the
                             failed slot and two more errors, which rewind without a stop
``rewind-drop-oldest``       A ring of four slots, all being written, with drop-oldest and a
                             fifth alloc waiting. The oldest commit fails, the alloc takes the
                             failed slot and nothing counts as drop-oldest
``slot-always-fails``        Every write to one slot of a stream fails. The stream stops at the
                             second failure with two events, takes no more packets, and another
                             stream commits throughout
``stale-grant``              A grant for a path other than path A answers ``GrantStale`` with a
                             zero frame, moves no pointer and is not counted, also after a
                             rewind. After a mode commit that moves path A, a grant
                             for the old path is stale and one for the new path is granted.
``parity-group``             Members 0 to ``k - 1`` with their fields and a close at the
                             ``k``-th, ``GrantWait`` after it, parity grants with index
                             ``k`` to ``k + r - 1``, last flag, members sent, the first
                             member's sequence number and no slot, ``GrantEmpty`` for a third,
                             ``GrantWait`` until parity done, then the next group number
``parity-commit``            A two-path stream with members on both slots, a commit that closes
                             both short with two pulses, ``GrantWait`` on both slots, parity
                             frames with the old ``k``, ``r`` and context, the new mode's group
                             after parity done
``parity-timeout``           No timeout close while a member has not departed for 8 ticks, a
                             close after it departs, and a close of members that left at once
                             only after the timeout
``parity-refusal``           Refusals for a context of another stream, equal paths and one
                             context twice on one port, counted, with the mode left as it was,
                             a commit naming one context number on two ports taken, and a
                             refused commit that leaves an open group open
``parity-binding``           A context left by its owner's commit is refused to another stream
                             until its last group's parity done, and taken after it
============================ ===================================================================

The reference model (``dv/bufmgr/jsn_bufmgr_ref_pkg.sv``) follows section 4.3
of the interface specification for write errors and sections 3, 6.2 and 7
here. It keeps the same counters as the design and finds the slot of a
sequence number by walking down from ``send``. It predicts every response,
commit answer, note, event with its number and count, and counter total,
and the stream of every ``stat_reclaim_*`` pulse. The dropped commit answers
must equal the model's dropped packets and the sum of the write-error event
counts at every counter check. The time of an alloc and a release by age is
the design's choice, so the testbench observes it (the alloc response and
the scan decision in stage 3) and the model checks that it was allowed then,
and that no alloc or commit waits longer than 200 cycles once allowed.
Handshakes reach the model one cycle late, because an alloc or commit
answers in the cycle after the next operation on its stream may issue.
Every released packet is checked against ``R <= age <= 1.25 R``, every
retained packet must be gone by ``1.25 R``, and every mode commit and status
read must be taken within 32 cycles. The testbench stands in for the ingest,
so a stopped stream keeps taking packets in the random runs, which changes
nothing in this unit.

The model predicts the group fields of every frame, every close at ``k`` and
at a commit, every refusal and the binding table, with a binding free from
the second cycle after its end as in section 7.4. A timeout close is the
design's choice of time. The testbench observes it in stage 3, and the model
accepts it only when the group is open, all its members have departed and
the tick count at that moment is at least ``GROUP_TIMEOUT`` after the last
member's grant. A group that has been due for longer than one tick plus
``2 x streams`` cycles fails the run. Close pulses are matched by stream and
slot and must arrive within 12 cycles of the model's close. The framers of
the testbench hold a parity done while a grant of its stream was issued in
the last four cycles, because the model takes a grant at its issue and the
design checks the wait bit three cycles later.

Each random run must reach every case of the random traffic, and a missing
one is named in the ``FAIL`` line. The ``parity`` runs must also reach
members on both slots, closes at ``k``, at a commit and by the timeout,
``GrantWait``, parity grants answered ``GrantOk`` and ``GrantEmpty``, parity
done, and all three refusals. Runs with write errors must reach a rewind
with packets behind it, a discarded commit and a commit that ends a watch,
and runs with 25% or more errors also a stop and an error on a discarded
packet. The ``write-*`` runs do not require reclaims, drop-oldest, alloc
waits or checks of packets that left the ring, and the burst runs must
reach a burst. Backpressure waits are not required in ``random-8``, because
its only backpressure streams are the two age streams, which get too few
packets to fill their rings, and the log says so. Every run also prints the
rewinds, discarded commits, stops, the packets dropped, the most packets in
one event and the longest wait of a commit on the port. The table below
gives them for the runs with write errors (``make test-bufmgr``).

================== ======= ========= ===== ======= ============ ==============
Run                Rewinds Discarded Stops Dropped Most in one  Longest on the
                                                   event        port (cycles)
================== ======= ========= ===== ======= ============ ==============
``random-7``       707     338       161   1,045   5            15
``random-8``       1,779   1,229     717   3,008   5            14
``random-9``       1,136   476       451   1,612   5            15
``write-burst-1``  37      22        24    59      4            17
``write-burst-8``  143     71        76    214     3            15
``write-burst-64`` 156     7         18    163     2            11
``write-random``   196     112       1     308     4            27
================== ======= ========= ===== ======= ============ ==============

The ``parity`` runs also print the longest time, in cycles, from a group
becoming due for its timeout close to the close decision. The table below
gives them with the bound checked, one tick plus ``2 x streams`` cycles
(``make test-bufmgr``).

=============== ============================ ===========================
Run             Longest time due (cycles)    Bound checked (cycles)
=============== ============================ ===========================
``parity-1``    19                           80
``parity-2``    18                           32
``parity-3``    15                           80
``parity-4``    19                           48
=============== ============================ ===========================

12 Assertions
=============

The assertions at the end of the modules are listed in the table below.

========================== =========================================================
Assertion                  Checks
========================== =========================================================
``a_*_stable``             Valid held and data stable until ready, on every input port
``a_ready_low_in_reset``   No ready in reset
``a_commit_in_order``      A commit with nothing to discard names the stream's ``commit`` slot
``a_pointer_order``        ``tail <= send <= commit <= head`` after every operation
``a_ring_bound``           ``head - tail <= N`` after every alloc
``a_rewind``               A write-error event leaves ``head`` at ``commit``, ``watch`` set and
                           ``discard`` one below the event's count (unless saturated)
``a_stop_watched``         A stop comes only from a live write error on a watched slot
``a_seq_no_overwrite``     No ``NEXT_SEQ`` write is lost
``a_probe_no_slot``        A probe frame carries no slot and no address
``a_stale_grant_idle``     A stale grant writes no table word, registers no read and counts nothing
``a_register_wait``        Mode commits, status reads and ``NEXT_SEQ`` writes issue within 32 cycles
``a_checkpoint_count``     Checkpoint head and count in range
``a_alloc_not_in_flight``  No alloc of a slot whose previous occupant is being read
``a_no_double_register``   A read tag is registered only when free
``a_clear_valid``          A read done names a read in flight
``a_issue_not_busy``       No issue for a stream in the pipeline
``a_scan_gap``             A due scan with a free stream is issued
``a_scan_interval``        The held scan target is visited within seven cycles, not counting
                           the cycles and pass of a register request or promoted ACK point
                           on it
``a_ack_promoted``         A promoted ACK point with its stream free is issued unless a due
                           scan, a register request or the cycle after a mode commit or
                           close goes first
``a_ack_holds_stream``     No register request or scan is issued on the stream of a
                           promoted ACK point
``a_ack_wait``             An ACK point is issued within 40 cycles while mode commits and
                           status reads come 5 cycles or more after the one before
``a_queue_no_overflow``    The configuration write queue never overflows
``a_active_inputs``        ``active_o`` is high with every request the unit can take
``a_active_rams``          No pointer table, configuration or tick RAM enable while ``active_o`` is low
``a_no_collision``         No read and write of one RAM address in a cycle (in the wrapper)
``a_wait_grant_idle``      A ``GrantWait`` grant writes no table word, registers no read and counts nothing
``a_parity_grant_idle``    A parity grant writes no pointer and counts nothing
``a_refused_with_ready``   A refusal comes only with the commit's handshake
``a_bubble_idle``          Nothing is issued in the cycle after a mode commit or timeout close
``a_one_close_per_cycle``  No second close pulse in a cycle
``a_close_count``          Every close pulse owes at least one parity frame
``a_no_grant_waiting``     No data grant for a slot whose wait bit is set
``a_close_open_group``     No close of a slot that already waits
``a_member_bound``         A new group opens only on a context bound to its stream, named and not busy
``a_binding_consistent``   A named or busy context is bound
``a_parity_done_waiting``  A parity done names a waiting slot and a busy context of its port
``a_departures_counted``   No departure of a member that was not granted
``a_close_request_open``   A timeout close request names open groups only
========================== =========================================================

13 Decisions and open points
============================

The design departs from the first description of the unit in the places
below, each for the reason given:

* A DRAM write error sets the stream's ``head`` back to the failed slot
  instead of leaving an empty slot in the ring. The tables of empty slots
  used before (one shared table, two single slots per stream, four runs per
  stream) each let write errors of one stream hold every commit or release
  retained packets early, and no fixed number of records per stream can
  avoid that. The packets behind the failed one are discarded by a count in
  the pointer table, which needs no field in the ingest interfaces.
* The drop-oldest event carries the slot number, not the packet number
  (interface specification, section 9.1). After a rewind the packet numbers
  of the unsent packets have gaps, and only the descriptors in memory hold
  them, so the packet number of a dropped packet would need storage per
  ring slot.
* The buffer manager answers every commit on ``commit_rsp_*``. The ingest
  hands a commit over before the buffer manager knows whether it is
  discarded, so ``PACKETS_INGESTED``, ``WRITE_ERROR`` and the byte statistics
  are counted at the answer, and the ingest frees the record there.
* An issue register was added ahead of the RAM address for timing. The
  per-stream stall still covers three stages, because the write stage lands
  before the next read of its stream.
* A read done clears its entry directly instead of taking a pipeline slot,
  which also removes its queue.
* Register requests reserve their stream and go ahead of every request but a
  due scan, to bound their wait for APB.
* A probe takes a read table entry at issue like a check, although it
  registers no read, so that the issue logic does not decode the kind.
  Parity grants do the same.
* A slot with no open group also answers ``GrantWait`` while its context is
  busy with the other slot's closed group (section 7.2). Without it, a commit
  that moves a context from one slot to the other would let a new group
  write the context before the old group's parity frames are read out. The
  interface specification states the wait per slot only.
* ``group_slot`` carries the request's slot on every data frame, also outside
  a group, and a mode with ``k`` of 0 forms no groups.
* The cycle after a mode commit or a timeout close issues nothing, so the
  second close pulse of a two-slot close needs no queue.
* An operation that moves ``tail`` up to ``send`` empties the checkpoint
  queue, and the timeout walk runs in sweeps started by ticks with a group
  open, member departures and ``GROUP_TIMEOUT`` writes. Before, an
  acknowledged stream stayed in the age scan for up to ``1.25 R`` and the walk
  ran in every cycle, which kept the clock gate open in an idle block.

The points in the list below are open.

* ``a_active_inputs`` and ``a_active_rams`` are sampled on the gated clock,
  so they only see cycles in which the gate is open. The checks that matter
  are those of the testbench on the free clock (section 11).
* The testbench holds the gate open while ``rst_n`` is low. The simulator
  (Verilator 5.052) does not abort an assertion attempt when the
  ``disable iff`` condition rises and falls between two edges of the
  assertion clock, so a reset taken with the gate closed fails
  ``a_commit_stable`` or ``a_alloc_req_stable`` after it (``directed``,
  ``random-4`` and ``parity-3`` without the hold). The unit itself needs no
  edge in reset.

* A data grant that answers ``GrantWait`` for a busy context of the other
  slot ends with the parity done of that other slot. A pacer that retries
  only after a parity done of the waiting slot itself would not retry.
* The binding uses ``path_port_i`` at the commit and at the group's opening.
  A path's ``PORT`` written while a stream naming it is enabled (which the
  specification forbids) leaves a binding on the old port.
* The ``parity`` runs keep a parity done at least four cycles after a grant
  of its stream (section 11), so the meeting of a parity done and a data
  grant of its slot in stage 3 is covered by the design's order only, not by
  the model. A timeout close is accepted against the tick count at its
  decision, which can be up to one tick later than the walk's comparison.

* A packet that the ingest accepted before its stream stopped is still
  written into the failed slot, and a failure there sends another
  ``EvDropWriteStop`` (section 3.3), up to 16 of them. The specification
  does not say whether such a packet is kept.
* The ``watch`` bit is kept through a stop and a new ``RING_BASE``, so after
  the ring has been moved one failure of the watched slot number stops the
  stream again. The specification names only a repeated failure of the same
  slot.
* A write error drops the packets of its stream still being written,
  whether or not their own writes succeed. With one failing slot and a
  steady flow this loses every packet in flight each time, which the
  stop after the second failure bounds.
* The specification states the 1.25 R bound for every ``R`` of 16 ticks or
  more. It holds only under the condition of section 6.4, which depends on
  ``TICK_DIV``, the number of scanned streams and the spacing of register
  requests.
* The ``ops`` run checks stale grants after a rewind but not the commit
  rules, which the ``directed`` and ``random`` runs cover.
* Grants and commits have no starvation guard. A steady flow of commits on
  one stream could delay its grants.
* The ``ack-commits`` run also passes on the arbiter without the ACK guard
  (the ACK point is taken after 6 cycles), because the commit holding
  register takes one commit in about five cycles and leaves the stream free
  in the others. Only the ``arb`` proof shows a longer wait without the
  guard, as a 41-step trace that fails ``p_ack_wait``.
* The timing of section 10 is out of date, and ``make synth`` and
  ``make pnr`` have not been run on this unit since the issue register was
  added.
