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
     - Message model of ``make model``. Top-level test open, because it
       needs the report parser and retransmit scheduler.
   * - 2
     - A two-path stream gets ACK 900 on path A, then a late report on path
       B with ACK 600. The base moves back and a delivered packet is reported
       unrecoverable.
     - Correctness
     - An ACK point is taken only if it is ahead of the current one and not
       beyond the next sequence number.
     - Message model of ``make model``. ``make test-bufmgr`` checks that an
       ACK point moving back or beyond the next sequence number is ignored.
       Top-level test with reports over two paths open.
   * - 3
     - A repeated loss bit re-arms a retransmission that has not yet left,
       and the packet is sent twice. A fast path's reports re-arm a
       retransmission in flight on a slow path.
     - Requirement
     - A per-stream count of retransmissions granted but not departed blocks
       re-arming. The round mark is set at departure. A two-path stream
       retransmits on its first path, and only that path's reports re-arm.
     - Message model of ``make model``. Top-level test open, because it
       needs the retransmit scheduler.
   * - 4
     - A group closed by timeout or at k while the stream's next frame is
       already granted and fetched. That frame opens the next group in the
       same context and overwrites the unread parity rows.
     - Correctness
     - Membership, index and close are decided at grant. Parity frames take
       the stream's next slots on the path. The next data grant of the path
       slot waits until the last parity row has been read.
     - Open (needs the parity encoder).
   * - 5
     - A DRAM read error aborts a first-departure frame after half its bursts
       entered the parity accumulator, and the group's parity decodes a
       wrong frame.
     - Correctness
     - An aborted first-departure frame poisons its group. No parity frames
       are sent and the context is freed.
     - Open (needs the parity encoder).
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
       The test against a receiver that is not reset is open, because it
       needs the report parser.
   * - 7
     - A new-data frame fetched just before a report ends makes the
       retransmission wait about 260 cycles against a target of about 90.
     - Target
     - The port chooses its next frame when a frame starts. Retransmissions
       land in their own cut-through area of the egress buffer.
     - ``make test-dram_rd`` checks that a retransmission overtakes a
       fetched-ahead data frame (32 cycles from request to first beat at
       26 cycles of read latency). Top-level latency test open.
   * - 8
     - The other port refills an empty 8 KB buffer with 128 beats of reads
       just before a retransmission read, which then waits 25.6 + 128
       cycles.
     - Target
     - Retransmit reads go first. New-data bursts are issued no faster than
       the read channel returns them.
     - ``make test-dram_rd`` measures the retransmit latency with the other
       port refilling (at most 46 cycles from request to first beat at 26
       cycles of read latency). Top-level latency test open.
   * - 9
     - A context of 32 KB cannot hold 4 rows of 16 + 8,192 bytes, and the
       last half-beat of each row spills into the next context.
     - Correctness
     - Metadata columns are kept in a separate store, so a context is exactly
       4 x 8,192 bytes.
     - Open (needs the parity encoder).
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
     - Open (needs the parity encoder).
   * - 12
     - A 10GBASE-R line carries less than 10 Gb/s of new data with headers,
       preamble and gaps.
     - Note
     - None in the design. The MAC sink models accept up to the port's
       16.4 Gb/s in the throughput test.
     - ``make measure-throughput``: the MAC sinks accept one beat per cycle,
       the port's 16.4 Gb/s.
