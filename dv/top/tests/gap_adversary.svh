// ==========================================================================
// gap_adversary.svh : retransmissions against an adverse DRAM read order
// ==========================================================================

int          adv_lossy     [$];
int          adv_filler;
bit          adv_rounds_done;
bit          adv_sent;
int unsigned adv_shortest;
int unsigned adv_longest;
bit          adv_plain;

// Each stream is kept at most 16 packets ahead of its departures, and a
// stream with room is served whatever the others wait for, so a fast
// stream never waits behind a slow one. The filler stream sends until the
// rounds are done.
task automatic adv_sender(input int packets);
  int left[$];
  bit busy;
  bit sent_one;
  int stream;

  foreach (adv_lossy[i]) left.push_back(packets);
  busy = 1'b1;
  while (busy) begin
    busy     = 1'b0;
    sent_one = 1'b0;
    for (int i = 0; i <= adv_lossy.size(); i++) begin
      if (i == adv_lossy.size()) begin
        if (adv_filler < 0 || adv_rounds_done) continue;
        stream = adv_filler;
      end else begin
        if (left[i] == 0) continue;
        stream = adv_lossy[i];
      end
      busy = 1'b1;
      if (int'(model.allocated_packets(stream)) - stream_frames[stream] >= 16) continue;
      send(stream, int'(adv_shortest + $urandom % (adv_longest - adv_shortest + 1)));
      if (i < adv_lossy.size()) left[i]--;
      sent_one = 1'b1;
    end
    if (busy && !sent_one) @(posedge clk);
  end
  adv_sent = 1'b1;
endtask

// Whether the port had no frame on the wire when the report ended and
// started none before the retransmission
function automatic bit adv_port_free(input int port, input longint unsigned ended,
                                     input longint unsigned start);
  egress_frame frames[$];
  frames = port == 0 ? g_sink[0].u_sink.frames : g_sink[1].u_sink.frames;
  foreach (frames[f]) begin
    if (frames[f].reset_abort || frames[f].first_cycle == start) continue;
    if (frames[f].first_cycle <= ended && frames[f].last_cycle >= ended) return 1'b0;
    if (frames[f].first_cycle > ended && frames[f].first_cycle < start) return 1'b0;
  end
  return 1'b1;
endfunction

// ==========================================================================
// Memory settings
// ==========================================================================

// +GAP_ORDER picks the read order (newest, hold, random or oldest, default
// hold). +GAP_BOUND is the latency bound in cycles from the AR request to
// the first R handshake (default 26), and each burst's latency is drawn
// from +GAP_LATENCY_MIN (default 1) to the bound. +GAP_RVALID sets the
// read channel to one low cycle in ten at a fixed phase (fixed, default),
// at a phase drawn in every ten cycles (phase) or to 90% drawn in each
// cycle (random), or keeps it valid whenever a beat is due (full).
// +GAP_ARREADY_HOLD holds ARREADY low for that many cycles in every
// +GAP_ARREADY_PERIOD (default 37).
task automatic adv_memory();
  string       order;
  string       pattern;
  int unsigned bound;
  int unsigned shortest;
  int unsigned hold;
  int unsigned period;

  if (!$value$plusargs("GAP_ORDER=%s", order)) order = "hold";
  if (!$value$plusargs("GAP_BOUND=%d", bound)) bound = 26;
  if (!$value$plusargs("GAP_LATENCY_MIN=%d", shortest)) shortest = 1;
  if (!$value$plusargs("GAP_RVALID=%s", pattern)) pattern = "fixed";
  if (!$value$plusargs("GAP_ARREADY_HOLD=%d", hold)) hold = 0;
  if (!$value$plusargs("GAP_ARREADY_PERIOD=%d", period)) period = 37;
  if (bound < 1 || shortest < 1 || shortest > bound)
    tb_fail($sformatf("latency %0d to %0d cycles", shortest, bound));
  if (hold >= bound || (hold != 0 && hold >= period))
    tb_fail($sformatf("ARREADY held %0d of %0d cycles under a %0d-cycle bound", hold, period,
                      bound));

  case (order)
    "newest": u_mem.read_order = ReadNewest;
    "hold":   u_mem.read_order = ReadHoldOldest;
    "random": u_mem.reorder = 1'b1;
    "oldest": ;
    default:  tb_fail($sformatf("+GAP_ORDER=%s", order));
  endcase
  u_mem.read_bound       = bound;
  u_mem.read_latency     = shortest - 1;
  u_mem.read_latency_max = bound - 1;

  case (pattern)
    "fixed": begin
      u_mem.r_gap_period = 10;
      u_mem.r_gap_phase  = $urandom % 10;
    end
    "phase": begin
      u_mem.r_gap_period       = 10;
      u_mem.r_gap_phase_random = 1'b1;
    end
    "random": u_mem.r_valid_percent = 90;
    "full": ;
    default:  tb_fail($sformatf("+GAP_RVALID=%s", pattern));
  endcase
  adv_plain = order == "oldest" && pattern == "full" && shortest == bound && hold == 0;
  u_mem.ar_hold_period = hold == 0 ? 0 : period;
  u_mem.ar_hold_cycles = hold;

  $display("NOTE %s: reads %s, latency %0d to %0d cycles from the AR request, RVALID %s, ARREADY low %0d of %0d cycles",
           current_test, order, shortest, bound,
           pattern == "fixed" ? $sformatf("low at phase %0d of 10", u_mem.r_gap_phase) :
           pattern == "phase" ? "low once in ten at a drawn phase" :
           pattern == "full" ? "on every cycle" : "drawn at 90%",
           hold, hold == 0 ? 0 : period);
endtask

// ==========================================================================
// Chase and lead checks
// ==========================================================================

// Waits for the AR handshake of a read that covers beat back beats before
// the last beat of the leader's retransmission of seq, then delay cycles.
// Returns the cycles from the leader's launch.
task automatic adv_chase(input int leader, input int unsigned seq, input int back,
                         input int delay, output int skew);
  tlm_packet       packet;
  longint unsigned target;
  longint unsigned launched;
  int              next;
  int              needed;
  int              beat;
  bit              found;

  packet   = model.streams[leader].by_seq[seq];
  needed   = 1 + int'((packet.length() + 63) / 64);
  if (back >= needed) back = needed - 1;
  beat     = needed - 1 - back;
  target   = packet.slot_addr + 64 * longint'(beat);
  launched = cycle;
  next     = u_mem.read_log.size();
  found    = 1'b0;
  for (int c = 0; c < 5000 && !found; c++) begin
    @(negedge clk);
    for (; next < u_mem.read_log.size(); next++) begin
      longint unsigned addr;
      addr = longint'(u_mem.read_log[next].addr);
      if (target >= addr && target < addr + 64 * (longint'(u_mem.read_log[next].len) + 1))
        found = 1'b1;
    end
  end
  if (!found)
    tb_fail($sformatf("stimulus: no read of beat %0d of port %0d seq %0d within 5,000 cycles",
                      beat, leader, seq));
  repeat (delay) @(negedge clk);
  skew = int'(cycle - launched);
  $display("NOTE %s: port %0d seq %0d, other port reported %0d cycles later, %0d cycles after the read of beat %0d of %0d",
           current_test, leader, seq, skew, delay, beat, needed);
endtask

// Some retransmission longer than 2 KB must have had its lead back while
// bursts of other frames were open, or the stimulus missed its aim
task automatic adv_check_lead_busy();
  latmon_line_t lines[$];
  int unsigned  long_frames;
  int unsigned  hits;
  latmon_lines(lines);
  long_frames = 0;
  hits        = 0;
  foreach (lines[i]) begin
    if (lines[i].lead >= lines[i].needed || lines[i].lead_back == 0) continue;
    long_frames++;
    if (lines[i].others_open != 0) hits++;
  end
  $display("NOTE %s: %0d of %0d retransmissions longer than 2 KB had their lead back with bursts of other frames open",
           current_test, hits, long_frames);
  if (hits == 0) tb_fail("stimulus: no lead back with bursts of other frames open");
endtask

// ==========================================================================
// Test
// ==========================================================================

// Streams 0 (port 0) and 1 (port 1) lose the first departure of one
// packet in each round, or of two adjacent packets with +GAP_BACK_TO_BACK,
// and each round reports the losses by hand with no loss fraction, so the
// path rates hold. With +GAP_FILLER port 1 loses nothing and carries
// stream 1 at +GAP_FILLER_RATE (default 30 bytes per cycle) while port 0
// retransmits. +GAP_SKEW draws the distance between the two ports'
// reports from 1 to that many cycles, either port first (0 launches both
// in one cycle). Payloads are drawn from +GAP_SHORTEST to +GAP_LONGEST
// (8,192 both by default) in segments that hold the longest. +GAP_IPV6 and
// +GAP_VLAN set the mode, +GAP_RATE the rate of the lossy streams. With
// +GAP_IDLE the reports wait until no frame is on the wire of a port that
// retransmits, for up to 5,000 cycles, so that the port-free latency is
// measured.
//
// +GAP_SEGMENT sets a segment larger than the longest payload, so that a
// retransmission reads beyond its payload. +GAP_ROUNDS sets the number of
// rounds (default 6, a lost number every 7 packets from 5 on), and
// +GAP_SKEW_MIN the least skew drawn (default 1, 0 allows reports in the
// same cycle). +GAP_CHASE=n launches the reports of one port, the two
// ports taking turns, and those of the other port once the first port's
// retransmission has issued the read of its slot's beat n' from the end,
// n' drawn from 0 to n, and a further 0 to +GAP_CHASE_DELAY cycles
// (default 16) have passed. The second retransmission is thus reported
// around the issue of the first one's last read. +GAP_LEAD_BUSY traces
// the reads and requires some retransmission longer than 2 KB whose lead
// was back while bursts of other frames were open. +GAP_LATENCY_CHECK
// fails a port-free latency above 64 cycles plus the read latency, with
// reads answered in order after exactly +GAP_BOUND cycles on a read
// channel valid on every cycle.
task automatic test_gap_adversary(input string name);
  int              streams [$] = '{0, 1};
  int unsigned     seeds   [$] = '{5, 12, 19, 26, 33, 40};
  int unsigned     lost    [$];
  int              index   [NumPorts] [$];
  report_t         reports [$];
  bit              filler;
  bit              adjacent;
  bit              ipv6;
  bit              vlan;
  bit              idle;
  string           mode;
  int unsigned     rate;
  int unsigned     filler_rate;
  int unsigned     max_skew;
  int unsigned     segment;
  int              skew;
  int              waited;
  int              ports;
  int              marked  [$];
  longint unsigned ends    [$];
  longint unsigned ended;
  longint unsigned start;
  longint unsigned last;
  int unsigned     departure;
  int              latency;
  bit              free;
  int              free_worst[NumPorts];
  int              free_count[NumPorts];
  int              busy_worst[NumPorts];
  int              all_count [NumPorts];
  real             all_mean  [NumPorts];
  real             target;
  int unsigned     rounds;
  int unsigned     min_skew;
  int unsigned     chase;
  int unsigned     chase_delay;
  int unsigned     packets;
  int              segment_units;
  int              leader;
  bit              lead_busy;
  bit              latency_check;

  start_test(name);
  gap_watch = 1'b1;
  adv_memory();
  filler   = $test$plusargs("GAP_FILLER");
  adjacent = $test$plusargs("GAP_BACK_TO_BACK");
  ipv6     = $test$plusargs("GAP_IPV6");
  vlan     = $test$plusargs("GAP_VLAN");
  idle     = $test$plusargs("GAP_IDLE");
  if (!$value$plusargs("GAP_RATE=%h", rate)) rate = 32'h1400_0000;
  if (!$value$plusargs("GAP_FILLER_RATE=%h", filler_rate)) filler_rate = 32'h1E00_0000;
  if (!$value$plusargs("GAP_SKEW=%d", max_skew)) max_skew = 0;
  if (!$value$plusargs("GAP_SHORTEST=%d", adv_shortest)) adv_shortest = 8192;
  if (!$value$plusargs("GAP_LONGEST=%d", adv_longest)) adv_longest = 8192;
  if (!$value$plusargs("GAP_SKEW_MIN=%d", min_skew)) min_skew = 1;
  if (!$value$plusargs("GAP_ROUNDS=%d", rounds)) rounds = 6;
  if (!$value$plusargs("GAP_CHASE=%d", chase)) chase = 0;
  if (!$value$plusargs("GAP_CHASE_DELAY=%d", chase_delay)) chase_delay = 16;
  if (!$value$plusargs("GAP_SEGMENT=%d", segment_units)) segment_units = 0;
  lead_busy     = $test$plusargs("GAP_LEAD_BUSY");
  latency_check = $test$plusargs("GAP_LATENCY_CHECK");
  if (adv_shortest < 1 || adv_longest > 8192 || adv_shortest > adv_longest)
    tb_fail($sformatf("payloads of %0d to %0d bytes", adv_shortest, adv_longest));
  segment = (adv_longest + 63) / 64;
  if (segment_units != 0) begin
    if (segment_units < int'(segment) || segment_units > 128)
      tb_fail($sformatf("+GAP_SEGMENT=%0d for payloads up to %0d bytes", segment_units,
                        adv_longest));
    segment = segment_units;
  end
  if ((max_skew != 0 && min_skew > max_skew) || rounds < 1 || rounds > 10 || (chase != 0 && filler))
    tb_fail($sformatf("skew %0d to %0d, %0d rounds, chase %0d%s", min_skew, max_skew, rounds,
                      chase, filler ? " with the filler" : ""));
  if (latency_check && !adv_plain)
    tb_fail("+GAP_LATENCY_CHECK needs reads in order after a fixed latency and RVALID on every cycle");
  ports   = filler ? 1 : 2;
  target  = 64.0 + 25.6;
  packets = 7 * rounds + 6;
  if (lead_busy) u_read_trace.enable = 1'b1;

  seeds.delete();
  for (int unsigned r = 0; r < rounds; r++) seeds.push_back(5 + 7 * r);
  foreach (seeds[i]) begin
    lost.push_back(seeds[i]);
    if (adjacent) lost.push_back(seeds[i] + 1);
  end

  // The lossy streams run near two thirds of the line rate, so their data
  // buffers refill all the time. The filler runs as close to the line rate
  // as the pacer lets it.
  setup_retx_stream(0, 0, 0, ipv6, vlan, 56, 64'h00_A000_0000, int'(segment), rate);
  setup_retx_stream(1, 2, 1, ipv6, vlan, 57, 64'h00_A100_0000, int'(segment),
                    filler ? filler_rate : rate);
  g_sink[0].u_sink.drop_stream    = 0;
  g_sink[0].u_sink.drop_data_seqs = lost;
  if (!filler) begin
    g_sink[1].u_sink.drop_stream    = 1;
    g_sink[1].u_sink.drop_data_seqs = lost;
  end
  start_retx();
  reports_automatic = 1'b0;
  mode = ipv6 ? "IPv6" : "IPv4";
  if (vlan) mode = {mode, " 802.1Q"};
  $display("NOTE %s: %s, payloads %0d to %0d bytes in %0d-byte segments, %s, %0d rounds, %s%s",
           current_test,
           filler ? $sformatf("port 0 retransmits, port 1 data at 0x%08h", filler_rate) :
                    "both ports retransmit", adv_shortest, adv_longest, 64 * segment, mode,
           rounds,
           chase != 0 ? $sformatf("second report at the read of beat 0 to %0d from the end, then 0 to %0d cycles",
                                  chase, chase_delay) :
                        $sformatf("skew %0d to %0d cycles", min_skew, max_skew),
           idle ? ", reports with the ports idle" : "");

  adv_lossy       = filler ? '{0} : '{0, 1};
  adv_filler      = filler ? 1 : -1;
  adv_rounds_done = 1'b0;
  adv_sent        = 1'b0;
  fork
    adv_sender(int'(packets));
  join_none

  foreach (free_worst[p]) begin
    free_worst[p] = 0;
    free_count[p] = 0;
    busy_worst[p] = 0;
    all_count[p]  = 0;
    all_mean[p]   = 0.0;
  end

  foreach (seeds[r]) begin
    int unsigned newest;
    newest = seeds[r] + (adjacent ? 1 : 0);
    waited = 0;
    while (stream_frames[0] < int'(newest) + 3 || stream_frames[1] < int'(newest) + 3) begin
      @(negedge clk);
      if (++waited > 100_000) tb_fail($sformatf("round %0d: seq %0d not passed on both ports", r,
                                                newest + 3));
    end

    if (idle) begin
      waited = 0;
      forever begin
        bit busy;
        @(negedge clk);
        busy = 1'b0;
        for (int p = 0; p < ports; p++) if (gap_open[p] || m_egress_tvalid[p]) busy = 1'b1;
        if (!busy || ++waited > 5000) break;
      end
    end

    // Both streams report, the filler for its ACK point only
    foreach (index[p]) index[p].delete();
    for (int p = 0; p < NumPorts; p++) begin
      reports.delete();
      receiver.make_reports(p, reports);
      foreach (reports[i]) begin
        reports[i].loss_fraction = 0;
        index[p].push_back(queue_report(p, reports[i], 0, cycle));
      end
    end
    report_waiting.delete();

    skew = max_skew == 0 ? 0 : int'(min_skew + $urandom % (max_skew - min_skew + 1));
    if ($urandom % 2 == 1) skew = -skew;
    if (chase != 0) begin
      leader = int'(r % 2);
      foreach (index[leader][i]) launch_report(index[leader][i]);
      adv_chase(leader, newest, int'($urandom % (chase + 1)), int'($urandom % (chase_delay + 1)),
                skew);
      foreach (index[1-leader][i]) launch_report(index[1-leader][i]);
      if (leader == 1) skew = -skew;
    end else if (skew >= 0) begin
      foreach (index[0][i]) launch_report(index[0][i]);
      repeat (skew) @(negedge clk);
      foreach (index[1][i]) launch_report(index[1][i]);
    end else begin
      foreach (index[1][i]) launch_report(index[1][i]);
      repeat (-skew) @(negedge clk);
      foreach (index[0][i]) launch_report(index[0][i]);
    end

    waited = 0;
    for (int p = 0; p < ports; p++) begin
      for (int unsigned seq = seeds[r]; seq <= newest; seq++) begin
        while (!was_resent(p, seq)) begin
          @(negedge clk);
          if (++waited > 20_000) tb_fail($sformatf("round %0d: seq %0d not resent on port %0d",
                                                   r, seq, p));
        end
      end
    end

    // retransmit latency of every lost packet of the round
    for (int p = 0; p < ports; p++) begin
      for (int unsigned seq = seeds[r]; seq <= newest; seq++) begin
        marking_reports(p, seq, -1, ends, marked);
        ended = 0;
        foreach (ends[i]) if (ended == 0 || ends[i] < ended) ended = ends[i];
        first_retx(p, p, seq, start, last, departure);
        if (ended == 0 || start <= ended)
          tb_fail($sformatf("port %0d seq %0d: report end %0d, retransmission at %0d", p, seq,
                            ended, start));
        latency = int'(start - ended);
        free    = adv_port_free(p, ended, start);
        $display("NOTE %s: port %0d seq %0d, skew %0d, report ends at cycle %0d, retransmission at cycles %0d-%0d (ToD %0d), latency %0d cycles, port %s",
                 current_test, p, seq, skew, ended, start, last, departure, latency,
                 free ? "free" : "busy");
        all_count[p]++;
        all_mean[p] += real'(latency);
        if (free) begin
          free_count[p]++;
          if (latency > free_worst[p]) free_worst[p] = latency;
          if (latency_check && real'(latency) > target)
            tb_defer($sformatf("port %0d seq %0d: retransmission %0d cycles after its report with the port free, bound %0.1f",
                               p, seq, latency, target));
        end else if (latency > busy_worst[p]) begin
          busy_worst[p] = latency;
        end
      end
    end
  end

  adv_rounds_done   = 1'b1;
  reports_automatic = 1'b1;
  wait (adv_sent);
  if (aborted_frames.size() != 0) tb_fail($sformatf("aborted frames %p", aborted_frames));

  for (int p = 0; p < ports; p++) begin
    if (all_count[p] != 0) all_mean[p] = all_mean[p] / real'(all_count[p]);
    $display("MEASURE %s retx latency, port %0d: port free worst %0d cycles over %0d, target %0.1f: %s; port busy worst %0d; mean %0.1f over %0d",
             current_test, p, free_worst[p], free_count[p], target,
             free_count[p] == 0 ? "not measured" : target_text(real'(free_worst[p]) > target),
             busy_worst[p], all_mean[p], all_count[p]);
  end
  $display("NOTE %s: %0d read bursts, %0d returned ahead of an older one, at most %0d outstanding, first beat at most %0d cycles after its request, %0d beyond the bound, %0d cycles held with a burst due",
           current_test, u_mem.read_bursts, u_mem.reordered, u_mem.max_reads,
           u_mem.read_first_worst, u_mem.read_late, u_mem.read_held_cycles);
  $display("NOTE %s: %0d and %0d frames ended without a gap", current_test, gap_frames[0],
           gap_frames[1]);
  if (lead_busy) adv_check_lead_busy();
  if (latency_check && free_count[0] + free_count[1] == 0)
    tb_fail("stimulus: no retransmission with the port free to check the latency of");
  end_retx_test(streams, 1'b0, 200_000);
endtask
