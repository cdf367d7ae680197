// ==========================================================================
// latency_common.svh : read memory, hand reports and latency figures
// ==========================================================================

bit latency_plain;

// Reads answer 26 cycles after their AR handshake. +GAP_ORDER picks the
// order among due bursts (oldest, the default, newest or random) and
// +GAP_RVALID the read channel (full, the default, fixed for one low
// cycle in ten at a fixed phase, random for 90% drawn in each cycle).
// Only the default memory has one read latency, so latency_plain marks
// the runs that the bound of interface section 7.7 applies to.
task automatic latency_memory();
  string order;
  string pattern;

  if (!$value$plusargs("GAP_ORDER=%s", order)) order = "oldest";
  if (!$value$plusargs("GAP_RVALID=%s", pattern)) pattern = "full";
  u_mem.read_latency     = 26;
  u_mem.read_latency_max = 0;
  u_mem.reorder          = 1'b0;

  case (order)
    "oldest": ;
    "newest": u_mem.read_order = ReadNewest;
    "random": u_mem.reorder = 1'b1;
    default:  tb_fail($sformatf("+GAP_ORDER=%s", order));
  endcase

  case (pattern)
    "full": ;
    "fixed": begin
      u_mem.r_gap_period = 10;
      u_mem.r_gap_phase  = $urandom % 10;
    end
    "random": u_mem.r_valid_percent = 90;
    default:  tb_fail($sformatf("+GAP_RVALID=%s", pattern));
  endcase

  latency_plain = order == "oldest" && pattern == "full";
  $display("NOTE %s: reads 26 cycles after AR, %s first among due bursts, RVALID %s",
           current_test, order, pattern == "full" ? "on every cycle" :
           pattern == "fixed" ? $sformatf("low at phase %0d of 10", u_mem.r_gap_phase) :
           "drawn at 90%");
endtask

// ==========================================================================
// Hand reports
// ==========================================================================

// Departure time of the newest frame of a path on the wire, lost or not
function automatic int unsigned newest_departure(input int port, input int path);
  egress_frame frames[$];
  app_header_t header;
  int          app;
  frames = port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
  for (int f = frames.size() - 1; f >= 0; f--) begin
    if (frames[f].aborted || frames[f].reset_abort) continue;
    app = app_offset(frames[f].bytes);
    if (app < 0 || frames[f].bytes.size() < app + AppHeaderBytes) continue;
    header = parse_app_header(frames[f].bytes, app);
    if (int'(header.path) == path) return 32'(header.departure_time);
  end
  return 0;
endfunction

// Report with ACK point and base at seq that marks seq and the missing - 1
// numbers after it, queued on a report port to leave when launched
function automatic int hand_report(input int ingress, input int stream, input int path,
                                   input int port, input int unsigned seq, input int missing);
  report_t report;
  report         = '{default: 0};
  report.session = model.streams[stream].session;
  report.stream  = stream;
  report.path    = path;
  report.ack     = seq;
  report.base    = seq;
  report.echo    = newest_departure(port, path);
  report.map     = '0;
  for (int i = 0; i < missing; i++) report.map[i] = 1'b1;
  return queue_report(ingress, report, 0, cycle);
endfunction

// ==========================================================================
// Figures
// ==========================================================================

int measured_latency[$];
bit measured_free   [$];

// Latency of every retransmission of a stream, each printed with its
// sequence number and payload length. Every report must have found the
// port free when require_free is set.
task automatic latency_collect(input int stream, input int expected, input bit require_free);
  int          latency[$];
  bit          free   [$];
  int unsigned seqs   [$];
  bit          seen   [int unsigned];

  retx_latencies(stream, latency, free);
  foreach (retx_frames[stream][i]) begin
    if (seen.exists(retx_frames[stream][i].seq)) continue;
    seen[retx_frames[stream][i].seq] = 1'b1;
    seqs.push_back(retx_frames[stream][i].seq);
  end
  if (latency.size() != expected || seqs.size() != expected)
    tb_fail($sformatf("stream %0d: %0d retransmissions measured, %0d expected", stream,
                      latency.size(), expected));

  foreach (latency[i]) begin
    $display("NOTE %s: stream %0d seq %0d, %0d bytes, segment %0d, latency %0d cycles, port %s",
             current_test, stream, seqs[i], model.streams[stream].by_seq[seqs[i]].length(),
             model.streams[stream].segment_units, latency[i], free[i] ? "free" : "busy");
    if (require_free && !free[i])
      tb_fail($sformatf("stimulus: port not free for the retransmission of stream %0d seq %0d",
                        stream, seqs[i]));
    measured_latency.push_back(latency[i]);
    measured_free.push_back(free[i]);
  end
endtask

// Worst, median and count of the latencies measured with the port free
// or busy
function automatic void latency_figures(input bit free, output int worst, output int median,
                                        output int count);
  int sorted[$];
  foreach (measured_latency[i]) if (measured_free[i] == free) sorted.push_back(measured_latency[i]);
  sorted.sort();
  count  = sorted.size();
  worst  = count == 0 ? 0 : sorted[$];
  median = count == 0 ? 0 : sorted[count/2];
endfunction

// Prints the figures, runs the end checks and fails a missed bound of a
// run with the default memory. The bound applies to the retransmissions
// whose port carried no other frame from the report's end to their first
// beat. The others are printed apart, and a run with the default memory
// must measure at least one with the port free.
task automatic latency_verdict(input int streams[$], input int bound, input string rule);
  int free_worst;
  int free_median;
  int free_count;
  int busy_worst;
  int busy_median;
  int busy_count;

  latency_figures(1'b1, free_worst, free_median, free_count);
  latency_figures(1'b0, busy_worst, busy_median, busy_count);
  $display("MEASURE %s retx latency, port free: worst %0d, median %0d cycles over %0d retransmissions, bound %0d (%s): %s",
           current_test, free_worst, free_median, free_count, bound, rule,
           !latency_plain ? "not applied, reads out of order or RVALID below 100%" :
           free_count == 0 ? "not measured" : target_text(free_worst > bound));
  if (busy_count == 0)
    $display("MEASURE %s retx latency, port busy: none", current_test);
  else
    $display("MEASURE %s retx latency, port busy: worst %0d, median %0d cycles over %0d retransmissions, no bound",
             current_test, busy_worst, busy_median, busy_count);
  $display("NOTE %s: %0d read bursts, %0d returned ahead of an older one, %0d and %0d frames ended without a gap",
           current_test, u_mem.read_bursts, u_mem.reordered, gap_frames[0], gap_frames[1]);
  if (aborted_frames.size() != 0) tb_fail($sformatf("aborted frames %p", aborted_frames));
  finish_retx(streams);
  check_retx_counters();
  foreach (streams[i]) check_next_seq(streams[i]);
  check_pcap(0);
  check_pcap(1);
  if (measured_latency.size() == 0) tb_fail("no retransmission measured");
  if (latency_plain && free_count == 0)
    tb_fail("stimulus: no retransmission with its port free from the report to its first beat");
  if (latency_plain && free_worst > bound)
    tb_fail($sformatf("a retransmission left %0d cycles after its report with its port free, bound %0d (%s)",
                      free_worst, bound, rule));
  pass_test();
endtask

task automatic latency_start(input string name);
  start_test(name);
  gap_watch = 1'b1;
  latency_memory();
  measured_latency.delete();
  measured_free.delete();
  start_retx(0);
  reports_automatic = 1'b0;
  report_delay      = 0;
endtask
