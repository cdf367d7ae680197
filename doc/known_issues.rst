==========================
Jacksnipe-CC known issues
==========================

1 Features not yet built
========================

The features in the table below are part of the requirements and are not in
this release.

=============================================== ===========================================
Feature                                         State
=============================================== ===========================================
Coverage holes                                  ``make coverage`` passes in CI at 99.6 % of
                                                lines and 98.4 % of branches, with all 29
                                                cover points hit (``verification.rst``
                                                section 7). No test reaches 3 lines and 14
                                                branches of the RTL, and none is shown
                                                unreachable (section 7.3).
``make pnr``                                    Only ``jsn_timebase``, ``jsn_count_merge``,
                                                ``jsn_port_guard`` and ``jsn_report_rx`` are
                                                routed, and all pass
                                                (``doc/layout.rst``). ``jsn_template_ram``
                                                is routed without violations on its macro
                                                grid but fails slow setup by 0.233 ns.
                                                ``jsn_report_fifo`` on its macro grid had
                                                18,118 detailed routing violations after
                                                iteration 0, mostly Metal2, and its route
                                                stage stopped when the disk filled.
                                                ``jsn_stats`` does not fit its floorplan.
                                                ``jsn_port_guard`` passes (slow setup 3.665
                                                ns, fast hold 0.191 ns). The other units are
                                                not laid out.
Gate-level simulation                           ``make gls-reset`` passes on the netlist of
                                                ``make synth-small`` (every control output
                                                known for 200 cycles after reset, ``ID``
                                                read). ``make gls-test`` (``depart_basic``
                                                on the netlist) has not finished a build: the
                                                Verilator build was stopped after 39 minutes
                                                at 6.6 GB before it wrote any C++.
Power                                           Idle and full-load power are not measured for
                                                any unit (``make power-trace`` and ``make
                                                power`` have not been run on a recorded
                                                trace).
=============================================== ===========================================

2 Failing tests
===============

Every test in the table below fails and stays in the suite. The file
``dv/tests/cases/known_failures.txt`` names them so they do not fail CI.

===================================== =============================================================
Test                                  Reason
===================================== =============================================================
``write_error_bursts_64``             Full size, 128 streams of 330-byte frames every 1,792 cycles,
                                      64 of them with five write errors each. The clean streams
                                      leave up to 1,024 cycles beyond the test's bound of commit,
                                      gap and 260 cycles (686 frames, ``make test-write-errors``),
                                      which misses the pacing bound of interface section 6.6. The
                                      rings' stride of five beats puts the descriptor of every
                                      third slot in the last beats of a 1 KB page, so the data
                                      buffer reads the descriptor alone, waits for it before the
                                      payload burst and holds the first burst of every frame
                                      behind it, and a port falls to one frame per read round
                                      trip. A mend that read the rest of the segment at once met
                                      the bound, but in the merged design it sent a frame that the
                                      model does not know in ``regs_reset_first_cycle`` and added
                                      2 cycles to the retransmit latency in ``retx_latency_sizes``,
                                      so it was taken out. With that mend the test went on to fail
                                      its drop-event check: 128 drop events were lost to the full
                                      event queue (``EVENTS_LOST`` 128, interface section 9.1),
                                      which the check does not allow.
``dram_rd_split_fetch_ahead``         Seven 256-byte data frames whose descriptors sit in the last
                                      beat of a 1 KB page take 373 cycles to read at a 40-cycle
                                      latency against a limit of 190 (``make test-dram_rd``), the
                                      unit form of the fault above.
``dram_rd_short_retx_both_ports``     Two retransmissions of 1 to 2,048 bytes of streams with
                                      ``SEGMENT`` 110 and 100, one per port, requested in
                                      consecutive cycles with 26-cycle reads in order: the later
                                      one takes its first payload beat up to 102 cycles after its
                                      request against 90 (``make test-dram_rd``). It reads nothing
                                      until the earlier one's descriptor shows it short, and its
                                      words return behind the earlier one's first two bursts.
``dram_rd_long_retx_skew``            Two 8 KB retransmissions on idle ports, the second requested
                                      74 to 124 cycles after the first, reads in order: the second
                                      takes its first payload beat up to 184 cycles after its
                                      request against 90 (``make test-dram_rd``), because it starts
                                      only once the first one's last read has returned.
``pacer_drift``                       At 90% load with mixed rates and frame sizes, 28 of 104,120
                                      departures start more than 260 cycles after their ideal slot
                                      (worst +304, ``make test-pacer``). ``make
                                      check-pacer-feasibility`` finds none of them in an interval
                                      whose frames need more port time than it has (the closest
                                      falls 94 cycles short), so the misses come from the pacer. In
                                      the misses examined, the longest frame of a cluster is the
                                      only one released when its port falls idle, and the shorter
                                      frames released after it wait (``unit_pacer.rst``, known
                                      issue 1).
``retx_latency_both_idle``            Two 8 KB retransmissions whose reports end in the same cycle
                                      on the two ports, both ports free, 26-cycle reads in order,
                                      20 rounds: the first of each pair leaves after 90 to 94
                                      cycles and the second after 292 to 305 (reduced build),
                                      against 90 of interface section 7.7. The second frame reads
                                      past its first words only once the first frame's last read
                                      has returned, as the start rule of section 6.8 has it,
                                      because two 8 KB frames that stream together can fall behind
                                      under the read conditions of that rule (read engine
                                      datasheet, section 7.1).
``retx_latency_both_skew``            As above with the second report, on a port drawn in each
                                      round, ending 74 to 124 cycles after the first: the earlier
                                      report's retransmission leaves after 81 to 87 cycles and
                                      the later one's after 179 to 220 (reduced build), against
                                      90. The later one reads past its first words once the
                                      earlier one's last read has returned.
``retx_latency_both_large_segment``   Streams of ``SEGMENT`` 116 and 93 with strides of
                                      ``SEGMENT`` + 1 to + 4 and payloads of 1 byte to 2 KB,
                                      reports in the same cycle, 20 rounds: the retransmission
                                      that leaves first takes 68 to 96 cycles and the second 104
                                      to 135 (reduced build), against 90. The second one's words
                                      return behind the first one's descriptor and the bursts it
                                      read before its length was known, and its area reads
                                      nothing until that descriptor has returned.
``retx_latency_both_loaded``          The same as ``retx_latency_both_idle`` with both ports
                                      sending 8 KB data frames at 19 bytes per cycle and two
                                      losses per port in each of 12 rounds. The retransmissions
                                      that found their port free from the report to their first
                                      beat left after up to 118 cycles (reduced build), against
                                      90, because the other port's retransmission, reported in
                                      the same cycle, has its first bursts on the read channel
                                      ahead of them. Those with their port busy are held to no
                                      bound (worst 758, median 503 cycles).
``gap_adv_skew60_plain``              Two 8 KB retransmissions on the two ports with both ports idle,
                                      reports 0 to 60 cycles apart in either order, 26-cycle reads
                                      in order: up to 278 cycles against 90 of section 7.7, with no
                                      gap. The later one starts after the other's last read has
                                      returned.
``gap_adv_chase_plain``               As above with the second report launched around the issue of
                                      the first retransmission's last reads: up to 166 cycles
                                      against 90, with no gap. The second one reads past its first
                                      words only once the first retransmission's reads are all
                                      back.
===================================== =============================================================

3 Missed or partly measured targets
===================================

The targets in the table below are not met, or are measured only in part.

================================= ===============================================================
Target                            State
================================= ===============================================================
Throughput 2 x 10 Gb/s of new     ``make measure-throughput-loss`` (64 streams, 8,192-byte
data plus 5% retransmission with  payloads, 26-cycle reads, 2% loss on both ports, 2,048 data
2% loss                           frames per port) ran once, on the RTL before the pacer's
                                  phase search of this release: 9.9986 and 9.9985 Gb/s of new
                                  data, retransmissions of 2.22% and 2.02% of new data within a
                                  5% share, every sequence number delivered exactly once. The
                                  run failed on its own replica of the retransmit share, which
                                  started empty where the block's starts full. The replica is
                                  fixed and the run was not repeated, so the drop, counter and
                                  content checks after it did not run. 864 of 4,096 data
                                  departures of that run were beyond 260 cycles (worst 702.8,
                                  growing with a stream's place on its port). Retransmit
                                  latency in that run: mean 557.9, worst 2,582 cycles.
Pacing within 260 cycles          Missed in ``pacer_drift`` (section 2) and in the loss run
                                  above. Every departure of ``make measure-throughput-64`` is
                                  within 25.3 cycles of its ideal time, with and without
                                  ``MEASURE64_ARGS=+PARITY`` (run on the pacer's changes
                                  before the last two commits, which move a pick by at most
                                  one cycle and do not change the frame time of 8 KB frames).
Idle power under 10% of full load Not measured (section 1). The idle state that the target rests
                                  on (every clock gate closed, no RAM enabled) is checked by
                                  ``idle_gates`` (``make test``).
Timing at 64 MHz                  Missed. ``make synth`` at full size on commit e4de154,
                                  before placement and buffering: 1,213,679 cells, 156,321
                                  flops, 365 macros, worst -68.6 ns (ingest segmenter, a net
                                  of high fanout into a RAM macro's bit mask), with the read
                                  engine (-10.2 ns, 148 levels from a retransmit area's issue
                                  pointer into the reservations), pacer (-8.3 ns), retransmit
                                  scheduler (-8.1 ns), path rate controller (-5.2 ns),
                                  statistics unit (-4.5 ns) and framers (-2.7 and -1.4 ns)
                                  failing. ``make synth`` at full size on commit e3702b7, the
                                  start of this release: 1,267,347 cells, 152,460 flops, 353
                                  macros, with the ingest segmenter (-73.8 ns), pacer (-27.5
                                  ns), path rate controller (-38.2 ns), retransmit scheduler
                                  (-31.6 ns), statistics unit (-92.1 ns) and one clock gate
                                  (-5.1 ns) failing before buffering (``synthesis.rst``
                                  section 3.1). Units alone (``make synth-unit``, section
                                  3.3), after buffering: ingest +2.04 ns, buffer manager +0.60
                                  ns, statistics unit +0.964 ns and register unit +6.007 ns
                                  meet timing. The retransmit scheduler misses after two
                                  attempts, best -1.6 ns from the window RAM through the
                                  pending search to the check's sequence number. At full
                                  size (``make synth-unit UNIT=jsn_retx``) it meets timing
                                  after buffering, +0.712 ns, since its unrecoverable events
                                  are picked through a one-hot pointer (-47.0 ns before, 173
                                  endpoints behind the pointer's net). The path
                                  rate controller misses after four attempts, best -2.144 ns
                                  on commit 873d343, from ``retx_claim_i`` through the claim
                                  subtraction to ``path_tokens_o`` (56 endpoints) and to the
                                  token register (103, -1.054 ns), and from the stage 2 depth
                                  select to ``ceiling_less`` (4, -0.683 ns). The reduced
                                  pacer misses after two further attempts by 0.953 ns on
                                  commit 30ea188, on the input-to-output path from
                                  ``path_tokens_i`` to ``retx_path_tokens_o`` (57
                                  endpoints), and by 0.507 ns from ``desc_i`` into the
                                  fetch reservations (4). The reduced framer misses by 31.1 ns on
                                  unbuffered nets of high fanout into a RAM that is a macro at
                                  full size. The full-size framer and pacer were not
                                  synthesized alone. ``make synth-small`` on commit 19e4599:
                                  647,177 cells, worst -73.4 ns in the ingest segmenter before
                                  the registered inputs.
Retransmit latency                Met with the port free and one long retransmission at a
                                  time: worst 64 cycles against 89.6 (``make
                                  measure-retx-latency``), 90 cycles over payloads of 64 bytes
                                  to 8 KB (``retx_latency_sizes``), 76 with 1 KB payloads
                                  across the 1 KB boundaries (``retx_latency_stride17``), 63
                                  while the other port refills (``dr_other_port_refill``), 88
                                  for payloads of 1 byte up to the segment of streams with
                                  ``SEGMENT`` 1, 45, 85 and 128 (``retx_latency_short_packets``),
                                  all on the reduced build. With data at 10 Gb/s on both
                                  ports: worst 75, mean 62.8 cycles over 18 256-byte
                                  retransmissions. Missed by two 8 KB retransmissions reported
                                  on both ports at once (the first 90 to 94 cycles, the second
                                  up to 305, ``retx_latency_both_idle``), by the second of two
                                  reported up to 124 cycles apart (220,
                                  ``retx_latency_both_skew``), by the second of two short
                                  retransmissions of streams with a segment over 2 KB (135,
                                  ``retx_latency_both_large_segment``), with 8 KB data on both
                                  ports (118 with the port free, ``retx_latency_both_loaded``),
                                  and whenever a long retransmission waits for the other
                                  port's (up to 278 cycles in ``gap_adv_skew60_plain``, 166 in
                                  ``gap_adv_chase_plain``). Section 2 gives the causes.
CI time of half an hour           Missed. One ``.ci/run`` from a clean clone on 8 cores took
                                  3,248 s (54.1 min) with coverage, beside a layout on 2
                                  cores (README). A machine with 2 cores has not been
                                  measured. The run's CPU time of 356 minutes, shared by two
                                  cores, gives about 178 minutes there, beyond the two-hour
                                  limit. The top-level test list (about 5,400 s of CPU on
                                  an earlier count) and its ``-O0`` build (2,660 s) are the
                                  largest parts (``doc/verification.rst`` section 7.4). At
                                  ``-O1`` the tests run about 8 times faster, but the build
                                  from an empty cache costs 9,309 s.
================================= ===============================================================

4 Weaknesses
============

The weaknesses below were found by tests, probes or reasoning and are not
fixed.

* A data grant of a two-path stream for the port other than that of its
  probe in flight answers ``GrantStale`` until the probe departs, and the
  pacer restarts the stream's schedule, possibly several times while the
  probe waits. No top-level test measures the effect on pacing.
* The framer sends a probe ahead of a data frame of its own stream because
  the probe's descriptor, which needs no read, reaches it before that of
  any data frame granted after it. No assertion checks this. The count of
  data frames in flight per stream adds 640 flops at full size and has not
  been synthesized.
* The reset-edge checks (``a_reset_at_edge``) sample at rising edges only,
  so a glitch of ``rst_n`` that reverts before the next edge is not seen in
  simulation. A pulse of ``rst_n`` shorter than two rising edges can be
  missed by the block, as interface section 2.2 states.
* The top-level runs turn every assertion off for the first clock edge,
  where Verilator clears a flop whose asynchronous reset net starts low
  from a random value only at that edge. A fault at that edge is not seen.
* A second retransmission longer than 2 KB starts, while the other port's
  lead frame is still being read, only once that frame has issued all its
  reads and few enough are outstanding (read engine datasheet section 7.1).
  With reads answered in order this never happens before the lead frame's
  last read has returned, so the later of two long retransmissions on the two
  ports still waits for the earlier one's last read. A retransmission whose
  port is free is served ahead of one whose port is sending a frame, so the
  busy port's retransmission leaves up to 127 cycles after its port's frame
  ends (read engine unit case ``busy_port_order``), and in
  ``gap_adv_back_to_back_both`` a long retransmission waited up to 787 cycles
  from its report with its port busy. Probes and parity frames count as a
  free port, and a data frame that the framer takes next is not counted. The
  no-gap argument of the second lead has a margin of about 3 beats and is not
  proved formally. A short retransmission of a stream whose ``SEGMENT``
  exceeds 32 units still holds the other port's later retransmissions until
  its descriptor has returned (about 28 cycles). A retransmission whose payload is longer
  than its stream's current segment is not tested at the top level, and the
  read engine's start and claim logic has not been timed.
* The no-gap rule of a long retransmission rests on the arithmetic of
  ``unit_dram_rd.rst`` section 7.1, whose margins are a few beats, and on
  simulation with read orders that return the newest burst first or hold
  the oldest back. It is not proved.
* A ``RING_*`` write after a disabling ``CTRL`` write, while a transfer that
  began before it still arrives, places that transfer's later packets in the
  new ring, because ring settings are read at slot allocation. No test makes
  this case.
* No hard bound is given from a report to the release of the slots that its
  ACK point passes (interface section 5.2). The figure of 8 to 18 cycles is
  from two top-level tests with no other report waiting.
* The event counters of ``jsn_stats`` are one RAM per source plus a spill
  bank of 34,816 bits (8 more macros) for counts that meet a register read,
  which is about as large as the flops and multiplexers it replaces. The unit
  has not been synthesized since.
* The ``N`` and wait arrays of ``jsn_retx`` (4,096 bits each, at the RAM
  wrapper's macro threshold) are flops with 128-way read selects. Their
  select nets reach 1,096 loads, and macros would take about half their
  area. Whether the window map write, from the window RAM's output through
  the code update to its input, is on a failing path has not been checked.
* The retransmit scheduler's load stage (``unit_retx.rst`` section 2.4) was
  reviewed by its designer only. The top-level cases ran on it in one
  ``.ci/run``, and ``make measure-retx-latency`` has not been run on it.
* The path register copy of ``jsn_regs`` (7,456 bits with the other path
  registers) stays in flops. A version with a single-port macro read the
  register in the APB setup phase, which the registered APB inputs no longer
  allow, and was not merged.
* ``make synth-unit`` buffers an unplaced netlist, so ``repair_design``
  builds buffer chains and can leave nets of high fanout alone. Its buffered
  slack is a rough guide only.
* ``jsn_pacer`` (1,043 lines), ``jsn_bufmgr`` (874), ``jsn_regs`` (985),
  ``jsn_ingest`` (707) and ``jsn_stats`` (695) are past the split limit of
  about 600 lines of logic. ``jsn_bufmgr_group`` and ``jsn_dram_rd_buffer``
  were split.
* In the pacer, ``retx_path_tokens_o`` is combinational from
  ``path_tokens_i``. The phase search adds 7 buckets to the frame time of a
  payload above half the data buffer, which copies the read engine's
  whole-payload start rule and must follow it if that rule changes. The
  192-cycle limit on a port's next pick is checked at the top level only
  with 8 KB frames, and a push in front of a path's head costs the port its
  turn.
* The top-level testbench builds the RTL with ``JSN_TB_TIME_HOOK``, which
  adds preset offsets after the cycle counters of ``jsn_timebase`` and
  ``jsn_pacer``. Lint, elaboration, synthesis and the full-size testbench
  build without it.
* Mutant rows M17 and M33 are on lines of the path rate controller that
  moved in this release, and their equivalence proofs were not run again.
  Mutant row M38 is proved equivalent on the RTL with the per-source counter
  RAMs. The mutant runner times the build (3,600 s) apart from the run
  (900 s), and the rows on files that changed were picked again on the RTL
  before this release's other changes were merged (``doc/mutants.rst``
  section 3).
* One event per closed packet, and the buffer manager's answers five cycles
  after the handshake, are checked in simulation only
  (``verification.rst`` section 8.4).
* ``make gls-reset`` checks control outputs at the pins only. The SRAM
  models return old data when one word is read and written in the same
  cycle, which the macro leaves undefined, and only ``jsn_ram_1r1w``'s
  assertion guards it. The power replay samples a unit on its own clock,
  and units behind a clock gate need the gate's edges recorded, which is
  not written.
* The design is far above 40,000 cells at full size, so ``make pnr`` goes
  unit by unit. The macro power grid (``syn/pdn.tcl``) was checked to join
  the supply pins of the template RAM's macros after the grid step, and no
  unit with macros has been routed.
* Unit floorplans other than those of ``jsn_template_ram`` and
  ``jsn_timebase`` are untried estimates, and the reduced-size path of
  ``make pnr`` (``VERILOG_TOP_PARAMS``) has not been run through the flow.
* A drop-oldest event carries the dropped packet's slot number (interface
  section 9.1). Software maps it to a packet number with the stream's
  write-error events, so a lost write-error event makes later numbers of the
  stream ambiguous.
* A packet accepted before its stream stops is still written into the failed
  slot, and its failure sends another kind 4 event (up to 16).
* The watch on a failed slot outlives a stop and a new ``RING_BASE``, so one
  failure at the watched slot number stops the stream again.
* The top-level model places a packet after a write error by where its
  first write goes, so it does not check how soon the block sets the head
  back.
* Of ``make test-write-errors``, ``write_error_random`` and
  ``write_error_bursts_8`` pass and ``write_error_bursts_64`` fails
  (section 2). They ran on the RTL before the read engine's lead rule and
  the pacer and path rate timing changes.
* The pacer's phase search places each restarting stream at the first free
  bucket, so 64 streams of one rate clump into about 1,000 of their 1,792
  cycles in ``write_error_bursts_64``, which leaves little margin.
* Retransmissions are charged their maximum frame to the path at departure,
  so a path with many short retransmissions runs below its rate. The path
  holds assume one retransmission or probe per port from check to departure
  (``a_hold_single``, ``a_hold_departure``).
* After a lowered ``SEGMENT``, the segment bound stays at the larger size
  while a parity group of the stream is open or owes parity frames, also
  when the larger packets have left the ring. A group that never closes (a
  ``GROUP_TIMEOUT`` of 0 and a stream that stops sending with a group open)
  holds the bound, and so the stream's maximum frame, at the larger size for
  good. After several ``SEGMENT`` changes with packets of each size in the
  ring, the bound stays at the largest earlier size until the tail reaches
  the first packet of the latest size (``unit_bufmgr.rst`` section 3.9).
* The parity group hold of the segment bound is exercised only by the
  ``parity-*`` runs of ``make test-bufmgr`` with random ``SEGMENT`` writes,
  whose check covers packets in the ring and not the length of parity
  frames. No unit or top-level test sends a parity frame whose members were
  released before it.
* The segment bound state of ``jsn_bufmgr_bound`` (6,656 flops at full size)
  and the 1,024-bit bound bus from the buffer manager to the read engine,
  the pacer and the retransmit scheduler have not been synthesized or timed.
* ``stats_bursts_64`` (``make test-stats-64``, 64 streams dropping at once
  on the full-size build) passes with its pcap check on the statistics
  counter RAMs (36 s), on the RTL before the read engine's lead rule.
* The path monitor learns a change of ``RATE_NOW`` by the rate law only from
  the model's predictions that a test passes to it (the rate tests and
  ``stats_bursts``). A test that turns the rate law on without them is
  checked against the last ``RATE`` written.
* Parity frames sent at ``RATE`` 0 are not checked against an ideal time
  (``make test-pacer``, ``zero_rate``).
* The retransmit pipeline model (``make model``, ``jsn_retx_pipe``) leaves out
  the read-ahead into the shadow register, ``NEXT_SEQ``, probes and the ACK
  output, and uses one record and two sequence numbers
  (``protocol_model.rst`` section 9).
* The Rumur pipeline model of the buffer manager allows one optional request
  at a time, so a retransmit check meeting a reclaim of its slot is not
  covered. It takes 239 s of its 300 s limit on a loaded machine.
* The message model reaches the rule that ignores loss bits at or beyond
  B + 1,024 but does not show it needed. It needs a directed test with a map
  based above the ACK point.
* The retransmit scheduler offers an unrecoverable event only in cycles in
  which the event queue has room and no report of its stream is at its input
  or running, so ``unrec_valid`` depends combinationally on ``unrec_ready``.
  While the event is held back, a drop event can take the last free queue
  entry. The unrecoverable event waits and is not lost.
* A stream with a packet waiting for the event queue is passed over as a
  whole, so its other pending packets wait too.
* The report-to-check latency of the retransmit scheduler exceeds 16 cycles
  while other reports occupy it, or when the base walks over closed packets.
* After a commit moves a parity context from one path slot of a stream to
  the other, a data grant on the new slot answers ``GrantWait`` until the
  other slot's parity frames have left. The pacer puts the frame back on the
  wheel at its unchanged ideal time, so it asks again and again until then
  and takes grant cycles from other streams. Only random unit traffic
  reaches this case (``make test-bufmgr``, ``parity-4``).
* A parity frame is paced as the stream's maximum frame plus 16 bytes, and
  the difference to its true length is taken back from the stream's later
  frames at most 64 bytes short of their length each. A ``RATE`` write
  before the difference is used up applies the new rate to it, and a parity
  frame longer than that estimate is not corrected. None of these cases is
  tested.
* The two-path accumulator's saturation at 2^47 is covered only by an
  assertion. With several frames of a two-path stream granted before their
  lengths reach the accumulator, the split can stray beyond one maximum
  frame per path. It held in every run (``twopath_split``).
* The framer's four-entry parity feed FIFO never held more than one entry
  in the unit tests, so its full case is covered only by its assertion. The
  idle cycles before a parity frame (the row readout is prepared after the
  previous member has passed the encoder) are not measured.
* The header of an aborted parity frame of a poisoned group gives a payload
  length of 16, because no row is read.
* The rate law's ``SRTT`` readback at the top level is matched to the report
  take time within a few nanoseconds. The exact arithmetic is checked by the
  rate-law unit testbench (``make test-pathrate``) and the model's own
  self-test.
* The software receive queue counts space in 32-byte units and holds at most
  128 frames.
* The port guard's copies of a pending W or egress beat load in the first
  waiting cycle, so ``m_axi_wready`` and each egress ``tready`` drive the
  load enables of 577 or 290 flops. No timing analysis has been run on the
  guard.
* The guard shows a held beat correctly only if the engine kept the beat
  stable while it waited. ``a_engine_w_stable`` and
  ``a_engine_egress_stable`` check this in simulation.
* The ``GUARD_COUNT`` wrap at 2^32 is not simulated. Four port guard
  mutants (``no_commit_bypass``, ``strobes_kept``, ``ingress_leak``,
  ``commit_on_take``) were not rerun on the guard with held beats.
* The model counts the abort beat sent first after every engine reset
  outside ``GUARD_ABORT_n``, and a reset abort beat still waiting at the
  next engine reset in ``GUARD_EGRESS_HELD_n``. The specification does not
  state either case.
* Exclusive ownership of ring slots is proved on the buffer manager's read
  table only (``make formal``, ``inflight``). The ingest write path and the
  whole buffer manager are in no proof. The port check (no allocation of an
  address with a read in flight) and the five-cycle responses run in
  simulation only (``make test-bufmgr``).
* One event per closed packet is proved at the event queue only
  (``events``). That the retransmit scheduler closes a packet exactly on
  that handshake is not proved.
* The APB wait-state bound is proved to a depth of 60 cycles from reset
  only (``regs``, abc bmc3).
* The register datasheet (section 3.2) and ``StatusDelayMax`` give 4 cycles
  from a status handshake to its answer. The buffer manager answers in 5
  (``make test-bufmgr``), so a status read takes 39 cycles, not 38. The
  52-cycle bound holds.
* Toggle coverage is not collected. Bodies of functions that are evaluated
  only at elaboration (``stream_field_mask`` in ``jsn_regs.sv``,
  ``level_count`` in ``jsn_csum_tree.sv``, ``slot_byte`` in
  ``jsn_report_rx.sv``) are counted as lines and never hit. They are not
  excluded. The path rate unit test does not reach the charge selection of
  ``jsn_pathrate.sv``.
* The retransmit area has its own 16 macros per port instead of sharing the
  data buffer's.
* A retransmission longer than 2 KB starts early, from 24 landed words,
  only while the beats that can come ahead of its run are few
  (``unit_dram_rd.rst`` section 7.1). The rule counts every outstanding
  beat, also beats beyond the payload in the missing word's own burst that
  cannot come ahead of it, so it starts later than it could. Its argument
  is written, not proved formally.
* From the first AR to the first beat a retransmission longer than 2 KB
  that starts on its first 2 KB takes 67 cycles, of which 6 are the
  framer's from the descriptor offer to its first beat. The framer does
  not fetch the template when the descriptor returns, which could save up
  to 5 cycles. An age scan of the same stream in the buffer manager delays
  a check by up to 4 cycles.
* An empty report FIFO passes a report to the retransmit scheduler in its
  arrival cycle, so the scheduler's input paths start at the report
  receivers' registers. This path has not been timed in a synthesis of
  the whole block.
* Before its length is known a retransmission reads its first burst and
  the later bursts that return before its descriptor on a channel that
  answers in order, about 32 beats with 26-cycle reads. For a short packet
  of a stream with a large ``SEGMENT`` the beats beyond the payload are
  discarded, but they still occupy the read channel, so the next
  retransmission gets its data only behind them. In ``make test-dram_rd``
  (``short_retx_large_segment``) the second of two short retransmissions
  requested together sent its first beat 61 cycles after its request.
* The lead rule's window of ``jsn_dram_rd_buffer`` checks the landed bits
  of words 0 to 31 from the frame's base even while fewer than 32 words are
  reserved for the frame. With the retransmit area full, the words past its
  reservation are the first words of the frame ahead of it, and landed,
  unread words there would count for the waiting frame. This was found by
  reasoning and has not been reproduced. The start of short
  retransmissions checks only words inside the frame's reservation.
* With reads returned newest first or in a random order and ``rvalid`` on
  90% of the cycles, the retransmissions of the ``_read90`` latency tests
  left without a gap on the full-size build, after up to 127 cycles (short
  packets, port free), 374 (8 KB on both ports, ports free) and 945 (8 KB
  on both ports with data). The bound of interface section 7.7 is not
  applied there, because a burst also waits behind other bursts and for
  missing valid cycles.
* ``retx_commit_each_cycle`` reaches commit distances 0 to 8 from a report
  but not 9, because the buffer manager takes one operation of a stream
  every four cycles, so the cycle after the check or after an ACK update
  cannot hold a commit.
* ``regs_reset_first_cycle`` and ``retx_reset_mid_retx`` check frames up to
  the fall of ``rst_n`` and reset the model when the reset ends, so a frame
  that ends in the two cycles before the engine reset would be checked
  against the cleared model. Neither reached it in 12 runs.
  ``counters_reset`` and ``depart_reset`` check such a frame before the
  model is reset.
* The retransmit scheduler's claim register, the path rate controller's
  claim subtraction, the pacer's eligible compare and remainders and the
  retransmit scheduler's budget compare form one combinational path across
  three units with no register in ``jsn_top``, and no run times it whole.
  The bucket levels and holds reach ``path_tokens_o`` through the token
  register.
* ``make test-pathrate`` and the pacer cases ``one_stream``,
  ``rate_change``, ``bucket``, ``retx_departure``, ``two_path`` and
  ``zero_rate`` ran on the path rate RTL with the token register.
  ``depart_basic`` and ``path_bound_low_rate`` ran on the same RTL with the
  claim subtractions in blocks (f30e390), which was reverted for timing and
  gives the same tokens. The other top-level tests and ``make test-retx``
  were not run on it.
* Verilator 5.052 never counts an arm of a function that ends in
  ``return``, so 22 lines and 30 branches read as unhit although their
  counts around them show them taken. They are not excluded.
* The buffer manager's ``ack-commits`` run passes also without the ACK
  point's starvation guard, because the commit holding register leaves the
  stream free between commits. The unbounded wait before the guard is shown
  only by the ``arb`` proof (``p_ack_wait`` fails at step 41 on the old
  arbiter).
* The ``arb`` proof of the register wait (32 cycles) and the ACK point wait
  (40 cycles) assumes that mode commits and status reads come 5 or more
  cycles after the issue of the one before, which the register unit gives.
  A promoted ACK point can delay its stream's age scan visit by up to 42
  cycles once per 16 cycles, which the scan bound of interface section 5.2
  leaves out.
* ``formal_dram_rd_bmc`` ran past 900 s in ``make formal`` at a load
  average near 20 and passed in 245 s near 5. Each task now has 1,800 s.
* ``make test-outage`` (``release_point_outage``, an outage of more than
  65,536 packets) needs about three hours in the unoptimized simulation and
  has not finished a run. It had sent 17,963 of the 66,100 frames it needs
  after 38 minutes.
* ``make measure-throughput`` fits one line through all of a port's frames,
  which reads high when the streams of a port depart together.
* The top-level tests use one seed each, and the full-size configuration
  runs only the 64-stream measurement.
* A restarted schedule may start anywhere from the commit to one gap later,
  and the testbench accepts any such start.
* The buffer manager handles one operation of a stream every four cycles. The
  ingest rate limit for segments under 512 bytes follows from it.
* Age release meets the 1.25 R bound only when the scan reaches every stream
  within ``floor(R/64) + 1`` ticks. At full size under a full pipeline with
  ``TICK_DIV`` 64 that needs R of 896 ticks or more.
* The PREADY bound of 52 cycles holds only while the buffer manager meets its
  own bound. There is no hard time-out.
* ``jsn_fifo`` refuses a push when full even if popped in the same cycle.
* The parity accumulator gives readout no RAM cycles while another context
  of the same port accumulates at one beat per cycle.

* The clock gates' activity assertions inside each unit (``a_active_inputs``
  and the RAM enable checks) are clocked by the unit's own gated clock, so
  they see only cycles in which the gate is open. The unit testbenches check
  the same rules on the free-running clock, and the top-level idle test checks
  that no gate opens and no RAM is enabled when the block is idle.
* Each unit testbench holds its clock gate open while ``rst_n`` is low,
  because Verilator 5.052 does not abort an assertion attempt whose
  ``disable iff`` condition rises and falls between two edges of a gated
  clock. The top level keeps every gate open in reset for the same reason and
  because a reset that is low from power-up has no falling edge in
  simulation. A unit clocked only by its own activity through a reset is
  therefore not simulated.
* Some activity terms are not needed by any test. Removing the staging
  buffer's or the checksum tags' term from the ingest segmenter's activity, a
  binding that is ending from the buffer manager's, or the probe-timer
  condition from the retransmit scheduler's (its idle check turns probes off)
  went undetected in copies of the RTL.
* Several units keep their gate open while no state changes: a path bucket
  below its depth (up to ``DEPTH / RATE`` cycles after a charge), the read
  engine's request backlog as it decays (up to about 455 cycles after
  traffic), a retransmission that waits for budget, an unrecoverable event
  that waits for the event queue, a grant that waits for a read entry, and
  the report FIFO while it holds a report. A timing wheel that holds a slow
  stream is clocked once per 16-cycle bucket.
* The pacer's late check, wheel due compare and insert check, and the
  framer's deadline compare while both frames are presented, take
  ``time_i.cycle`` directly and switch every cycle whatever the gate.
* The pacer's 40-bit time reads one turn of the cycle counter early in the
  cycle at counter 0, because its wrap count follows one cycle late. An
  insert into an empty timing wheel in that cycle leaves the wheel about
  2^28 cycles behind (``unit_pacer.rst`` known issue 21). Found by reading
  the RTL, not tested.
* A path bucket at rate 0 stops holding the gate after one refresh. Its first
  operation at a new rate counts at most 2 x paths cycles of elapsed time.
* The statistics counter RAM takes 12 macros (about 1.37 mm^2 by the RAM
  wrapper's area table) and has not been synthesized.
* A statistics read, like a status read and a mode commit, has no time-out.
* ``REPORTS_REJECTED_n`` does not follow IPv6 extension headers, so such a
  frame to ``REPORT_PORT`` is not counted.
* The mode tests change one field at a time, except that the IP version and
  802.1Q tests also change the template index, because a template holds the
  headers of one layout. Only one or two frames were fetched ahead at each
  commit, so a switch far from the ``NEXT_SEQ`` read was never seen. The
  model does not predict a change of the overflow policy or of the parity
  context alone, and those tests check them through bounds and the group
  binding. Each mode test runs one seed.
* The statistics high words are checked only at zero, because no count
  reaches 2^32 in simulation, so the low-word latch is never seen holding
  another counter's nonzero word.
* The model counts an aborted frame whose application header cannot be read
  as a first departure on path A. An aborted parity frame of a poisoned group
  would be counted wrongly by the model, and no counter test makes one.
* A drop event and an unrecoverable event meeting with one queue entry free
  is not made by any test. The order and exactly-once checks cover its
  outcome.
* The register tests write their expected values from the specification,
  because the model does not predict registers, ``EARLY_RECLAIM`` or
  ``DROP_OLDEST`` in the event tests.
* Load enables on wide registers were not audited unit by unit. The idle
  test checks only that every gate is closed and no RAM is enabled, and the
  framer's deadline compare was the one wide input found switching on an idle
  port and fixed.
