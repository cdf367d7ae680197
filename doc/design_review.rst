=============================
Jacksnipe-CC design review
=============================

1 Findings
==========

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets recomputed. Every finding below
changed the architecture. The last column names the test or run that covers
the finding. A test that is not yet in the suite is marked as open, and the
finding stays open in the known-issues list until it is.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Packet q is lost, its retransmission is lost, and it ages out and is
       closed with one event. The receiver's ACK point stays at q, the window
       base stops at q+1, and later losses at or beyond q+1+1,024 leave the
       ring with no event.
     - Correctness
     - Every data frame carries the window base as the release point. The
       receiver's ACK point passes packets that fell below a release point.
       The window base is the ACK point moved past closed packets.
     - Message model of ``make model``. ``dr_unrecoverable_then_losses``.
   * - 2
     - A two-path stream gets ACK 900 on path A, then a late report on path
       B with ACK 600. The base moves back and a delivered packet is reported
       unrecoverable.
     - Correctness
     - An ACK point is taken only if it is ahead of the current one and not
       beyond the next sequence number.
     - Message model of ``make model``. ``make test-bufmgr`` and
       ``make test-retx`` check that an ACK point moving back or beyond the
       next sequence number is ignored. ``dr_ack_reorder_two_paths``.
   * - 3
     - A repeated loss bit re-arms a retransmission that has not yet left,
       and the packet is sent twice. A fast path's reports re-arm a
       retransmission in flight on a slow path.
     - Requirement
     - A retransmission granted but not departed is never re-armed. Each
       retransmitted packet keeps its own departure time, and only reports
       of the retransmit path (path A) with a later echo re-arm it.
     - Message model of ``make model``. ``retx_inflight_one_path``,
       ``retx_inflight_two_paths``. ``make test-retx``.
   * - 4
     - A group closed by timeout or at k while the stream's next frame is
       already granted and fetched. That frame opens the next group in the
       same context and overwrites the unread parity rows.
     - Correctness
     - Membership, index and close are decided at grant. Parity frames take
       the stream's next slots on the path. The next data grant of the path
       slot waits until the last parity row has been read.
     - ``parity_timeout_short`` (a group timed out while the stream's next
       packet waited), ``parity_close_at_k_contention``. ``make test-bufmgr``
       (``parity-1`` to ``parity-4``) and ``make test-pacer``
       (``parity_wait``) check that no data grant of the slot passes the
       group's parity frames.
   * - 5
     - A DRAM read error aborts a first-departure frame after half its bursts
       entered the parity accumulator, and the group's parity decodes a
       wrong frame.
     - Correctness
     - An aborted first-departure frame poisons its group. No parity frames
       are sent and the context is freed.
     - ``parity_read_error``. The parity frames of a poisoned group are sent
       aborted, so the MAC discards them (a departure from the plan, in
       ``microarchitecture.rst``). ``make test-framer``
       (``parity_poisoned``).
   * - 6
     - After a reset in mid-traffic the engine restarts at sequence 0 while
       the receiver's ACK point is 5,000. The ACK releases everything and new
       losses are ignored.
     - Correctness
     - Per-stream session number in data headers and reports. A report with
       the wrong session goes to software. An ACK point beyond the next
       sequence number is rejected.
     - Top-level ``reset_mid_traffic`` and ``depart_reset`` check that
       sequence numbers restart at 0 and frames carry the session number.
       ``dr_reset_receiver_not_reset`` runs a receiver that is not reset.
   * - 7
     - A new-data frame fetched just before a report ends makes the
       retransmission wait about 260 cycles against a target of about 90.
     - Target
     - The port chooses its next frame when a frame starts. Retransmissions
       land in their own cut-through area of the egress buffer.
     - ``make test-dram_rd`` checks that a retransmission overtakes a
       fetched-ahead data frame (32 cycles from request to first beat at
       26 cycles of read latency). ``dr_fetched_ahead_waiting`` and
       ``make measure-retx-latency`` at the top level.
   * - 8
     - The other port refills an empty 8 KB buffer with 128 beats of reads
       just before a retransmission read, which then waits 25.6 + 128
       cycles.
     - Target
     - Retransmit reads go first. New-data bursts are issued no faster than
       the read channel returns them.
     - ``make test-dram_rd`` measures the retransmit latency with the other
       port refilling (at most 46 cycles from request to first beat at 26
       cycles of read latency). ``dr_other_port_refill`` fails at the top
       level (102 cycles against 90) and is a known failure.
   * - 9
     - A context of 32 KB cannot hold 4 rows of 16 + 8,192 bytes, and the
       last half-beat of each row spills into the next context.
     - Correctness
     - Metadata columns are kept in a separate store, so a context is exactly
       4 x 8,192 bytes.
     - ``parity_r4_8k_adjacent`` with the reedsolo check of every parity
       column in the pcap check. ``make test-framer``
       (``parity_adjacent``).
   * - 10
     - At full load a retransmission goes first at a frame boundary and the
       next data frame starts 510 cycles after its slot.
     - Target
     - Frames become eligible up to one frame time early. A retransmission
       goes first only if the earliest eligible frame still meets its slot
       plus 260 cycles. Restarting streams are phased away from others.
     - ``make test-pacer`` checks every departure against its slot (one
       test, ``pacer_drift``, misses and is a known issue).
       ``make measure-pacing`` and ``make measure-throughput`` check every
       departure at the top level without retransmissions.
   * - 11
     - Eight contexts per port serve 16 of the 64 streams of the throughput
       test, and the other 48 send without parity.
     - Requirement
     - 32 contexts per port at full size. A commit that names a context
       bound to another stream is refused with an error status.
     - ``parity_commit_refused``. ``make measure-throughput-64
       MEASURE64_ARGS=+PARITY`` gives 64 streams k = 32 and r = 4 in their
       own contexts, and every parity column matched reedsolo (its pacing
       miss is in the known issues).
   * - 12
     - A 10GBASE-R line carries less than 10 Gb/s of new data with headers,
       preamble and gaps.
     - Note
     - None in the design. The MAC sink models accept up to the port's
       16.4 Gb/s in the throughput test.
     - ``make measure-throughput``: the MAC sinks accept one beat per cycle,
       the port's 16.4 Gb/s.

2 Second review of the plan
===========================

A second reading of the plan and the requirements worked six more cases
through the design. The table below gives each case, the change and the test
that covers it. Test names are those of ``dv/tests/cases/top_tests.txt`` and
of the unit testbenches.

.. list-table:: Second review
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - An engine reset lands after the memory controller accepted a 16-beat
       write address and six data beats. The controller still expects ten
       beats and takes them from the next packet, and a read outstanding on
       a reused ID returns as the new packet's payload.
     - Correctness
     - The port guard (``jsn_port_guard``) stays on the power-on reset. It
       completes open write bursts with zero strobes, drains every response
       and read beat, ends open egress frames with TLAST and TUSER, and holds
       the engine in reset until it has drained.
     - ``make test-port_guard`` (twelve cases on seeds 1 to 3, resets at
       random points under traffic and in the cycle after a stalled W or
       egress beat), ``reset_mid_traffic`` and ``reset_engine_alone`` with
       the protocol checkers of the top-level testbench.
   * - 14
     - A stream sends sequence numbers 0 to 999 and stops, and 999 is lost.
       No later frame shows the receiver that 999 exists, so it is neither
       delivered nor reported.
     - Correctness
     - A stream with unacknowledged sequence numbers that has sent nothing
       for ``PROBE_INTERVAL`` sends a header-only probe on its retransmit
       path with its next sequence number and release point.
     - ``retx_tail_loss``. ``make test-retx`` (``probes``).
   * - 15
     - After an outage the first full loss maps of 64 streams close 16,384
       packets at once. The event queue overflows and the sequence numbers
       of the closed packets are lost to software.
     - Requirement
     - A packet is closed only in the cycle the event queue accepts its
       unrecoverable event. Until then it stays pending and its stream is
       passed over. Drop events never displace unrecoverable events.
     - ``retx_event_queue_full``. ``make test-retx`` (``eventfull``),
       ``make test-regs`` (event queue cases).
   * - 16
     - A retransmission is lost again while other packets of the stream are
       retransmitted. A stream-wide round mark moves past the echo of every
       later report, so the packet is never retried.
     - Target
     - Each retransmitted packet names one of 12 departure records of its
       stream with the full departure time. The echo is compared with that
       packet's own departure.
     - ``retx_lost_retransmission``. ``make test-retx`` (``echo``).
   * - 17
     - After a path rate change the two-path split by byte totals sends
       every frame to one path for as long as the history took to build.
     - Correctness
     - One signed, bounded accumulator per stream, which adds the frame
       length times the other path's rate, and whose sign picks the path.
     - ``twopath_split`` checks the bytes per path against the rate ratio
       before and after a path rate change. ``make test-pacer``
       (``two_path``).
   * - 18
     - After an outage longer than 65,536 packets the saturated 16-bit
       release distance makes the receiver skip packets that were never
       reported.
     - Correctness
     - Every frame carries the full 32-bit release point.
     - ``release_point_outage``. Header layout checked in every top-level
       test and by ``check_pcap.py``.

3 Review of the transmit path
=============================

A reading of the landed transmit path found the faults below. Each fault
has a test that failed on the design as it stood.

.. list-table:: Transmit path review
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - An 8 KB retransmission passes a 16-beat retransmit area one burst at
       a time and leaves with TVALID low inside the frame, which a 10G MAC
       aborts.
     - Correctness
     - A 64-beat retransmit area, and a frame starts only when the data to
       finish it will arrive in time.
     - ``retx_8k_read90``. Every top-level test fails on TVALID low inside a
       frame. ``make test-dram_rd`` (``gap_free_90``), ``make test-framer``.
       With reordered reads two retransmissions started together still
       leave gaps in the unit test (``dram_rd_gap_free_90_reorder``, known
       failure).
   * - 20
     - Every ready data frame was urgent, so a waiting retransmission never
       went first while data was ready.
     - Target
     - Each data frame carries a deadline (ideal time plus 260 cycles). The
       framer sends the waiting retransmission first unless the fetched data
       frame would then miss its deadline.
     - ``dr_fetched_ahead_waiting``, ``make measure-retx-latency``,
       ``make test-framer``.
   * - 21
     - With the read channel valid on 90% of cycles, 52 departures of the
       64-stream run missed their slot by up to 372 cycles.
     - Target
     - Each port fetches up to 8 KB and seven frames ahead, and the read
       engine serves first the frame with the earliest deadline.
     - ``make test-pacer`` (``many_reads``, ``short_frames``).
   * - 22
     - Nine write errors on streams that are never granted hold the commit
       of every stream. Passing a dropped slot released retained packets. A
       burst of three write errors on one stream held every commit or
       released retained packets early.
     - Correctness
     - Four runs of dropped slots per stream in the pointer table, a burst
       of any length in one run. A write error that needs a fifth run
       releases early only when the oldest run was already departed past.
     - ``make test-bufmgr`` (``void-overflow``, ``write-burst-1``,
       ``write-burst-8``, ``write-burst-64``, ``write-random``,
       ``random-7``, ``random-8``), ``write_error_bursts_1``. Partly open
       (known issues).
   * - 23
     - A mode commit between a port's pick and its grant sends the frame on
       a path whose bucket was never checked.
     - Correctness
     - The grant request carries the picked path. A data grant for a path
       that is no longer path A answers ``GrantStale`` and the frame is
       paced again on the new path.
     - ``retx_path_change``, ``make test-pacer`` (``mode_race``),
       ``make test-bufmgr`` (``stale-grant``).
   * - 24
     - The issued stream reaches the address pins of 22 macros through the
       arbiter without a register (0.029 ns of slack before placement).
     - Timing
     - The issued operation is registered before the table RAM address.
       The pacing table multiply and the 64-way bucket select have their
       own registers.
     - The issued operation is registered (``s0_q``) ahead of the table
       address. ``make synth`` was not run on this release. Open.
   * - 25
     - A read and a write of one address of a two-port macro in one cycle
       are undefined in the macro.
     - Correctness
     - An assertion in ``jsn_ram_1r1w`` fires in every test, and every caller
       forwards or avoids the case.
     - Every unit and top-level test.
   * - 26
     - An APB access that commits a mode or reads stream status has no
       time-out.
     - Robustness
     - The buffer manager issues such a request within 32 cycles. PREADY is
       low for at most 52 cycles, asserted in the register unit.
     - ``make test-regs`` (worst answer latencies), top-level tests.
   * - 27
     - The Rumur pipeline model followed an early two-stage plan.
     - Method
     - The model follows the buffer manager's pipeline as built.
     - ``make model``.
   * - 28
     - The ingest staging buffer took 18 two-port macros with most words
       unused.
     - Area
     - A single-port FIFO of two beats per word in 16 macros of 64 bits,
       full at 8 KB.
     - ``make test-ingest``, ``make area-ingest``.
   * - 29
     - A packet that the window base passes while its unrecoverable event
       waits for a full event queue is reported unrecoverable although the
       receiver acknowledged it.
     - Correctness
     - The event is offered only while the queue has room and no report of
       its stream is at the input or running, and a report that passes the
       packet withdraws it.
     - ``retx_event_withdrawn``. ``make test-retx`` (``passedevent``).
   * - 30
     - A mode commit while the retransmit scheduler reads its second word
       issues the check on the new path, whose budget was never compared.
       The retransmission then named the new path in its header.
     - Correctness
     - The path, port and frame length are registered when the selection is
       taken, and the buffer manager names the request's path in the frame.
     - ``retx_path_change_offsets``. ``make test-retx`` (``commitselect``).
   * - 31
     - A W or egress beat waits for READY when ``rst_n`` falls. The guard's
       own beat replaced it, so its data changed while valid.
     - Correctness
     - The guard keeps a copy of a beat from the first cycle it waits and
       shows it until taken, then completes the burst with zero strobes or
       ends the frame with TLAST and TUSER.
     - ``make test-port_guard`` (``reset_w_stalled``,
       ``reset_egress_stalled``), ``reset_mid_traffic``,
       ``reset_engine_alone``.

4 Review of the write-error change
==================================

The write-error rule was changed from a table of dropped slots per stream
to a rewind of the stream's head (interface section 4.3), and the change was
reviewed by working cases through it. The rows keep the numbers that the
architecture plan's review of the change gives them.

.. list-table:: Write-error review
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - With four runs of dropped slots per stream, a fifth separate write
       error of one stream holds every stream's commits, or releases
       retained packets early when the oldest run has already departed.
     - Correctness
     - No table. The head rewinds to the failed slot, the stream's later
       packets still being written are discarded at their commits, and the
       next packet reuses the slot.
     - ``write_error_bursts_1``. ``make test-write-errors``
       (``write_error_random``, ``write_error_bursts_8``,
       ``write_error_bursts_64``, not yet finished). ``make test-bufmgr``
       (``write-burst-1``, ``-8``, ``-64``, ``write-random``, with the
       commit bound of 64 cycles checked in every run).
   * - 14
     - Packets a@10, b@11, c@12 in flight. a fails and the head rewinds to
       10, then b also fails. A second rewind to 11 lets c commit slot 10,
       which still holds a's failed data.
     - Correctness
     - Only an error on a live packet rewinds. An error on a packet being
       discarded only drops it.
     - ``write_error_consecutive_2``, ``write_error_consecutive_3``.
       ``make test-bufmgr`` (``rewind-consecutive``). ``make model``
       (``jsn_bufmgr_pipe``; a copy that rewinds twice fails in 4,640
       states).
   * - 15
     - After a rewind the next packet takes the failed slot's number, and
       the packets discarded behind the error send no event.
     - Requirement
     - Packet numbers come from an ingest count that never rewinds. One
       drop event per error carries the first lost number and the count.
     - ``write_error_event_counts``, and every write-error test checks each
       event's number and count against the model. ``make test-bufmgr``,
       ``make test-ingest`` (descriptor number).
   * - 16
     - A slot whose writes always fail makes its stream rewind for ever and
       fills the event queue, so other streams lose events.
     - Progress
     - A second failure of the rewound slot stops the stream, with one
       kind 4 event and ``STATUS`` bit 1.
     - ``write_error_stuck_slot``. ``make test-bufmgr``
       (``slot-always-fails``).

5 Review of the retransmit pipeline
===================================

The retransmit scheduler was redesigned with its per-stream context in RAM
behind one pipeline (``unit_retx.rst`` section 2). The pipeline section was
reviewed by working colliding cases through it with only the specification
and that section, and a Rumur model of the pipeline was run against it.
The findings are listed in the table below. A report during a base walk, a
mode commit during a selection, a departure and a report in one cycle, an
event waiting while the base passes its packet, and reset showed no fault.

.. list-table:: Retransmit pipeline review
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 32
     - A report frees the record of a retransmission that still waits at its
       port, and the next check takes that record. The old departure then
       stamps it, and a later report re-arms the new packet before it has
       left.
     - Correctness
     - A port's check is marked not live when its record is freed, so its
       departure stamps nothing.
     - ``make model`` (``jsn_retx_pipe``; a copy with the first rule fails in
       662,216 states). ``make test-retx`` (``stampreuse``).
   * - 33
     - The event register reads the wait RAM in the cycle in which the
       left-ring answer writes it, and sends a stale sequence number.
     - Correctness
     - The wait flag is set with the wait RAM write.
     - ``make model`` (a copy with the late write fails in 81,061 states).
       ``make test-retx`` (``waitread``).
   * - 34
     - ``NEXT_SEQ`` is written while a packet waits for a full event queue.
       The stream stays blocked and the old packet's event is delivered
       after the write.
     - Correctness
     - ``NEXT_SEQ`` returns the waiting packet to idle and withdraws its
       event (interface section 8.3).
     - ``make test-retx`` (``seqwait``, ``seqwaitheld``).
   * - 35
     - Reports of two streams that alternate each pay the context load, 19
       cycles per report against one report every 16.
     - Target
     - The context of the next report's stream is read into a shadow
       register while the current operation runs.
     - ``make test-retx`` (``rate``, 14.6 cycles per report).
   * - 36
     - The section's choice order contradicted its order of a report and a
       check answer of one stream.
     - Documentation
     - The section states the order that the choice gives. No outcome
       differs.
     - None needed.

6 Review of the release blockers
================================

A code review of the landed design found the faults below. Each has a test
that fails on the design as it stood.

.. list-table:: Release-blocker review
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 37
     - Drops, unrecoverable events, early reclaims, protocol errors or rate
       decreases arrive faster than one in two cycles, and a source queue
       of the statistics unit overflows, so a count is lost.
     - Correctness
     - Counts are merged per stream and path into pending amounts ahead of
       the counter RAM, and a read adds the pending amount. No source waits.
     - ``stats_bursts``. ``make test-stats`` (``burst``, ``burst-small``).
       ``stats_bursts_64`` (``make test-stats-64``) is not yet run.
   * - 38
     - Retransmissions and probes were charged to their path at grant, so
       the path rule was not held at the egress with retransmissions on a
       path limited by its bucket.
     - Correctness
     - The retransmit budget is claimed at the check and held out of the
       path's tokens until the departure charges it.
     - ``path_bound_low_rate``. ``make test-pathrate`` (``charge``,
       ``charge_late``).
   * - 39
     - A stream with ``RATE`` 0 never sends the parity frames it owes, so
       its context stays bound.
     - Correctness
     - Owed parity frames leave at the pace of the path bucket.
     - ``parity_rate_zero``. ``make test-pacer`` (``zero_rate``).
   * - 40
     - The ingest port's ``tkeep`` reaches the staging RAM's bit mask
       through the beat checks, and the report, AXI R and B and APB inputs
       reach unit logic directly.
     - Timing
     - Every input but the egress ``tready`` is registered or passes a
       skid buffer (interface section 2.3). The read engine takes R beats
       straight from the port register, so the R path has no extra cycle.
     - ``retx_8k_read90`` passes. ``make synth-unit UNIT=jsn_ingest``
       (+2.04 ns after buffering). ``gap_free_90_reorder`` still shows gaps
       (known issues).
   * - 41
     - A drop event and an unrecoverable event meet with one event-queue
       entry free.
     - Correctness
     - None needed. The unrecoverable event takes the entry and the drop is
       lost and counted.
     - ``event_meet_drop``.
   * - 42
     - ``depart_reorder`` never saw reads return out of order, so it did not
       check what it names.
     - Test
     - The memory model adds latency per ID in that test, and the test
       checks that bursts returned out of order.
     - ``depart_reorder``.

7 Findings of this release's timing and target work
====================================================

The faults below were found while closing timing and the targets. Each has
the test or run that shows it.

.. list-table:: Timing and target findings
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 43
     - The read engine starts a data frame only when its whole payload is in
       the buffer, so back-to-back 8 KB frames start about 340 cycles apart,
       while the pacer's phase search spaced the 32 streams of a port one
       wire time (256 cycles) apart. Lateness piled up across each cluster
       (81 of 640 departures beyond 260 cycles at 64 streams).
     - Target (pacing)
     - The phase search adds 7 buckets to the frame time of a payload above
       half the data buffer (``jsn_pacer_sched``).
     - ``make measure-throughput-64`` with and without ``+PARITY``: 0 of
       640 beyond 260 cycles.
   * - 44
     - The retransmit scheduler chose a stream and addressed its context RAM
       in one cycle through 128-way selections (-38.2 ns before buffering at
       full size).
     - Timing
     - The RAMs are read one cycle after the choice from a registered
       stream, and the new stage's same-stream hazards are forwarded
       (``unit_retx.rst`` section 2.4). Reviewed by its designer only.
     - ``make test-retx`` (27 runs), ``make model`` (``jsn_retx_pipe``),
       ``make synth-unit UNIT=jsn_retx``. Still misses (known issues).
   * - 45
     - A register read of a statistics source's counter RAM in the cycle
       that the source counts would hold the count back or lose it.
     - Correctness
     - The count goes to a spill bank in the next cycle, and a counter reads
       as its RAM plus its spill-bank half. Reads are at least 3 cycles
       apart, so at most one count spills per cycle.
     - ``make test-stats`` (``burst-small`` fails with the spill path cut
       off on a copy of the RTL).
   * - 46
     - The read engine's ordering property counted a frame whose last beat
       falls in the request's cycle as still ahead, so it failed on a
       correct engine.
     - Test
     - The property counts that frame as gone.
     - ``make test-dram_rd`` seeds 1 to 3, ``make formal``
       (``dram_rd``).
   * - 47
     - A probe leaves ahead of a data frame of its stream granted before
       it, and a late report then re-arms a packet that the receiver has.
     - Correctness
     - A probe is checked only while no data frame of its stream is in
       flight, and a data grant clears a due probe. The buffer manager
       refuses a probe whose number is no longer the next one, and holds a
       data grant of the stream for the other port until the probe leaves.
       The framer sends a probe ahead of data of its own stream.
     - ``make test-retx`` (``probeorder``), ``probe_data_order``.
       ``write_error_bursts_64`` has not been run again.
   * - 48
     - The netlist started from unknown values must leave reset with every
       control output known.
     - Sign-off
     - None needed on the reduced netlist.
     - ``make gls-reset`` on the netlist of ``make synth-small``.

8 Findings of the release blockers
==================================

The faults below were found at the ports by top-level runs and by reading
the reset and sampling paths. Each row names the test that failed before
the fix.

.. list-table:: Release blocker findings
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 49
     - A port that runs late sends every fetched data frame ahead of a
       waiting probe, because a deadline already passed counted as urgent.
       The probe waited 16,000 cycles and left with a number already sent.
     - Correctness
     - A data frame is urgent only while its deadline is still ahead.
     - ``make test-framer`` (``order_late``), ``probe_wait_late_data``.
   * - 50
     - The frame after an aborted data frame starts while the reader still
       waits for the aborted frame's late bursts, and runs out of data.
     - Protocol (gap)
     - The reader passes an aborted frame at its terminator, gives back its
       unread space and clears its landed words.
     - ``make test-dram_rd`` (``abort_wire``), ``gap_after_abort_2``.
   * - 51
     - Both ports start an 8 KB retransmission and the memory returns the
       other port's bursts first. The started frame runs out of data.
     - Protocol (gap)
     - One retransmission at a time reads past its lead, over both ports,
       until its last burst has returned. While it is short of data, a burst
       of any other frame is loaded only if the beats outstanding for other
       frames stay 32 below its landed words, so no order of return can
       starve it.
     - ``gap_retx_both_*``, ``gap_adv_*``, ``make test-dram_rd``
       (``gap_free_90_reorder``, ``gap_free_90_newest``).
   * - 52
     - A retransmission whose payload is not covered by its first burst
       waits for two read latencies in series, up to 103 cycles from the
       report against 90.
     - Target (retransmit latency)
     - A retransmission reads its descriptor and one segment of payload at
       once, and the rest only for a payload longer than the segment.
     - ``retx_latency_stride17``, ``retx_latency_sizes``,
       ``dr_page_end_latency``, ``make measure-retx-latency``.
   * - 53
     - A ``SEGMENT`` or disabling ``CTRL`` write while beats wait in the
       ingest skid buffer applies to them, so a packet that began before
       the write is cut to the new size, or a transfer is discarded.
     - Correctness
     - The ingest buffer samples each beat's enable, stop and segment size
       from the ingest table in the cycle after its handshake at the port,
       which holds every write completed up to the handshake.
     - ``ingest_segment_skid``, ``ingest_enable_skid``,
       ``ingest_enable_boundary``, ``make test-ingest`` (``port``).
   * - 54
     - ``rst_n`` falls shortly before an edge, and the port guard's flops
       and the memory controller or MAC take different views of one AR, AW
       or ``tready`` handshake (stray read data, W beats paired with the
       wrong address, an engine held in reset until ``por_n``).
     - Correctness
     - ``rst_n`` is synchronized for both edges, and the engine reset and
       the guard's select come from flops at one ``clk`` edge. The select
       path is timed with no exception.
     - ``make test-port_guard`` (``reset_edge``, ``a_reset_at_edge``),
       ``make synth-unit UNIT=jsn_port_guard``.
   * - 55
     - An APB access during an engine reset, or one whose access phase is
       the first cycle after it, completes with OKAY and no effect.
     - Correctness
     - ``pready`` and ``pslverr`` are high while the engine is in reset, and
       the APB request registers are reset by ``por_n`` only.
     - ``apb_reset_refused``, ``apb_reset_exit_cycle``, ``make test-regs``
       (``access_in_reset``, ``first_cycle_access``).
   * - 56
     - The top-level tests started every flop and memory at zero.
     - Test
     - The top-level build and every run start from a random state with a
       seed of their own. Assertions are off for the first clock edge,
       where Verilator clears a flop whose reset net starts low.
     - ``make test`` (every top-level test).


9 Findings of the closing work
==============================

The faults below were found by adversarial top-level tests, by reruns of
the long tests, by reading the release path and by synthesis of units
alone. Each row names the test or run that failed before the fix.

.. list-table:: Closing findings
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 57
     - Two 8 KB retransmissions back to back on each port, reads returned in
       issue order 26 cycles after the AR request. Port 1's retransmission
       runs out of data after 154 beats.
     - Protocol (gap)
     - The lead rule of row 51.
     - ``gap_adv_back_to_back_both``.
   * - 58
     - Status reads and ``NEXT_SEQ`` writes of one stream, scan visits and
       closes take every cycle in which the stream is free, so its ACK point
       is never issued and acknowledged slots are reclaimed early.
     - Correctness
     - An ACK point is promoted after 15 cycles of waiting, holds register
       requests and the scan off its stream and stops closes while promoted.
       It is taken within 40 cycles.
     - ``make formal`` (``arb``, ``p_ack_wait``), ``a_ack_wait``, ``make
       test-bufmgr`` (``ack-commits``), the release check of every
       top-level test.
   * - 59
     - Data frames whose first burst is cut at a 1 KB page end wait for
       their descriptor and hold every frame behind them, so a port falls
       to one frame per read round trip and clean streams leave up to
       1,536 cycles late.
     - Target (pacing)
     - Open (known issues). Reading the rest of a segment under 16 beats in
       a second burst at once met the bound, but broke
       ``regs_reset_first_cycle`` and ``retx_latency_sizes`` in the merged
       design and was taken out.
     - ``make test-dram_rd`` (``split_fetch_ahead``),
       ``write_error_bursts_64``.
   * - 60
     - The pacer's ``retx_path_tokens_o`` is a chain of additions and
       compares from ``path_tokens_i`` and ``path_port_i`` (-4.3 ns alone).
     - Timing
     - The four remainders are formed in parallel from registers and the
       late bits only select one.
     - ``make synth-unit UNIT=jsn_pacer UNIT_SIZE=small``, ``make
       test-pacer``.
   * - 61
     - The path rate controller's claim and held-byte subtractions on
       ``path_tokens_o`` (-9.6 ns alone) and the law's hold-off subtraction
       in stage 1.
     - Timing
     - Narrower subtractions on the tokens and the hold-off subtraction in
       stage 2, with the latency unchanged.
     - ``make synth-unit UNIT=jsn_pathrate``, ``make test-pathrate``.
   * - 62
     - A frame whose last beat is taken in the cycles between the fall of
       ``rst_n`` and the engine reset is checked after the reset against
       the cleared model, and an ingest transfer offered before the engine
       reset holds the test's sender, which holds the reset, for good.
     - Test
     - ``counters_reset`` and ``depart_reset`` check such frames before the
       model is reset, and the reset tests start no transfer after
       ``rst_n`` falls.
     - ``counters_reset``, ``reset_mid_traffic`` from random start states.
   * - 63
     - A long retransmission waits for the other port's, up to 241 cycles
       with its port free and up to 7,651 cycles for the second of a pair
       with its port busy.
     - Target (retransmit latency)
     - Open (known issues).
     - ``gap_adv_idle_hold``, ``gap_adv_back_to_back_both`` (figures
       printed).

10 Findings of the path charge and latency review
=================================================

The faults below were found by a review of the path rule and of the
retransmit latency, and by tracing its cases. Each row names the test that
failed before the fix, or the test that shows the case still open.

.. list-table:: Path charge and latency findings
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 64
     - Parity frames shorter than their maximum are charged the maximum at
       departure, and the group's excess is credited after its last parity
       frame. The credit adds refill that a bucket charged the true lengths
       would have lost at its cap, so a path sends up to the credit beyond
       ``DEPTH`` + ``RATE`` x W.
     - Correctness
     - Every departure carries the frame length that its headers give, and
       a parity frame is charged that length. Nothing is credited back.
     - ``path_parity_short``, ``make test-path-parity-128``
       (``path_parity_short_128``), ``make test-pacer``
       (``parity_charge``).
   * - 65
     - The path tokens were cut at 16,383 bytes. With one 8 KB data frame
       picked and not departed, a path never showed the 8,266 bytes of a
       maximum frame to the retransmit check, whatever its ``DEPTH``, so a
       retransmission on a loaded path waited for the data frame's
       departure (up to 4,856 cycles over 12 rounds of two losses per port).
     - Target (retransmit latency)
     - The tokens are 17 bits, above the largest reservation plus a
       maximum frame.
     - ``retx_latency_both_loaded`` (worst 884 cycles, still above 547,
       known issues).
   * - 66
     - A retransmission of a stream with a large ``SEGMENT`` reads its
       descriptor and one segment before its length is known, and a short
       one was presented only when every burst had returned (up to 122
       cycles against 90).
     - Target (retransmit latency)
     - A retransmission of up to 2 KB starts once its descriptor and its
       payload words have landed. Beats beyond the payload are discarded,
       and an error on them after the descriptor aborts nothing.
     - ``retx_latency_short_packets`` (payloads up to 2 KB), ``make
       test-dram_rd`` (``short_retx_large_segment``).
   * - 67
     - Two 8 KB retransmissions whose reports end in the same cycle on the
       two ports. Their descriptors and first 2 KB need 66 beats of the one
       read channel, so with 26-cycle reads the second cannot start within
       90 cycles under the start rule of interface section 6.8.
     - Target (retransmit latency)
     - Open (known issues). The bound of section 7.7 and the start rule of
       section 6.8 cannot both hold for this case.
     - ``retx_latency_both_idle``.

11 Findings of the second latency review
========================================

The cases below were traced at the pins and inside the read engine with
26-cycle reads returned in order. Each row names the test that failed
before the fix, or the test that shows the case still open.

.. list-table:: Second latency review findings
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 68
     - A retransmission longer than 2 KB with the port free waited for its
       first 32 words even with nothing else outstanding. From the first
       AR that fixes 67 cycles, which left 23 for the report, the scheduler
       and the check, and payloads over 2 KB left 88 to 95 cycles after
       their report.
     - Target (retransmit latency)
     - The frame may start from 24 landed words while every beat that can
       come ahead of its run returns in time (``unit_dram_rd.rst`` section
       7.1). An empty report FIFO passes a report in its arrival cycle.
     - ``retx_latency_short_packets``, ``make test-dram_rd``
       (``early_start``, ``early_start_adversary``).
   * - 69
     - Two 8 KB retransmissions reported on the two ports at once. The
       second port read its 4 KB area while the first waited for its run,
       so the first started 141 to 157 cycles after its report.
     - Target (retransmit latency)
     - A retransmit area reads nothing while an older retransmission of the
       other port that may be longer than 2 KB waits to start. The first of
       the pair now starts after 89 to 97 cycles.
     - ``retx_latency_both_idle``, ``make test-dram_rd``
       (``both_ports_long``).
   * - 70
     - The beat reader of a buffer could pass an aborted frame that still
       held its entry, run through the other entries and reach it again,
       so a parity frame's beats went out with no frame expected.
     - Correctness
     - The beat reader stops at an entry it has passed.
     - ``make test-dram_rd`` (``parity_mixed``, seeds 4 and 5).
   * - 71
     - The second of two long retransmissions, on either port, starts only
       once the first one's last read has returned.
     - Target (retransmit latency)
     - Open (known issues, section 12). Two 8 KB frames that stream
       together need one word per cycle against 0.9 of the read channel at
       worst, so one of them must wait.
     - ``retx_latency_both_idle``, ``retx_latency_both_loaded``,
       ``gap_adv_skew60_plain``, ``gap_adv_chase_plain``.

12 Findings of the segment bound and both-port latency review
=============================================================

The cases below were run at the pins on both builds. The first two are
faults of packets committed before ``SEGMENT`` was lowered on a disabled
stream, which interface section 8.3 allows. The others are retransmit
latencies with 26-cycle reads returned in order, one beat per cycle.

.. list-table:: Segment bound and both-port latency findings
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 72
     - Eight 8 KB packets committed, ``SEGMENT`` lowered to 1 to 14 units.
       The read engine planned the first burst from the new ``SEGMENT``,
       took the longer descriptor length as bad and aborted every later
       data frame, counting it in ``READ_ERROR``.
     - Correctness
     - The buffer manager keeps a segment bound per stream, never below
       the segment of a packet still in the ring, and the read engine
       plans every frame from it (``unit_bufmgr.rst`` section 3.9).
     - ``segment_lowered_reads``, ``make test-segment-lowered-128``,
       ``make test-bufmgr`` (``segment-bound``).
   * - 73
     - The same with ``SEGMENT`` lowered to 16 to 64 units on a path of 1
       to 4 bytes per cycle. Data frames were picked and retransmissions
       checked and charged at the maximum frame of the new ``SEGMENT``
       while each sent 8,286 bytes, so the path exceeded
       ``DEPTH`` + ``RATE`` x W by 6,800 to 14,100 bytes.
     - Correctness (path rule)
     - The pacer and the retransmit scheduler size the maximum frame from
       the segment bound.
     - ``segment_lowered_path``, ``make test-segment-lowered-128``,
       ``make test-pacer`` (``segment_bound``), ``make test-retx``
       (``segmentbound``).
   * - 74
     - Two short retransmissions of streams with a segment over 2 KB,
       reported in the same cycle. The first read its descriptor and a
       whole segment before its length was known, and the other port's
       words came back behind those beats (second one 121 to 157 cycles).
     - Target (retransmit latency)
     - A retransmission's later read-ahead bursts before its descriptor
       returns are paced to the read channel, and retransmit bursts are
       served oldest request first. Still missed (104 to 135 cycles),
       because the other port's area waits for the first frame's
       descriptor and the report path leaves about 64 cycles for both
       frames' reads.
     - ``retx_latency_both_large_segment``, ``make test-dram_rd``
       (``short_retx_both_ports``).
   * - 75
     - The second of two 8 KB retransmissions reported at once, or up to
       124 cycles apart, on the two ports, and a retransmission whose port
       stays free while the other port streams 8 KB data and
       retransmissions.
     - Target (retransmit latency)
     - None yet. A second frame that reads past its first words while the
       first one streams has no gap bound under the read conditions of
       interface section 6.8 (``unit_dram_rd.rst`` section 7.1). Open in
       the known issues (292 to 305, 179 to 220 and up to 434 cycles).
     - ``retx_latency_both_idle``, ``retx_latency_both_skew``,
       ``retx_latency_both_loaded``, ``make test-dram_rd``
       (``long_retx_skew``).
