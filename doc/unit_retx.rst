==========================================
Retransmit scheduler (``jsn_retx``)
==========================================

1 Design
========

The retransmit scheduler keeps the ACK point ``A``, the window base ``B`` and
the next sequence number ``N`` of every stream, and the state of the 1,024
sequence numbers from ``B``. Receiver reports move ``A`` and mark lost packets
pending. Streams with a pending packet and budget on path A are served round
robin, and the oldest pending packet of the chosen stream is checked with the
buffer manager. The answer makes the packet retransmitted, idle or, once the
event queue takes its unrecoverable event, closed. A retransmission that a
report of its own path shows present is closed as well, without an event.
Probes are sent through the same check port.

Every per-stream value is kept in RAM. The context of a stream (``A``, ``B``,
word valid bits, hints, busy records and the index of a waiting packet) is a
row of the context RAM, ``N`` is a row of its own RAM because data grants
write it at any time, packet codes are in the window RAM, and departure
records with their departed flags are in the record RAM. Copies of ``A`` and
``B`` for the ACK output and the sequence number of a waiting packet are kept
in two more small RAMs, so that neither output competes with the engine for
the context RAM. Only the summary bits of each stream are flops: has a
pending packet, has every record busy, waits for the event queue, has its
event shown or passed, has an ACK update owed, is open (``A != N``), is due
for a probe, and has a written context and ``N``.

All operations on stream state run in one engine, as stages of one pipeline
around a context register that holds the context of one stream (section 2).
The register is the only place an operation reads or changes a context, so
no context value is read through a multiplexer over all streams and no two
operations on one stream overlap. The snooped configuration of each stream
(path A and header layout, 7 bits) and the wait flags remain flops read by
stream index. The segment bound of each stream is read from the buffer
manager's ``seg_bound_i`` in the same way.

The unit is split into the modules in the table below. ``jsn_retx_window``
instantiates the other window modules and keeps the step sequence of the
engine.

===================== ============================================================
Module                Content
===================== ============================================================
``jsn_retx``          Configuration snoop, probe scan, selection, checks in flight, charges, counters
``jsn_retx_window``   Idle choices, context loads, step sequence and updates of the engine
``jsn_retx_context``  Context and shadow registers, context and ``N`` RAMs, summary flops
``jsn_retx_outputs``  ACK RAM and output, wait RAM, event register and wait flags
``jsn_retx_records``  Record RAM, allocation writes, departure stamps and departed flags
``jsn_retx_step``     Report fields, base moves, zero writes, walk and map word choice
``jsn_retx_access``   Window RAM port, word read, selection and record allocation
``jsn_retx_word``     Map update, walk target and pending search of the word read
``jsn_retx_pkg``      Window layout, context layout, state codes, engine steps, serial arithmetic
===================== ============================================================

2 Pipeline
==========

2.1 Stages
----------

An operation passes the stages in the table below. The engine holds one
operation at a time from choice to its last execute cycle. A write-back
overlaps the load of the next stream. A load reads the RAMs in the cycle
after the choice, from the registered stream, so the choice and the
selection logic behind it never drive a RAM address or the read
multiplexer of the ``N`` RAM.

===== ==================== ========================================================= ==========================================================
Stage Name                 Reads                                                     Writes
===== ==================== ========================================================= ==========================================================
C     Choice               Queued requests, tag and valid flag of the register       The engine stream. A hit goes to E in the same cycle, a
                                                                                     miss to L1 in the next cycle
L1    Load read            Context RAM and ``N`` RAM at the engine stream, the       Context RAM at the register's stream when the register
                           grant register for a forward of ``N``                     was changed since its load (write-back)
L2    Load                 RAM read data, or the reset context when the stream's     Context register and its tag. The engine returns to C
                           written flag is clear, grants of this and the last cycle
E     Execute              Context register, window RAM, record RAM                  Context register, summary flops of its stream, window
                                                                                     RAM, record RAM, wait RAM, and the ACK RAM one cycle later
P     Prefetch             Context RAM and ``N`` RAM at the stream of the report at  Shadow register and its tag in the next cycle
                           the input, during E of another operation
S     Swap                 Shadow register                                           Context RAM at the register's stream when changed, the
                                                                                     context register from the shadow register. Back to C
===== ==================== ========================================================= ==========================================================

The execute steps of each operation are given in section 5. An operation on
the stream in the register costs no load. An operation on another stream
costs the choice cycle and the two load cycles, after which the choice is
made again, so a request of higher priority that arrived meanwhile goes
first.

While an operation runs (any step other than idle, L1 and L2), the read port is
free, and the stream of the report at the input is read into a shadow
register (stage P, read in one cycle and filled in the next) when neither
register holds it and the shadow register is empty. A choice of the stream
in the shadow register swaps the two registers in one cycle (stage S)
instead of a load. The swap writes the context register back to its row
and takes the shadow context as it is, and the operation is chosen again in
the next cycle. The shadow register follows data grants of its stream in
the same way as the context register. A choice of a stream whose prefetch is
filling the shadow register waits one cycle for the fill.

2.2 Context
-----------

The context RAM holds one row per stream, with the fields in the table
below. It is a ``jsn_ram_1r1w`` of 128 rows at full size, so a write-back and
a load read use different ports in one cycle.

============= ===== ==============================================================
Field         Bits  Content
============= ===== ==============================================================
``ack``       32    ACK point ``A``
``base``      32    Window base ``B``
``valid``     16    Window words that hold written codes
``pend_hint`` 16    Words that may hold a pending packet
``closed``    16    Words that may hold a closed packet
``busy``      12    Departure records in use
``wait``      10    Window index of the packet that waits for the event queue
============= ===== ==============================================================

The register also holds the stream tag, a valid flag, a changed flag and
``N``. The shadow register holds the same fields without the changed flag,
because nothing changes a context in it. Each stream has two written flags,
one for its context row and one for its ``N`` row. A stream whose context flag is clear reads as the reset
context (every field zero), so the RAMs need no clearing after reset. A
stream whose ``N`` flag is clear reads ``N`` as its ACK point, because ``A``
equals ``N`` from a reset or a ``NEXT_SEQ`` write until the next data grant.
The context flag is set by a write-back, the ``N`` flag by a grant write, and
a ``NEXT_SEQ`` write clears the ``N`` flag instead of writing the ``N`` RAM.

``N`` is written by data grants, which can arrive in every cycle for any
stream. A grant is registered and written to the ``N`` RAM one cycle later.
The register follows grants of its own stream directly, so ``N`` in the
register is always current. A load forwards ``N`` from the grant register
when the grant register names the loaded stream, and skips the RAM read to
avoid a collision. A grant of the loaded stream during L1 or L2 is taken
into the register at L2.

2.3 Summary flops
-----------------

The summary bits are written in the edge that changes the register, from the
register's next value, at the register's stream. Selection, probes and the
output registers read only these bits, never a context.

============ ====================================================== ===========================================
Flop         Set                                                    Cleared
============ ====================================================== ===========================================
``pending``  A set pending hint of a valid word in the register     No such word in the register
``full``     Every record of the register busy                      A record freed
``wait``     Applied left-ring answer, with the wait RAM write      Close, base passing the packet, ``NEXT_SEQ``
``shown``    Event loaded into the event register                   Close, base passing the packet, ``NEXT_SEQ``
``passed``   Base passing a packet whose event is shown             Close, new wait, ``NEXT_SEQ``
``dirty``    ACK RAM write                                          ACK output loads the stream
``open``     Data grant                                             ACK point reaching ``N``
``due``      Probe scan                                             Probe taken, data grant, ``NEXT_SEQ``, interval of 0
``written``  Context write-back, ``N`` write                        Reset only
============ ====================================================== ===========================================

2.4 Same-stream hazards
-----------------------

The load stage separates the choice of a stream from the read of its row,
so a stream can be written while its load is under way. Every case in
which two accesses to one stream overlap in the pipeline is listed in the
table below with its handling. Cases between different operations that
cannot overlap, because the engine holds one operation at a time, are in
section 6.

================================================ ==================================================================
Hazard                                           Handling
================================================ ==================================================================
Data grant of the loaded stream in C             Written to the ``N`` RAM in L1, the cycle of the read. The read is
                                                 skipped and ``N`` forwarded from the grant register.
Data grant of the loaded stream in L1            Held in the grant register at L2 and forwarded into the register.
Data grant of the loaded stream in L2            Taken from the input into the register at L2.
Data grant of the stream in either register      Taken into that register at the edge. Its ``N`` RAM write one
                                                 cycle later is never read before the register is written back.
Write-back in L1 or S and a load of that stream  The stream is chosen again at the earliest in the C after L2, or
                                                 in the C after S, so its read follows the write by two cycles.
Context of the loaded stream during L1 and L2    Unchanged. Only the context register is written back, and it holds
                                                 another stream. No operation runs during L1 and L2.
Prefetch of the stream being loaded              None. No prefetch starts in C, L1 or L2, and a load waits for a
                                                 prefetch of its stream that is filling the shadow register.
Report or answer of the loaded stream            Waits at its input or queue until the choice after L2 hits.
Valid bit of a window word and its read data     Registered with the read. No step changes the valid bit of a word
                                                 between its read and the use of the data, because a walk that
                                                 clears the bit of the base word starts no map read in that cycle.
Mode commit of the candidate in a selection      The registered path, header and frame lengths of the candidate
                                                 follow the commit in the same edge (``a_candidate_config``).
Change of the candidate's segment bound during   The registered frame length follows one edge later. The bound
a selection                                      rises only at an alloc, long before a retransmission of that
                                                 packet can be checked, and falls only for packets that have
                                                 left the ring, so the late edge never leaves a checked frame
                                                 uncovered (``a_candidate_config``).
================================================ ==================================================================

3 Ports
=======

The ports are listed in the table below. Types are those of ``jsn_pkg``, and
directions are seen from the unit.

========================= === ==================== ==================================================
Port                      Dir Type                 Function
========================= === ==================== ==================================================
``clk``, ``rst_n``        in  logic                Clock and asynchronous reset
``time_i``                in  ``time_t``           Tick pulse and time of day
``cfg_wr_*``              in  ``cfg_write_t``      ``PROBE_INTERVAL`` and ``NEXT_SEQ`` are used
``seg_bound_i``           in  8 bits x streams     Segment bound of every stream, from the buffer manager
``mode_commit_*``         in  ``mode_commit_t``    Active mode, taken when valid and ready are both high
``report_*``              in  ``report_t``         Reports from the report FIFO, valid and ready
``grant_rsp_*``           in  ``grant_rsp_t``      Data grants, ``GrantOk`` and ``KindData`` set ``N``
``retx_req_*``            out ``grant_req_t``      Check or probe, valid and ready, held until taken
``retx_rsp_*``            in  ``grant_rsp_t``      One answer per check, in order
``ack_*``                 out ``ack_t``            ACK point and base of a stream, valid and ready
``depart_*``              in  ``depart_t``         First beat of every frame, one per port
``path_port_i``           in  port per path        Egress port of each path
``path_tokens_i``         in  bytes per path       Whole bytes in each path bucket less holds and frames picked
``retx_tokens_i``         in  bytes per path       Whole bytes in each retransmit share
``retx_charge_*``         out ``path_debit_t``     Share charge of a granted check, valid only
``retx_claim_*``          out ``path_debit_t``     Path and bytes whose budget was just compared, valid only
``retx_release_o``        out ``[ports]``          The port's claim granted nothing (no packet found or non-OK answer)
``rate_sample_*``         out ``rate_sample_t``    Path, loss fraction and round-trip time of a report
``unrec_*``               out ``event_t``          ``EvUnrecoverable`` events, valid and ready
``count_o``               out ``count_pulse_t``    ``ACK_REJECTED``, ``RETX_GRANTED``, ``UNRECOVERABLE``, ``PROBES``
``active_o``              out logic                Clock gate request (section 9)
========================= === ==================== ==================================================

Every ready and valid output is low while ``rst_n`` is low.

4 Window
========

4.1 Storage
-----------

Each packet has a 4-bit code, coded as in the table below.

======= ===============================================================
Code    State
======= ===============================================================
0       Idle
1       Pending
2       Closed (unrecoverable, or shown present after its retransmission)
3       Not used, never written
4 to 15 Retransmitted, with departure record ``code - 4``
======= ===============================================================

The window RAM holds 16 words of 64 codes (256 bits) per stream, 2,048 x
256 bits at full size (512 Kbit). It is split by the top bit of the stream
into two banks of 1,024 words behind ``jsn_ram_sp``, because a 1,024-row
macro (``RM_IHPSG13_1P_1024x64``) answers in 7.3 ns at the slow corner
against 9.0 ns for 2,048 rows, and every word read starts an engine path.
The code of sequence number ``s`` is slot ``s[5:0]`` of word ``s[9:6]``. Every
word has a valid bit in the context, and a word whose valid bit is clear
reads as all idle. The valid bit is registered with the read of its word.
Reset and ``NEXT_SEQ`` clear the valid bits, so the RAM needs no clearing
pass.

Each stream has 12 departure records. The busy flags are in the context. The
departure time (32 bits), the window index of the packet (10 bits), the path
of the check (5 bits) and the departed flag are kept in a record RAM of 128 x
576 bits behind ``jsn_ram_1r1w``. An allocation clears the departed flag and a
stamp sets it. A record is allocated with the index and the path
when a check is issued, stamped when its retransmission departs, and freed
by a non-OK answer, a dropped answer, a re-arm, a close by a report or a
base move past its packet.

Two 16-bit hint vectors per stream mark the words that may hold a pending
or a closed packet. A clear hint is exact. A set hint is cleared by the next
selection that reads the word and finds no pending packet.

4.2 Base moves
--------------

The base only moves forward. Every sequence number it passes must read as
idle, because its slot now belongs to the sequence number 1,024 higher. A
move from ``B`` to ``B'`` clears the valid bit of every word it passes whole,
and writes idle codes with the RAM bit mask into the passed slots of the
word that held ``B`` and of the word that holds ``B'``. A move therefore costs
at most two write cycles, whatever its length. A move of 1,024 or more
clears every valid bit.

The word that holds ``B`` also holds the newest sequence numbers of the
window, from ``B + 1024 - B[5:0]`` up. Selection searches that word's slots
from ``B[5:0]`` first and its lower slots last.

``B`` is ``A`` moved past closed packets. The walk runs after a report moves
``B`` and after an event closes the packet at ``B``, and at no other time. A
packet that a loss map closes at ``B`` is therefore passed at the next of
these walks. The engine reads the word at ``B`` when its closed hint is set,
moves ``B`` to the first packet that is not closed, and continues with the
next word only when the whole rest of the word was closed. The walk is
bounded by the 16 words of the window and costs at most four cycles per
word. A walk never leaves the word it reads, so its passed slots are the
closed run from ``B[5:0]`` in that word and are taken from the word read
directly. A walk that stops at once, because the packet at ``B`` is not closed,
starts the first map read in the same cycle.

5 Operations
============

The choice in stage C takes the first waiting request in the order close,
``NEXT_SEQ`` write, check answer, report, then selection or probe. A close
goes first because its packet was closed when the queue took the event. A
check answer reaches the choice through its queue one cycle after it
arrives, so a report at the input in the cycle of the answer's arrival is
taken first when the engine is idle with its stream in the register. The
cycle numbers below count from the choice with a hit.

5.1 Report
----------

A report is taken when the engine is idle with the report's stream in the
register, no answer, close or ``NEXT_SEQ`` write waits, and no departure
stamp waits for the record RAM. The steps are listed in the table below.

===== ====================================================================================
Cycle Work
===== ====================================================================================
0     Handshake, record RAM read, new ``A`` from the ACK point (taken when after ``A`` and not after ``N``), ``N`` sampled
1     New ``B``, records freed by the move, records that may re-arm, words the map needs
2-3   Idle codes written into partly passed words, only when the base moved
walk  Closed packets at ``B`` passed, only when the closed hint of ``B``'s word is set
map   Read and write of every word that holds a set map bit or a record that may re-arm
===== ====================================================================================

A record may re-arm when its retransmission has departed, the report's path
is the path kept in the record and ``0 < echo - departure < 2^31``. Path A of
the stream at the report does not matter, so a mode commit after the grant
changes nothing. A map bit of sequence number ``s`` is used when ``s - B <
1024`` and ``s`` is before ``N``, with ``B`` after the report's own move and
walk. The transitions are given in the table below.

============== ======== ====================== ===========================
State          Map bit  Condition              New state
============== ======== ====================== ===========================
Idle           1        None                   Pending
Retransmitted  1        Record may re-arm      Pending, record freed
Retransmitted  0        Record may re-arm      Closed, record freed
Any other      any      None                   Unchanged
============== ======== ====================== ===========================

A close by a map sends no event and is not counted in ``UNRECOVERABLE``.

A map from any base touches at most five words, so a report without a walk
holds the engine for at most 15 cycles after its handshake. ``N`` is the
value in the register, which is the value before a data grant of the same
cycle.

5.2 Check answers
-----------------

An answer changes the packet only while the packet is still pending in the
window. A packet with a check in flight leaves the pending state only when
the base passes it, and its record stays busy until then, so the answer is
applied when the packet lies in ``[B, N)`` and its record is busy. It is then
written with one masked write of the packet's code. Any other answer is
dropped. It changes no packet, sets no wait and frees its record. The busy
test also drops an answer that meets a ``NEXT_SEQ`` write. The effects of an
applied answer are given in the table below.

================= =========================== ==============================================================
Answer            Window                      Other effects
================= =========================== ==============================================================
``GrantOk``       Retransmitted, record kept  ``RETX_GRANTED``, charge of the check's path and maximum frame
``GrantBelowAck`` Idle, record freed
``GrantLeftRing`` Pending, record freed       The packet waits for the event queue
================= =========================== ==============================================================

The charge and the counter follow every ``GrantOk``, also for a packet the
base has passed, because the buffer manager has registered the read and the
frame will leave.

5.3 Events and closes
---------------------

A stream holds at most one packet that waits for the event queue. While it
waits, the stream is not selected. An event register takes waiting streams
round robin and reads the sequence number of the packet from the wait RAM,
where the answer wrote it. When the queue accepts the event the packet is
closed, with one
masked write, and ``B`` walks when the packet was at ``B``. A close waits in a
one-entry register, and no new event is loaded until it has been applied.

The held event is offered (``unrec_valid_o``) only in cycles in which
``unrec_ready_i`` is high and no report or ``NEXT_SEQ`` write of its stream is
at the input or in the window engine. It is therefore taken in every cycle in which it is
offered, and ``unrec_valid_o`` depends on ``unrec_ready_i``. A report that
moves ``B`` past the waiting packet empties the event register, so the
packet returns to idle with no event and no count. A ``NEXT_SEQ`` write
returns every packet of its stream to idle in the same way. It clears the
stream's wait and empties the event register when the register holds the
stream's event, and no event is loaded while a ``NEXT_SEQ`` write waits.

5.4 Selection
-------------

A stream asks for a check when it has a set pending hint, no waiting packet,
a free record, no check in flight and a free port on path A. A probe is asked
for when the stream is due and ``A != N``. Round robin picks one stream per
two cycles. The candidate's budget (both buckets of path A at least the
maximum frame, 64 times the segment bound plus the header length) is compared in the
next cycle and again in every cycle the selection waits for the engine.
When the engine takes the selection, path A, its port and the maximum frame
are registered, and the check and its record use these values. They are
also sent as a claim in the next cycle, which the path rate unit holds on
the path until the frame departs, and which is released if the selection
finds no packet or the answer is not OK. A probe is claimed in the same way
when it is issued. A selection
reads at most two words, finds the oldest pending packet from ``B``,
allocates the lowest free record and writes the check request. A probe is
taken by the engine in the same way, in one execute cycle, and carries ``N``
of the register as its sequence number. A port holds
one check or probe from its request until its departure, or until a non-OK
answer.

5.5 Probes
----------

A scan runs every ``PROBE_INTERVAL`` ticks. A stream that had no data grant
and no granted probe since the previous scan, and whose ``A`` differs from
``N``, becomes due. A probe therefore leaves one to two intervals after the
last activity. The tick counter of the scan counts only while some stream
has ``A`` different from ``N``. A stream opens only with a data grant, which
also marks it active, so neither the counter nor the marks left from a
period with every stream closed can make it due early. A data grant clears
the stream's due flag, so no probe follows a data grant within one interval.

A 5-bit count per stream holds its data frames granted and not departed. It
rises with every data grant and falls with every data departure on either
port, at most 16 because each port holds at most eight fetched-ahead frames.
A due stream asks for a probe only while its count is zero, so a probe
that fell due while a data frame of its stream waits at a busy port follows
that frame, and never leaves ahead of a data frame of its stream granted
before it. A grant that reaches the buffer manager after the scheduler took
``N`` and before the probe's check makes the buffer manager refuse the
probe, because ``N`` then differs from its ``next_seq``. The refusal releases
the claim like a non-OK check answer, and the grant clears the due flag. A
probe needs the same budget as a retransmission, is charged the header
length and counts in ``PROBES``. An interval of 0 clears every due flag.

5.6 ACK output
--------------

Every change of ``A`` or ``B`` in the register is written to the ACK RAM one
cycle later, which marks the stream. The output register takes marked
streams round robin and reads the pair from the ACK RAM, so the pair is the
one of the last write before the load. A stream is not loaded while an
operation on it runs or while its ACK RAM write is in the same cycle, so a
base in the middle of a walk is never sent and no read meets a write of its
row. Changes of one stream while its update waits are merged.

5.7 Release time of an ACK point
--------------------------------

The slots that a report's ACK point passes are released in the write stage
of the buffer manager's ACK operation, four cycles after its issue. An alloc
issued from that cycle reads the new ``tail``. The time from the report's
last beat at the pins (cycle ``T``) is the sum of the steps in the table
below, which gives the bound of section 5.2 of the interface specification.
The counts ``m``, ``w``, ``x`` and ``b`` are taken from ``T`` to the release.

=================================== ============== ===============================================================
Step                                Cycles         Depends on
=================================== ============== ===============================================================
Port register and parser decision   3              Nothing. The report pulse is at ``T + 3``
Report FIFO                         0 or 1         A tie with port 0 holds a report of port 1 for one cycle
Load of the report's stream         3              None when the stream is already in a register
Load started before the report      2              A load for a selection or probe that the report then displaces
Reports handled first               16 each        ``m`` other reports: the one running at ``T``, those ahead of it
                                                   in the FIFO and later ones of its stream that hold the ACK
                                                   output back. A report takes at most 15 cycles and a swap one
Walks                               4 each         ``w`` window words that a walk of ``B`` reads, the report's own
                                                   walk and those of the reports and closes counted here
Other operations first              12 each        ``x`` selections, check answers, closes, ``NEXT_SEQ`` writes
                                                   and retransmission departures. Each costs a load, its step and
                                                   a second load of the report's stream. A departure holds the
                                                   report while its stamp waits, and a selection of the stream
                                                   after the report holds its ACK output back
Own report                          15             At most five map words
ACK RAM write and output load       1              A change in the last cycle of the operation holds the load
Output register                     1              None
Wait in the buffer manager          39             Promotion after 15 cycles, due scans and register requests of
                                                   other streams (buffer manager datasheet, section 4.2)
ACK points taken first              40 each        ``b`` ACK points of other streams that the output register
                                                   offers first, each a wait of up to 39 cycles and one cycle to
                                                   load the next
Issue to the table write            4              None
=================================== ============== ===============================================================

The sum is ``69 + 16 m + 4 w + 12 x + 40 b`` cycles, one cycle inside the
bound of the interface specification. Every term is bounded
by the traffic of the stream and the reports. The round robin of the output
register serves each other marked stream at most once before the report's
stream, and each such ACK point counts in ``b``.

6 Requests that meet
====================

Two operations on one stream never run at once, because the engine holds one
operation at a time and every operation reads and writes the context through
the register. The pairs of a stream that can still meet, in the pipeline or
at the other RAM ports, and their outcome are given in the table below.

====================================================== ============================================================
Requests                                               Outcome
====================================================== ============================================================
Two engine operations on one stream                    Serialized. The second finds the stream in the register and
                                                       reads every value the first wrote, without a RAM read.
Write-back of one stream and load of another           Same cycle, different rows of the context RAM.
Prefetch and the stream in the context register        No prefetch of that stream, so no row is held twice.
Prefetch and a write-back                              Never in one cycle. Write-backs happen at a load or a swap,
                                                       prefetches only while an operation runs.
Shadow register and a later write of its row           None happens. Only the context register's stream is written
                                                       back, and a stream in the shadow register is swapped in,
                                                       never loaded.
Choice of a stream whose prefetch is filling           The choice waits one cycle, then swaps.
Load of a stream written back two cycles before        The RAM holds the write-back, which ended before the read.
Data grant and an operation on the stream in register  The register takes the new ``N`` at the edge. The operation
                                                       of that cycle uses ``N`` before the grant.
Data grant and a load of the same stream               A grant written to the ``N`` RAM in L1 is forwarded and the
                                                       read skipped. Grants in L1 and L2 are taken at L2.
Report and a data grant in one cycle                   The report uses ``N`` before the grant.
ACK point reaching ``N`` and a grant in one cycle      The stream stays open.
Data grant and ``NEXT_SEQ`` write of one stream        Serialized by the buffer manager. A grant write of the last
                                                       cycle is overruled by the ``NEXT_SEQ``, whose clear of the
                                                       ``N`` flag goes last in the edge.
Report and check answer of one stream                  Applied in arrival order. In one cycle the report goes first.
Report and a departure of a retransmission             A report waits while a stamp waits, so it sees every
                                                       departure of earlier cycles and none of its own cycle.
Stamp and record allocation in one cycle               The allocation is written first, the stamp one cycle later.
Stamp of a record freed in the same cycle              The stamp is dropped, the record stays not departed.
Departure of a check whose record was freed earlier    The port's check was marked not live when the record was
                                                       freed, so the departure stamps nothing, also when a later
                                                       check of the stream holds the record again.
Left-ring answer and a full event queue                The packet stays pending and its stream is not selected.
Wait RAM write and event load                          A stream is loaded only after its wait flag is set, which
                                                       happens in the edge of the write.
Base passing a packet with a check in flight           The answer is dropped and the record freed. Charge and count stay.
Report showing a retransmission present, older report  The packet is closed, and the older report's bit is ignored.
Mode commit between a grant and a report of new path A Only reports of the granted path re-arm or close the packet.
Base passing a waiting packet                          The wait and the held event are dropped, no event is sent.
Event queue freeing while a report of the stream waits The event waits until the report has ended.
Event accepted and close of the previous event         No event is loaded while a close waits.
ACK RAM write and ACK output load of one stream        The load waits one cycle and reads the new pair.
Engine operation and ACK output load of its stream     The load waits for the end of the operation.
Mode commit during a selection                         The check keeps the path, port and length of the selection.
Mode commit with a check in flight                     The check keeps the path and port of its request.
Probe and a data grant of its stream in one cycle      The probe carries ``N`` before the grant.
Probe owed and ``A`` reaching ``N`` before its take    The probe is dropped, because the take tests the open flag.
``NEXT_SEQ`` write during an operation on the stream   The write waits in a queue of four until the engine is idle.
``NEXT_SEQ`` write and a check answer                  The answer finds its record free and is dropped.
``NEXT_SEQ`` write while a packet waits                The wait is cleared and a held event of the stream is
                                                       withdrawn, so no event is sent and the stream is selected
                                                       again at once. An event taken before the write is closed
                                                       first, because the close goes ahead in the choice.
Reset in mid-operation                                 Every flop is cleared, written flags included, so RAM rows
                                                       read as reset. Checks in flight are forgotten.
====================================================== ============================================================

7 Verification
==============

The testbench ``dv/retx/tb_retx.sv`` runs the unit in the reduced
configuration against the reference model ``jsn_retx_ref_pkg``, which follows
section 7 of the interface specification. The testbench models the buffer
manager's answers from a retained window ``[tail, N)`` whose tail follows the
ring size and the base, and refuses a probe whose ``N`` is stale. It departs
every check and every granted data frame after a random delay, with at most
eight data frames of a stream in flight, and has a report source, random
budgets and an event queue that stalls for long stretches. A probe must not
appear while a data frame of its stream granted three or more cycles before
is in flight.
Every check is compared with the model's oldest pending packet when it
appears and must use path A or, within eight cycles of a mode commit, the
path A before it, with budget on that path. Every ACK update must be a pair
the model held, every event must close a waiting packet, and charges, rate
samples and counters are compared one by one. After the traffic stops, no stream may keep a pending packet
while it has a free record.

Every run clocks the unit through ``jsn_clock_gate`` enabled by
``active_o``, and ``TB_UNGATED`` builds it on the free clock instead. On the
free clock the testbench fails a run when an input valid, a handshake or a
RAM enable meets ``active_o`` low. After the traffic stops and the probe
interval is set to 0, ``active_o`` must fall within 500 cycles and stay low
for four ticks, and the log gives the share of cycles with the gate open.
The gate is also held open while ``rst_n`` is low (section 10). The
testbench drives ``seg_bound_i`` with every ``SEGMENT`` it writes, as the
buffer manager does for a ring that holds no larger packet, and
``segmentbound`` raises it on its own. The runs of ``make test-retx`` are
listed in the table below.

================ =====================================================================
Run              Case
================ =====================================================================
``wrap``         ``N`` and ``B`` near 2^32, maps below and above the wrap
``words``        Maps over two and over five words
``notdeparted``  Report with a later echo before the retransmission departed
``echo``         Echo earlier than, equal to and later than the departure
``twopath``      Report from a path that is not path A
``leftring``     One event, closed packet, base passes it once ``A`` reaches it
``eventfull``    Event queue stalled for 1,000 cycles while another stream is served
``ackorder``     ACK points out of order
``ackbeyond``    ACK point beyond ``N`` rejected, ACK point equal to ``N`` taken
``probes``       Probes after the interval, stop at ``A = N`` and at an interval of 0
``probeorder``   No probe while a data frame of the stream is in flight, and none within one
                 interval of a data grant that follows a probe due behind a held retransmission
``latency``      Report to check, map over five words and a base move
``edge``         Last entry of the window, in the low slots of the base word
``present``      Packet shown present, then an older report marking it, base walk past it
``lateanswer``   Report moving ``A`` past ``q`` while the left-ring answer of ``q`` is held
``pathcommit``   Mode commit between a grant and reports on the new and the granted path
``seqfirst``     ``NEXT_SEQ`` write as the first request after a reset, then a check
``seqwait``      ``NEXT_SEQ`` write while a left-ring packet waits on a full event queue
``segmentbound`` ``SEGMENT`` lowered from 128 to 21 units with the bound held at 128. The
                 retransmission of a retained packet must be claimed at least 8,192 bytes
                 plus its headers
``passedevent``  Event queue full, a left-ring packet passed by a report, queue freed at 14 offsets
``commitselect`` Mode commit to a path without budget at 48 offsets of two selections
``rate``         400 reports back to back, five words each, base moving
``reset``        Random traffic with a reset in the middle
``random-1..3``  Random traffic on eight streams, some starting near 2^32
================ =====================================================================

The figures in the table below were measured by ``make test-retx``.

=================================== ========== ===========
Figure                              Target     Measured
=================================== ========== ===========
Report to check, idle unit          16 cycles  16 cycles (``latency``)
Report rate, five-word maps         16 cycles  14.5 cycles per report (``rate``)
=================================== ========== ===========

The ``rate`` run stops issuing checks once every record is in use, so it
measures reports with few answers between them. Its reports rotate over the
eight streams, so every report finds its stream in the shadow register and
pays the swap cycle. In the ``latency`` run the
rounds from the third on find a closed packet in the base word and pay for
one walk read, which gives the 16 cycles. The first two rounds take 13 and
15 cycles.

8 Assertions
============

The unit checks the properties below in simulation.

======================================== ===========================================================
Assertion                                Property
======================================== ===========================================================
``a_req_stable``                         Check request held stable until taken
``a_one_per_port``                       No check issued on a port with one in flight
``a_answer_room``, ``a_answer_expected`` Every answer has a check in flight and room in the queue
``a_unrec_taken``                        An event is offered only while the queue has room
``a_pass_hidden``                        A passed packet's event is held back, never taken
``a_issue_eligible``                     No check for a waiting or busy stream
``a_candidate_config``                   The registered path and lengths are the candidate's own
``a_ack_stable``, ``a_unrec_stable``     ACK update and held event stable until taken or dropped
``a_alloc_free``                         A record is never allocated twice
``a_event_waits``                        An event is shown only for a waiting packet
``a_code_legal``                         Code 3 is never written
``a_map_record_busy``                    A retransmitted code never refers to a free record
``a_report_bound``                       A report ends within 4 + 4 x 16 + 2 x 5 cycles
``a_seqset_room``, ``a_stamp_room``      No ``NEXT_SEQ`` write or departure stamp is lost
``a_active_inputs``                      ``active_o`` is high with every input the unit takes
``a_active_rams``                        No RAM enable while ``active_o`` is low
``a_load_miss``                          A load is started only for a stream that is not in the register
``a_op_hit``                             Every execute step works on the stream in the register
``a_wait_read``                          The event register reads the wait RAM only for a waiting stream
``a_seqset_hidden``                      A ``NEXT_SEQ`` write never meets an event of its stream that was taken
``a_prefetch_distinct``                  A prefetch never reads a stream that a register holds
``a_shadow_distinct``, ``a_swap_valid``  The two registers never hold one stream, a swap needs a filled shadow
``a_no_collision``                       No RAM read meets a write of its row (``jsn_ram_1r1w``)
======================================== ===========================================================

9 Synthesis
===========

The unit is synthesized on its own at full size (128 streams) by ``make
synth-unit UNIT=jsn_retx``, which runs the synthesis step of the OpenROAD
flow, buffers the netlist with ``repair_design`` in the unit's floorplan and
times it at the slow corner against ``syn/constraints.sdc``, with the reset
out of setup timing and 4.0 ns of delay on every input and output. The
figures of three commits are given in the table below. The first is the
design before the load stage. The second adds the load stage, the walk's
passed slots taken from the word read, the registered valid bit of the word
read and the registered path and lengths of the candidate. The third adds
the sequence number without an adder and the two window banks.

=================================== ============= ============= =============
Figure                              19e4599       3800629       46277e7
=================================== ============= ============= =============
Cells, macros included              168,718       169,925       173,688
Flops                               13,774        13,793        13,798
Buffers (``buf``)                   92,793        93,404        95,424
Multiplexers (``mux2``, ``mux4``)   16,375        15,088        15,550
Macros                              29            29            33
Area (um2)                          6,520,906     6,539,238     6,718,819
Worst slack before buffering        -38.2 ns      -11.5 ns      -102.6 ns
Worst slack after buffering         -11.2 ns      -1.6 ns       -96.4 ns
Total negative slack, buffered      -18,177 ns    -598 ns       -10,518 ns
Failing endpoints, buffered         3,063         780           995
=================================== ============= ============= =============

The worst paths after buffering are listed in the table below.

======== ==========================================================================================
Commit   Worst path after buffering
======== ==========================================================================================
19e4599  Word register through the valid bit of the word read (an unbuffered net of 284 loads), the
         walk target, the move distance and the passed slots to the zero-write register
3800629  Window RAM (9.1 ns to its output) through the pending search, the found slot and the
         sequence number adder to ``flight_q`` and ``retx_req_o``
46277e7  Event pointer through the round-robin pick to the read multiplexer of the wait RAM, whose
         select net of 1,096 loads was left unbuffered (50 ns)
======== ==========================================================================================

The best figure of these three is that of commit 3800629, 1.6 ns short of
meeting 64 MHz and 3.6 ns short of the aim of 2 ns of slack. The logic of
the event pointer and the wait RAM is the same in all three commits. The
event pointer is now kept as a one-hot mask, and the pick reads the wait
RAM through one-hot selects (lowest set bit of the doubled request vector),
in the same order as before. ``make synth-unit UNIT=jsn_retx`` at full size
then gives +0.712 ns after buffering with no failing endpoint, against
-47.0 ns and 173 failing endpoints (155 behind the pointer's net) before. Whether a high-fanout net
is buffered depends on the netlist that ABC produces, and ``repair_design``
left several such nets unrepaired in every run.

The ``N`` and wait RAMs hold 4,096 bits each and stay flop arrays inside
``jsn_ram_1r1w``, which maps only arrays above 4,096 bits to macros. Their
reads meet no choice of the engine any more. The ``N`` RAM is read from the
registered engine stream or, for a prefetch, from the stream of the report
at the input, and the wait RAM from the round-robin pick of the event
register. Their 128-way read multiplexers are still the widest select nets
of the unit, and commit 46277e7 shows that the flow does not always buffer
them. A 256 x 32 two-port macro, the smallest shape that holds 128 rows,
takes 96,267 um2, about half the area of the 4,096 flops (49.0 um2 each)
that each array uses, and carries no clock load while idle.

10 Clock gating
===============

The unit runs on its own gated clock (gate 10), and ``active_o`` requests it.
The output is high in every cycle in which a flop or a RAM of the unit can
change, and it is combinational from the inputs and the flops of the unit.
It is the OR of the terms in the table below.

============== ================================================================================
Group          Terms
============== ================================================================================
Inputs         Configuration write, report valid, data grant (``GrantOk`` and ``KindData``),
               check answer, departure on either port, mode commit handshake
Selection      A stream that wants a check or probe, a selection past its pick step
Probe scan     A tick while the interval is above zero and some stream has ``A != N``, a due
               flag of a closed stream or of an interval of 0
Window engine  Engine step other than idle, ``NEXT_SEQ`` or close waiting, departure stamp
               waiting, answer queued, grant or ACK RAM write registered
Outputs        Check request or ACK update waiting for its handshake, a held event, a stream
               with a changed ``A`` or ``B``, a waiting packet whose event is not held, a registered
               charge, rate sample, counter or rejection pulse
Reset          The first cycle after reset, which makes the answer and ``NEXT_SEQ`` queues ready
============== ================================================================================

A stream that wants a check but lacks budget keeps the gate open, because
the buckets are level inputs from the path rate unit and the selection
compares them in every other cycle. An event held by a full event queue
keeps it open in the same way. The window, record and context RAMs are
enabled only by engine steps, a load, a selection read, a record allocation,
a stamp and a report handshake. The ``N`` RAM is written only in the cycle
after a grant, the ACK RAM only with a registered write or an output load,
and the wait RAM only with an applied left-ring answer or an event load, so
no RAM is enabled while ``active_o`` is low. With no
report to handle, no check owed and every stream either closed or without a
probe timer, ``active_o`` is low also at ticks.

11 Open points
===============

The points below are known and not resolved.

* A stream with a waiting packet is not selected at all. Section 7.7 of the
  interface specification keeps its other pending packets eligible.
* A walk that passes a packet closed by a map can add up to four cycles per
  word to the report that triggers it, so the report to check latency then
  exceeds 16 cycles. The ``latency`` run covers one walk read, not a walk that
  moves.
* An operation on a stream in neither register waits the choice cycle and
  two load cycles, and one in the shadow register waits the swap cycle. A
  report that finds the engine idle with another stream in the register
  therefore reaches its check three cycles later than one whose stream is in
  the register.
* The map write goes from the window RAM output through the code update to
  the RAM input in one cycle.
* The ``N`` RAM and the wait RAM (32 x 128 bits each) are flop arrays,
  because ``jsn_ram_1r1w`` uses macros only above 4,096 bits. Their 128-way
  read multiplexers have the widest select nets of the unit, and one of them
  was left unbuffered in the last synthesis (section 9).
* The unit misses 64 MHz after buffering, by 1.6 ns at best (section 9). The
  worst path of that run goes from the window RAM through the selection to
  the sequence number of the check, which the last commit builds without an
  adder. The last run was decided by an unbuffered net, so the effect of its
  changes on the selection path is known only from the slack of that path
  in the same run.
* ``a_active_inputs`` and ``a_active_rams`` are sampled on the gated clock,
  so they only see cycles in which the gate is open. The checks that matter
  are those of the testbench on the free clock (section 7).
* The testbench holds the gate open while ``rst_n`` is low. The simulator
  (Verilator 5.052) does not abort an assertion attempt when the
  ``disable iff`` condition rises and falls between two edges of the
  assertion clock, so a reset taken with the gate closed can fail an
  assertion started before it. The unit needs the first edge after reset
  only, which it requests itself.
* The window engine serves one operation at a time. The measured report rate
  meets the target, and under load the report to check latency exceeds 16
  cycles while other reports are in the engine.
