==========================
Jacksnipe-CC known issues
==========================

1 Features not yet built
========================

The features in the table below are part of the requirements and are not in
this release. The top level ties off their inputs.

=============================================== ===========================================
Feature                                         State
=============================================== ===========================================
Report parser (``jsn_report_rx``)               Not built. Report ingress frames are accepted and discarded.
Retransmit scheduler (``jsn_retx``)             Not built. The buffer manager's retransmit check and ACK inputs are idle.
Parity encoder (``jsn_parity``, ``jsn_gf_mul``) Not built. Group fields of data frames are zero.
Path rate law and two-path streams              Not built. Path rates are the programmed ``RATE``.
Statistics counter RAM, per-stream counters     Not built. Only the global counters exist.
Clock gates per unit and ``CLOCK_ENABLE``       Not built. The register is stored only.
Receiver model, reedsolo and galois checks      Not built.
Coverage, formal and the remaining mutants      Not run.
``make pnr`` and gate-level simulation          Not run.
=============================================== ===========================================

2 Failing tests
===============

Every test in the table below fails and stays in the suite. The file
``dv/tests/cases/known_failures.txt`` names them so they do not fail CI.

=========================== =============================================================
Test                        Reason
=========================== =============================================================
``pacer_drift``             At 90% load with mixed rates and frame sizes, 175 of 104,119
                            departures start more than 260 cycles after their ideal slot
                            (worst +349, ``make test-pacer``). Streams drift into clusters
                            of three or four large frames that no order can serve in time,
                            because a frame cannot be interrupted and the next frame is
                            chosen when the current one starts.
=========================== =============================================================

3 Missed or partly measured targets
===================================

The targets in the table below are not met, or are measured only in part.

================================= ===============================================================
Target                            State
================================= ===============================================================
Throughput 2 x 10 Gb/s of new     New data only, because retransmission and loss need the report
data plus 5% retransmission with  path. With 64 streams (``make measure-throughput-64``) port 0
2% loss                           measured 9.9998 Gb/s and port 1 10.0008 Gb/s with 10.0000 Gb/s
                                  offered, over 8 frames per stream after warm-up. The test
                                  passes a port within a margin computed from the departure
                                  offsets, so port 0 is below 10 Gb/s by less than the window's
                                  error. The offered load has no headroom above 10 Gb/s.
Pacing within 260 cycles          Missed in ``pacer_drift`` (section 2). With read data on only
                                  90% of cycles, 52 departures of the 64-stream run missed by up
                                  to 372 cycles. With reads of 26 to 52 cycles the worst offset
                                  was 255 cycles.
Retransmit latency                Not measured at the top level (no report path).
Idle power under 10% of full load Not measured (no layout, no gate-level activity).
Timing at 64 MHz                  Met before placement only (``make synth``). The buffer
                                  manager's worst path has 0.029 ns of slack, with an unbuffered
                                  fanout of 28 into 22 SRAM macros. Reset, hold, the fast corner
                                  and wire delay are not timed.
CI time of ten minutes            ``make ci`` runs the mutants, the unit tests and the top-level
                                  tests, and takes longer than ten minutes on this machine.
================================= ===============================================================

4 Weaknesses
============

The weaknesses below were found by tests, probes or reasoning and are not
fixed.

* The design has 364,836 cells at full size and 222,457 in the reduced
  configuration, so ``make pnr`` must go unit by unit. No macro power grid is
  written yet.
* Nine write errors on streams that are never granted and whose rings never
  fill hold the commit of every stream (the eighth fills the buffer manager's
  table of dropped slots).
* A dropped slot at ``send`` with nothing committed after it stays in the
  buffer manager's table until its stream's next commit.
* Passing a slot dropped by a write error releases the retained packets below
  it early, even those the ACK point or age would have kept.
* The Rumur pipeline model follows the buffer manager's first plan (two
  stages, read done in the pipeline, one dropped slot per stream), not the
  four-stage RTL with its shared table of dropped slots. It leaves out mode
  commits, the age checkpoint queue and fairness.
* The message model found that a stream that stops sending can leave a lost
  packet neither delivered nor reported, because release points and
  departure times travel only in data frames. The adopted fix, a probe frame
  on the retransmit path, is not yet in the specification or the RTL.
* The message model does not reach the rule that ignores loss bits at or
  beyond base + 1,024, so that rule needs a directed test.
* The message model retains one packet and has one frame in flight per
  path. Its run times leave about twice their length below the five-minute
  limit on a loaded machine.
* ``make measure-throughput`` fits one line through all of a port's frames,
  which reads high when the streams of a port depart together. The sum of its
  per-stream rates is about 9.999 Gb/s per port against the 10.003 Gb/s it
  prints.
* The top-level tests use one seed each, and the full-size configuration
  runs only the 64-stream measurement.
* A restarted schedule may start anywhere from the commit to one gap later,
  and the testbench accepts any such start.
* The checksum adder tree of the ingest segmenter and the beat checks on the
  ingest port are combinational from the port, so the port's input delay
  counts against that path.
* The ingest staging buffer (32 x 576 bits) maps to 18 two-port macros with
  most words unused.
* The buffer manager handles one operation of a stream every four cycles. The
  ingest rate limit for segments under 512 bytes follows from it.
* Age release meets the 1.25 R bound only when the scan reaches every stream
  within ``floor(R/64) + 1`` ticks. At full size under a full pipeline with
  ``TICK_DIV`` 64 that needs R of 896 ticks or more.
* A write response from before a reset that arrives after a new burst has been
  issued is taken as the new burst's response. Read data from before a reset
  that arrives after its ID was reused is taken as the new burst's data. With
  one write ID and reused read IDs these cannot be told apart.
* A retransmission that arrives in the last seven beats of a frame, after the
  next data descriptor has been taken, waits one frame.
* Frames shorter than 8 beats (9 with IPv6 and 802.1Q) leave idle cycles
  between them, and frames under about 1.5 KB cannot fill a port, because the
  next frame is fetched only when the current one starts.
* A mode commit between a port's pick and its grant can charge the old path's
  bucket.
* The APB access that commits a mode or reads stream status has no time-out.
* ``jsn_fifo`` refuses a push when full even if popped in the same cycle.
* The same-address read and write of ``jsn_ram_1r1w`` returns old data in the
  model and is undefined in the two-port macros. No caller is known to depend
  on it, but this is not checked.
