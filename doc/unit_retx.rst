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

Packet states are kept in one single-port RAM behind ``jsn_ram_sp``. Every
other per-stream value is held in flops, so that selection, probes and the
ACK output can look at every stream in the same cycle. One window engine
serializes every operation that reads or writes the window RAM: reports,
check answers, event closes, selections and ``NEXT_SEQ`` writes. An operation
on one stream therefore never meets another operation on the same stream.

The unit is split into the modules in the table below. ``jsn_retx_window``
instantiates the other window modules and keeps the step sequence of the
engine.

===================== ============================================================
Module                Content
===================== ============================================================
``jsn_retx``          Configuration snoop, probe scan, selection, checks in flight, charges, counters
``jsn_retx_window``   Idle choices, step sequence and stream updates of the window engine
``jsn_retx_stream``   Per-stream state in flops, stream flags, ACK and event outputs
``jsn_retx_records``  Record RAM, allocation writes and departure stamps
``jsn_retx_step``     Report fields, base moves, zero writes, walk and map word choice
``jsn_retx_access``   Window RAM port, word read, selection and record allocation
``jsn_retx_word``     Map update, walk target and pending search of the word read
``jsn_retx_pkg``      Window layout, state codes, engine steps, serial arithmetic
===================== ============================================================

2 Ports
=======

The ports are listed in the table below. Types are those of ``jsn_pkg``, and
directions are seen from the unit.

========================= === ==================== ==================================================
Port                      Dir Type                 Function
========================= === ==================== ==================================================
``clk``, ``rst_n``        in  logic                Clock and asynchronous reset
``time_i``                in  ``time_t``           Tick pulse and time of day
``cfg_wr_*``              in  ``cfg_write_t``      ``PROBE_INTERVAL``, ``SEGMENT`` and ``NEXT_SEQ`` are used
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

3 Window
========

3.1 Storage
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
256 bits at full size (512 Kbit). The code of sequence number ``s`` is slot
``s[5:0]`` of word ``s[9:6]``. Every word has a valid bit in flops, and a word
whose valid bit is clear reads as all idle. Reset and ``NEXT_SEQ`` clear the
valid bits, so the RAM needs no clearing pass.

Each stream has 12 departure records. The busy and departed flags are flops.
The departure time (32 bits), the window index of the packet (10 bits) and
the path of the check (5 bits) are kept in a record RAM of 128 x 564 bits
behind ``jsn_ram_1r1w``. A record is allocated with the index and the path
when a check is issued, stamped when its retransmission departs, and freed
by a non-OK answer, a dropped answer, a re-arm, a close by a report or a
base move past its packet.

Two 16-bit hint vectors per stream mark the words that may hold a pending
or a closed packet. A clear hint is exact. A set hint is cleared by the next
selection that reads the word and finds no pending packet.

3.2 Base moves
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
word. A walk that stops at once, because the packet at ``B`` is not closed,
starts the first map read in the same cycle.

4 Operations
============

4.1 Report
----------

A report is taken when the engine is idle, no answer, close or ``NEXT_SEQ``
write waits, and no departure stamp waits for the record RAM. The steps are
listed in the table below.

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
holds the engine for at most 15 cycles. ``N`` is the value before a data grant of the same cycle.

4.2 Check answers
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

4.3 Events and closes
---------------------

A stream holds at most one packet that waits for the event queue. While it
waits, the stream is not selected. An event register takes waiting streams
round robin. When the queue accepts the event the packet is closed, with one
masked write, and ``B`` walks when the packet was at ``B``. A close waits in a
one-entry register, and no new event is loaded until it has been applied.

The held event is offered (``unrec_valid_o``) only in cycles in which
``unrec_ready_i`` is high and no report of its stream is at the report input
or in the window engine. It is therefore taken in every cycle in which it is
offered, and ``unrec_valid_o`` depends on ``unrec_ready_i``. A report that
moves ``B`` past the waiting packet empties the event register, so the
packet returns to idle with no event and no count.

4.4 Selection
-------------

A stream asks for a check when it has a set pending hint, no waiting packet,
a free record, no check in flight and a free port on path A. A probe is asked
for when the stream is due and ``A != N``. Round robin picks one stream per
two cycles. The candidate's budget (both buckets of path A at least the
maximum frame, ``SEGMENT * 64`` plus the header length) is compared in the
next cycle and again in every cycle the selection waits for the engine.
When the engine takes the selection, path A, its port and the maximum frame
are registered, and the check and its record use these values. They are
also sent as a claim in the next cycle, which the path rate unit holds on
the path until the frame departs, and which is released if the selection
finds no packet or the answer is not OK. A probe is claimed in the same way
when it is issued. A selection
reads at most two words, finds the oldest pending packet from ``B``,
allocates the lowest free record and writes the check request. A port holds
one check or probe from its request until its departure, or until a non-OK
answer.

4.5 Probes
----------

A scan runs every ``PROBE_INTERVAL`` ticks. A stream that had no data grant
and no granted probe since the previous scan, and whose ``A`` differs from
``N``, becomes due. A probe therefore leaves one to two intervals after the
last activity. The tick counter of the scan counts only while some stream
has ``A`` different from ``N``. A stream opens only with a data grant, which
also marks it active, so neither the counter nor the marks left from a
period with every stream closed can make it due early. A probe needs the same budget as a retransmission, is
charged the header length and counts in ``PROBES``. An interval of 0 clears
every due flag.

4.6 ACK output
--------------

A stream whose ``A`` or ``B`` changed is marked, and the output register takes
marked streams round robin with their values at load time. A stream is not
loaded while an operation on it runs, so a base in the middle of a walk is
never sent. Changes of one stream while its update waits are merged.

5 Requests that meet
====================

The outcome wherever two requests meet is given in the table below.

====================================================== ============================================================
Requests                                               Outcome
====================================================== ============================================================
Report and check answer of one stream                  Applied in arrival order. In one cycle the report goes first.
Report and a departure of a retransmission             A departure is seen by reports taken from the next cycle on.
Report and a data grant in one cycle                   The report uses ``N`` before the grant.
Left-ring answer and a full event queue                The packet stays pending and its stream is not selected.
Base passing a packet with a check in flight           The answer is dropped and the record freed. Charge and count stay.
Report showing a retransmission present, older report  The packet is closed, and the older report's bit is ignored.
Mode commit between a grant and a report of new path A Only reports of the granted path re-arm or close the packet.
Base passing a waiting packet                          The wait and the held event are dropped, no event is sent.
Event queue freeing while a report of the stream waits The event waits until the report has ended.
Mode commit during a selection                         The check keeps the path, port and length of the selection.
Mode commit with a check in flight                     The check keeps the path and port of its request.
``NEXT_SEQ`` write during an operation on the stream   The write waits in a queue of four until the engine is idle.
Reset in mid-operation                                 Every flop is cleared, checks in flight are forgotten.
====================================================== ============================================================

6 Verification
==============

The testbench ``dv/retx/tb_retx.sv`` runs the unit in the reduced
configuration against the reference model ``jsn_retx_ref_pkg``, which follows
section 7 of the interface specification. The testbench models the buffer
manager's answers from a retained window ``[tail, N)`` whose tail follows the
ring size and the base, the framers' departures with random delays, a report
source, random budgets and an event queue that stalls for long stretches.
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
The gate is also held open while ``rst_n`` is low (section 10). The runs of
``make test-retx`` are listed in the table below.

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
``latency``      Report to check, map over five words and a base move
``edge``         Last entry of the window, in the low slots of the base word
``present``      Packet shown present, then an older report marking it, base walk past it
``lateanswer``   Report moving ``A`` past ``q`` while the left-ring answer of ``q`` is held
``pathcommit``   Mode commit between a grant and reports on the new and the granted path
``seqfirst``     ``NEXT_SEQ`` write as the first request after a reset, then a check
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
Report rate, five-word maps         16 cycles  13.6 cycles per report (``rate``)
=================================== ========== ===========

The ``rate`` run stops issuing checks once every record is in use, so it
measures reports with few answers between them. In the ``latency`` run the
rounds from the third on find a closed packet in the base word and pay for
one walk read, which gives the 16 cycles. The first two rounds take 13 and
15 cycles.

7 Assertions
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
``a_ack_stable``, ``a_unrec_stable``     ACK update and held event stable until taken or dropped
``a_alloc_free``                         A record is never allocated twice
``a_event_waits``                        An event is shown only for a waiting packet
``a_code_legal``                         Code 3 is never written
``a_map_record_busy``                    A retransmitted code never refers to a free record
``a_report_bound``                       A report ends within 4 + 4 x 16 + 2 x 5 cycles
``a_seqset_room``, ``a_stamp_room``      No ``NEXT_SEQ`` write or departure stamp is lost
``a_active_inputs``                      ``active_o`` is high with every input the unit takes
``a_active_rams``                        No window or record RAM enable while ``active_o`` is low
======================================== ===========================================================

8 Synthesis
===========

The unit was synthesized on its own at full size (128 streams) by the
synthesis step of the OpenROAD flow and timed by OpenSTA at the slow corner
against ``syn/constraints.sdc``, as ``syn/synth.mk`` does for the whole
design. No make target covers a single unit, so the commands are given
below. They were run in a build folder with ``TMPDIR=/tmp``, and the copy of
``syn/config.mk`` sets ``DESIGN_NAME = jsn_retx`` and reads only
``rtl/common``, ``jsn_pkg`` and the files of ``rtl/core/retx.f``, with
``jsn_pkg.sv`` and ``jsn_retx.sv`` of commit 37a253b.

.. code-block:: sh

   make -f $FLOW_HOME/Makefile DESIGN_CONFIG=<copy of syn/config.mk> \
        WORK_HOME=<build folder> NUM_CORES=4 synth
   sta -no_init -exit <script>

The script reads the slow Liberty files of the cells and macros,
``1_2_yosys.v`` and ``syn/constraints.sdc``, turns off recovery and removal
checks and reports the worst slack. For the last row of the table, OpenROAD
ran ``repair_design`` on the same netlist in an empty floorplan before the
same report. Nothing was placed, so it used the wire load models of the
Liberty files instead of parasitics. The results are given in the table
below.

=============================================== ===========================================
Figure                                          Value
=============================================== ===========================================
Cells, macros included                          291,740
Cells in ``jsn_retx_stream``                    243,630
Buffers (``sg13g2_buf_*``)                      145,163
Flops                                           27,307
Macros                                          4 x RM_IHPSG13_1P_2048x64, 18 x RM_IHPSG13_2P_256x32
Area, macros included                           7.65 mm2 (macros 3.70 mm2)
Yosys CPU time                                  933 s (ABC 765 s)
Worst setup slack at 64 MHz                     -657.1 ns
Worst setup slack after ``repair_design``       -25.2 ns
=============================================== ===========================================

Every per-stream value is a flop, so each read of a stream value is a
128-way multiplexer. The engine stream is read through one set of these
multiplexers, and a report takes its ACK point, ``N`` and departed flags from
them at its handshake, when the engine stream is the report's stream. The
masks of the engine stream are updated once from that read and written back.
Records are written with a one-hot mask, and the round-robin picks and the
first-set searches isolate the lowest set bit instead of looping over every
position. Before these changes the window engine was one module of about
157,000 generic gates (Yosys ``synth -noabc``), and its ABC run in the same
flow was stopped after 63 minutes of CPU time without ending.

The first slack is set by nets that are not buffered, because ABC maps one
module at a time and buffers no net that enters a module. The engine stream
index drives 5,774 loads in ``jsn_retx_stream`` and the candidate register of
``jsn_retx`` drives 1,026, with transitions of hundreds of nanoseconds. After
``repair_design`` the worst path still starts at the candidate register,
which was left with its 1,026 loads (21 ns). About 17 ns of logic follow,
from the idle choice of the engine stream through the 128-way read, the walk
target of the word module, the base move of ``jsn_retx_step`` and the logic
of ``jsn_retx`` back into the departed flags of ``jsn_retx_stream``. That path
joins the stream choice of a selection with the base move of a walk, which
never fall in the same cycle, but the timing run counts it. The unit does not
meet 64 MHz on this evidence.

9 Clock gating
==============

The unit runs on its own gated clock (gate 10), and ``active_o`` requests it.
The output is high in every cycle in which a flop or a RAM of the unit can
change, and it is combinational from the inputs and the flops of the unit.
It is the OR of the terms in the table below.

============== ================================================================================
Group          Terms
============== ================================================================================
Inputs         Configuration write, report valid, data grant (``GrantOk`` and ``KindData``),
               check answer, departure on a port with a check in flight, mode commit handshake
Selection      A stream that wants a check or probe, a selection past its pick step
Probe scan     A tick while the interval is above zero and some stream has ``A != N``, a due
               flag of a closed stream or of an interval of 0
Window engine  Engine step other than idle, ``NEXT_SEQ`` or close waiting, departure stamp
               waiting, answer queued
Outputs        Check request or ACK update waiting for its handshake, a held event, a stream
               with a changed ``A`` or ``B``, a waiting packet whose event is not held, a registered
               charge, rate sample, counter or rejection pulse
Reset          The first cycle after reset, which makes the answer and ``NEXT_SEQ`` queues ready
============== ================================================================================

A stream that wants a check but lacks budget keeps the gate open, because
the buckets are level inputs from the path rate unit and the selection
compares them in every other cycle. An event held by a full event queue
keeps it open in the same way. The window and record RAMs are enabled only
by engine steps, a selection read, a record allocation, a stamp and a report
handshake, so neither RAM is enabled while ``active_o`` is low. With no
report to handle, no check owed and every stream either closed or without a
probe timer, ``active_o`` is low also at ticks.

10 Open points
==============

The points below are known and not resolved.

* A stream with a waiting packet is not selected at all. Section 7.7 of the
  interface specification keeps its other pending packets eligible.
* A walk that passes a packet closed by a map can add up to four cycles per
  word to the report that triggers it, so the report to check latency then
  exceeds 16 cycles. The ``latency`` run covers one walk read, not a walk that
  moves.
* The unit misses 64 MHz before placement by 25.2 ns after buffering
  (section 8). Paths that join steps of different states are not separated
  by constraints, and the candidate register of ``jsn_retx`` drives 1,026
  loads. The map write goes from the RAM output through the code update to
  the RAM input in one cycle.
* More than half of the cells of ``jsn_retx_stream`` (133,990) are
  ``sg13g2_buf_1`` cells that the flow's ABC run adds, many of them in chains.
  Their cause has not been found.
* ``a_active_inputs`` and ``a_active_rams`` are sampled on the gated clock,
  so they only see cycles in which the gate is open. The checks that matter
  are those of the testbench on the free clock (section 6).
* The testbench holds the gate open while ``rst_n`` is low. The simulator
  (Verilator 5.052) does not abort an assertion attempt when the
  ``disable iff`` condition rises and falls between two edges of the
  assertion clock, so a reset taken with the gate closed can fail an
  assertion started before it. The unit needs the first edge after reset
  only, which it requests itself.
* The window engine serves one operation at a time. The measured report rate
  meets the target, and under load the report to check latency exceeds 16
  cycles while other reports are in the engine.
