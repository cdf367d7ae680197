// ==========================================================================
// gap_overlap.svh : long retransmissions of both ports read together
// ==========================================================================

int          ovl_streams [$];
int          ovl_busy_stream;
bit          ovl_rounds_done;
bit          ovl_sent;
int unsigned ovl_shortest;
int unsigned ovl_longest;

// The lossy streams are kept at most 16 packets ahead of their departures.
// The busy stream sends 8 KB payloads until the rounds are done.
task automatic ovl_sender(input int packets);
  int left[$];
  bit busy;
  bit sent_one;
  int stream;
  int length;

  foreach (ovl_streams[i]) left.push_back(ovl_streams[i] == ovl_busy_stream ? 0 : packets);
  busy = 1'b1;
  while (busy) begin
    busy     = 1'b0;
    sent_one = 1'b0;
    foreach (ovl_streams[i]) begin
      stream = ovl_streams[i];
      if (stream == ovl_busy_stream ? ovl_rounds_done : left[i] == 0) continue;
      busy = 1'b1;
      if (int'(model.allocated_packets(stream)) - stream_frames[stream] >= 16) continue;
      length = stream == ovl_busy_stream ? 8192 :
               int'(ovl_shortest + $urandom % (ovl_longest - ovl_shortest + 1));
      send(stream, length);
      if (stream != ovl_busy_stream) left[i]--;
      sent_one = 1'b1;
    end
    if (busy && !sent_one) @(posedge clk);
  end
  ovl_sent = 1'b1;
endtask

// Whether the frame open at a port is a data frame of the stream
function automatic bit ovl_data_open(input int port, input int stream);
  egress_frame frame;
  app_header_t header;
  int          app;
  frame = port == 0 ? g_sink[0].u_sink.open_frame : g_sink[1].u_sink.open_frame;
  if (frame == null || !gap_open[port]) return 1'b0;
  app = app_offset(frame.bytes);
  if (app < 0 || frame.bytes.size() < app + AppHeaderBytes) return 1'b0;
  header = parse_app_header(frame.bytes, app);
  return header_kind(header) == FrameData && int'(header.stream) == stream;
endfunction

// Waits for a data frame of the busy stream that started after the given
// cycle, then a drawn 0 to delay cycles. With other_free set it also waits
// until the other port has no frame on the wire, and starts over with the
// next data frame if that one ends first. Returns the cycles since the
// data frame's first beat.
task automatic ovl_wait_busy(input int port, input longint unsigned after, input int delay,
                             input bit other_free, output int into);
  longint unsigned frame;
  int              waited;
  bit              found;

  waited = 0;
  found  = 1'b0;
  frame  = after;
  while (!found) begin
    do begin
      @(negedge clk);
      if (++waited > 20_000)
        tb_fail($sformatf("stimulus: no data frame of stream %0d on port %0d within 20,000 cycles",
                          ovl_busy_stream, port));
    end while (!ovl_data_open(port, ovl_busy_stream) || gap_first[port] <= frame);
    frame = gap_first[port];
    repeat ($urandom % (delay + 1)) @(negedge clk);
    while (other_free && (gap_open[1-port] || m_egress_tvalid[1-port]) &&
           gap_open[port] && gap_first[port] == frame) begin
      @(negedge clk);
      waited++;
    end
    found = gap_open[port] && gap_first[port] == frame;
  end
  into = int'(cycle - frame);
endtask

// First AR handshake and last returned beat of the reads of a packet's
// slot issued at or after a cycle, both 0 if none
function automatic void ovl_slot_reads(input int stream, input int unsigned seq,
                                       input longint unsigned after,
                                       output longint unsigned first,
                                       output longint unsigned last);
  tlm_stream       st;
  longint unsigned base;
  longint unsigned addr;
  st    = model.streams[stream];
  base  = st.by_seq[seq].slot_addr;
  first = 0;
  last  = 0;
  foreach (u_mem.read_spans[r]) begin
    addr = longint'(u_mem.read_spans[r].addr);
    if (u_mem.read_spans[r].issued < after || addr < base || addr >= base + st.slot_bytes())
      continue;
    if (first == 0 || u_mem.read_spans[r].issued < first) first = u_mem.read_spans[r].issued;
    if (u_mem.read_spans[r].done > last) last = u_mem.read_spans[r].done;
  end
endfunction

// ==========================================================================
// Test
// ==========================================================================

// Stream 0 on path 0 of port 0 and stream 1 on path 2 of port 1 lose the
// first departure of +GAP_LOSSES adjacent packets (default 1, up to 3) in
// each round, and each round reports the losses by hand with no loss
// fraction. The memory is set as in gap_adversary.svh. Payloads are drawn
// from +GAP_SHORTEST to +GAP_LONGEST (8,192 both by default) in segments
// that hold the longest or of +GAP_SEGMENT units, at +GAP_RATE (default
// 16 bytes per cycle). The ports report +GAP_SKEW_MIN to +GAP_SKEW cycles
// apart (default 0), either port first or +GAP_LEAD first.
//
// +GAP_BUSY_PORT=p adds stream 2 on a path of port p, sending 8 KB
// payloads at +GAP_BUSY_RATE (default 12 bytes per cycle) until the rounds
// are done. Each round then launches its first report 0 to +GAP_BUSY_DELAY
// cycles (default 100) after a data frame of stream 2 started on port p,
// so the retransmission of port p waits behind that frame while the other
// port's is read. With +GAP_OTHER_FREE the reports also wait until the
// other port has no frame on the wire, and the test fails unless some
// retransmission of that port found it free.
//
// +GAP_CHASE=n launches the reports as in gap_adversary.svh instead, the
// other port's once the first retransmission has issued the read of beat
// 0 to n from the end of its slot and 0 to +GAP_CHASE_DELAY cycles
// (default 16) have passed, so the second one waits while the first one's
// last bursts return.
//
// The test fails unless the reads of a retransmission of each port
// overlapped in some round, and with the busy stream unless some
// retransmission of port p found its port busy at the end of its report.
// +GAP_LEAD_BUSY adds the lead check of gap_adversary.svh. Latencies are
// printed without a bound.
task automatic test_gap_overlap(input string name);
  int              streams [$];
  int unsigned     lost    [$];
  int unsigned     firsts  [$];
  int              index   [NumPorts] [$];
  report_t         reports [$];
  int unsigned     losses;
  int unsigned     rounds;
  int unsigned     rate;
  int unsigned     busy_rate;
  int unsigned     max_skew;
  int unsigned     min_skew;
  int unsigned     chase;
  int unsigned     chase_delay;
  int unsigned     segment;
  int              segment_units;
  int              busy_port;
  int              busy_delay;
  int              lead;
  int              leader;
  int              skew;
  int              into;
  int              waited;
  int              latency;
  bit              ipv6;
  bit              vlan;
  bit              free;
  bit              other_free;
  bit              lead_busy;
  string           mode;
  string           reads_text;
  string           wires_text;
  longint unsigned ends    [$];
  int              marked  [$];
  longint unsigned ended   [NumPorts];
  longint unsigned start;
  longint unsigned last;
  longint unsigned busy_after;
  int unsigned     departure;
  longint unsigned read_first [NumPorts] [$];
  longint unsigned read_last  [NumPorts] [$];
  longint unsigned wire_first [NumPorts] [$];
  longint unsigned wire_last  [NumPorts] [$];
  int unsigned     read_overlaps;
  int unsigned     wire_overlaps;
  int unsigned     busy_found;
  int unsigned     free_found;
  int              worst      [NumPorts];

  start_test(name);
  gap_watch = 1'b1;
  adv_memory();
  ipv6       = $test$plusargs("GAP_IPV6");
  other_free = $test$plusargs("GAP_OTHER_FREE");
  lead_busy  = $test$plusargs("GAP_LEAD_BUSY");
  vlan       = $test$plusargs("GAP_VLAN");
  if (!$value$plusargs("GAP_LOSSES=%d", losses)) losses = 1;
  if (!$value$plusargs("GAP_ROUNDS=%d", rounds)) rounds = 6;
  if (!$value$plusargs("GAP_RATE=%h", rate)) rate = 32'h1000_0000;
  if (!$value$plusargs("GAP_BUSY_RATE=%h", busy_rate)) busy_rate = 32'h0C00_0000;
  if (!$value$plusargs("GAP_BUSY_PORT=%d", busy_port)) busy_port = -1;
  if (!$value$plusargs("GAP_BUSY_DELAY=%d", busy_delay)) busy_delay = 100;
  if (!$value$plusargs("GAP_SKEW=%d", max_skew)) max_skew = 0;
  if (!$value$plusargs("GAP_SKEW_MIN=%d", min_skew)) min_skew = 0;
  if (!$value$plusargs("GAP_LEAD=%d", lead)) lead = -1;
  if (!$value$plusargs("GAP_CHASE=%d", chase)) chase = 0;
  if (!$value$plusargs("GAP_CHASE_DELAY=%d", chase_delay)) chase_delay = 16;
  if (!$value$plusargs("GAP_SHORTEST=%d", ovl_shortest)) ovl_shortest = 8192;
  if (!$value$plusargs("GAP_LONGEST=%d", ovl_longest)) ovl_longest = 8192;
  if (!$value$plusargs("GAP_SEGMENT=%d", segment_units)) segment_units = 0;
  if (ovl_shortest < 1 || ovl_longest > 8192 || ovl_shortest > ovl_longest)
    tb_fail($sformatf("payloads of %0d to %0d bytes", ovl_shortest, ovl_longest));
  segment = (ovl_longest + 63) / 64;
  if (segment_units != 0) begin
    if (segment_units < int'(segment) || segment_units > 128)
      tb_fail($sformatf("+GAP_SEGMENT=%0d for payloads up to %0d bytes", segment_units,
                        ovl_longest));
    segment = segment_units;
  end
  if (losses < 1 || losses > 3 || rounds < 1 || rounds > 10 || min_skew > max_skew ||
      lead > 1 || busy_port > 1 || (chase != 0 && (busy_port >= 0 || max_skew != 0)) ||
      (other_free && busy_port < 0))
    tb_fail($sformatf("%0d losses, %0d rounds, skew %0d to %0d, lead %0d, busy port %0d, chase %0d",
                      losses, rounds, min_skew, max_skew, lead, busy_port, chase));

  for (int unsigned r = 0; r < rounds; r++) begin
    firsts.push_back(5 + 7 * r);
    for (int unsigned m = 0; m < losses; m++) lost.push_back(5 + 7 * r + m);
  end

  // Streams
  streams = '{0, 1};
  setup_retx_stream(0, 0, 0, ipv6, vlan, 58, 64'h00_C000_0000, int'(segment), rate);
  setup_retx_stream(1, 2, 1, ipv6, vlan, 59, 64'h00_C100_0000, int'(segment), rate);
  if (busy_port >= 0) begin
    streams.push_back(2);
    setup_retx_stream(2, busy_port == 0 ? 1 : 3, busy_port, ipv6, vlan, 60, 64'h00_C200_0000,
                      128, busy_rate);
  end
  g_sink[0].u_sink.drop_stream    = 0;
  g_sink[0].u_sink.drop_data_seqs = lost;
  g_sink[1].u_sink.drop_stream    = 1;
  g_sink[1].u_sink.drop_data_seqs = lost;
  start_retx(0);
  reports_automatic = 1'b0;
  if (lead_busy) u_read_trace.enable = 1'b1;
  mode = ipv6 ? "IPv6" : "IPv4";
  if (vlan) mode = {mode, " 802.1Q"};
  $display("NOTE %s: both ports retransmit %0d per round, payloads %0d to %0d bytes in %0d-byte segments at 0x%08h, %s, %0d rounds, %s%s",
           current_test, losses, ovl_shortest, ovl_longest, 64 * segment, rate, mode, rounds,
           chase != 0 ? $sformatf("second report at the read of beat 0 to %0d from the end, then 0 to %0d cycles",
                                  chase, chase_delay) :
                        $sformatf("skew %0d to %0d cycles", min_skew, max_skew),
           busy_port < 0 ? "" :
           $sformatf(", port %0d busy with 8 KB data at 0x%08h, reports 0 to %0d cycles into a data frame",
                     busy_port, busy_rate, busy_delay));

  ovl_streams     = streams;
  ovl_busy_stream = busy_port >= 0 ? 2 : -1;
  ovl_rounds_done = 1'b0;
  ovl_sent        = 1'b0;
  fork
    ovl_sender(int'(7 * rounds + 6));
  join_none

  read_overlaps = 0;
  wire_overlaps = 0;
  busy_found    = 0;
  free_found    = 0;
  busy_after    = 0;
  foreach (worst[p]) worst[p] = 0;

  foreach (firsts[r]) begin
    int unsigned newest;
    newest = firsts[r] + losses - 1;
    waited = 0;
    while (stream_frames[0] < int'(newest) + 3 || stream_frames[1] < int'(newest) + 3) begin
      @(negedge clk);
      if (++waited > 100_000) tb_fail($sformatf("round %0d: seq %0d not passed on both ports", r,
                                                newest + 3));
    end

    // The busy stream reports its ACK point with its port's report
    foreach (index[p]) index[p].delete();
    foreach (streams[i]) begin
      int port;
      port = streams[i] == 2 ? busy_port : streams[i];
      reports.delete();
      receiver.make_reports(streams[i], reports);
      foreach (reports[j]) begin
        reports[j].loss_fraction = 0;
        index[port].push_back(queue_report(port, reports[j], 0, cycle));
      end
    end
    report_waiting.delete();

    // Launch
    skew = int'(min_skew + $urandom % (max_skew - min_skew + 1));
    leader = lead >= 0 ? lead : int'($urandom % 2);
    into   = -1;
    if (chase != 0) begin
      leader = int'(r % 2);
      foreach (index[leader][i]) launch_report(index[leader][i]);
      adv_chase(leader, firsts[r], int'($urandom % (chase + 1)), int'($urandom % (chase_delay + 1)),
                skew);
      foreach (index[1-leader][i]) launch_report(index[1-leader][i]);
    end else begin
      if (busy_port >= 0) begin
        ovl_wait_busy(busy_port, busy_after, busy_delay, other_free, into);
        busy_after = gap_first[busy_port];
      end
      foreach (index[leader][i]) launch_report(index[leader][i]);
      repeat (skew) @(negedge clk);
      foreach (index[1-leader][i]) launch_report(index[1-leader][i]);
    end

    waited = 0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int unsigned seq = firsts[r]; seq <= newest; seq++) begin
        while (!was_resent(p, seq)) begin
          @(negedge clk);
          if (++waited > 20_000) tb_fail($sformatf("round %0d: seq %0d not resent on port %0d",
                                                   r, seq, p));
        end
      end
    end

    // Latency, reads and frames of each retransmission of the round
    for (int p = 0; p < NumPorts; p++) begin
      read_first[p].delete();
      read_last[p].delete();
      wire_first[p].delete();
      wire_last[p].delete();
      for (int unsigned seq = firsts[r]; seq <= newest; seq++) begin
        longint unsigned first_read;
        longint unsigned last_read;
        marking_reports(p, seq, -1, ends, marked);
        ended[p] = 0;
        foreach (ends[i]) if (ended[p] == 0 || ends[i] < ended[p]) ended[p] = ends[i];
        first_retx(p, p, seq, start, last, departure);
        if (ended[p] == 0 || start <= ended[p])
          tb_fail($sformatf("port %0d seq %0d: report end %0d, retransmission at %0d", p, seq,
                            ended[p], start));
        ovl_slot_reads(p, seq, ended[p], first_read, last_read);
        read_first[p].push_back(first_read);
        read_last[p].push_back(last_read);
        wire_first[p].push_back(start);
        wire_last[p].push_back(last);
        latency = int'(start - ended[p]);
        free    = adv_port_free(p, ended[p], start);
        if (p == busy_port && !free) busy_found++;
        if (p == 1 - busy_port && free) free_found++;
        if (latency > worst[p]) worst[p] = latency;
        $display("NOTE %s: round %0d, port %0d seq %0d, report ends at cycle %0d, reads at cycles %0d-%0d, retransmission at cycles %0d-%0d (ToD %0d), latency %0d cycles, port %s",
                 current_test, r, p, seq, ended[p], first_read, last_read, start, last, departure,
                 latency, free ? "free" : "busy");
      end
    end

    begin
      bit reads_met;
      bit wires_met;
      reads_met = 1'b0;
      wires_met = 1'b0;
      foreach (read_first[0][i])
        foreach (read_first[1][j]) begin
          if (read_first[0][i] != 0 && read_first[1][j] != 0 &&
              read_first[0][i] <= read_last[1][j] && read_first[1][j] <= read_last[0][i])
            reads_met = 1'b1;
          if (wire_first[0][i] <= wire_last[1][j] && wire_first[1][j] <= wire_last[0][i])
            wires_met = 1'b1;
        end
      if (reads_met) read_overlaps++;
      if (wires_met) wire_overlaps++;

      // A conditional between string literals of unequal length pads the
      // shorter one with spaces, so the words go through string variables.
      reads_text = "apart";
      wires_text = "apart";
      if (reads_met) reads_text = "overlap";
      if (wires_met) wires_text = "overlap";
      $display("NOTE %s: round %0d, port %0d first, skew %0d cycles%s, reads %s, frames %s",
               current_test, r, leader, skew,
               into < 0 ? "" : $sformatf(", %0d cycles into a data frame of port %0d", into,
                                         busy_port), reads_text, wires_text);
    end
  end

  ovl_rounds_done   = 1'b1;
  reports_automatic = 1'b1;
  wait (ovl_sent);
  if (aborted_frames.size() != 0) tb_fail($sformatf("aborted frames %p", aborted_frames));

  $display("MEASURE %s retx latency: port 0 worst %0d cycles, port 1 worst %0d cycles over %0d rounds, no bound",
           current_test, worst[0], worst[1], rounds);
  $display("NOTE %s: reads of both ports overlapped in %0d of %0d rounds, frames on the wire together in %0d",
           current_test, read_overlaps, rounds, wire_overlaps);
  $display("NOTE %s: %0d read bursts, %0d returned ahead of an older one, at most %0d outstanding, first beat at most %0d cycles after its request, %0d beyond the bound",
           current_test, u_mem.read_bursts, u_mem.reordered, u_mem.max_reads,
           u_mem.read_first_worst, u_mem.read_late);
  $display("NOTE %s: %0d and %0d frames ended without a gap", current_test, gap_frames[0],
           gap_frames[1]);
  if (read_overlaps == 0) tb_fail("stimulus: the reads of the two ports never overlapped");
  if (busy_port >= 0) begin
    $display("NOTE %s: %0d of %0d retransmissions of port %0d found the port busy",
             current_test, busy_found, rounds * losses, busy_port);
    if (busy_found == 0)
      tb_fail($sformatf("stimulus: no retransmission of port %0d found its port busy", busy_port));
    $display("NOTE %s: %0d of %0d retransmissions of port %0d found the port free",
             current_test, free_found, rounds * losses, 1 - busy_port);
    if (other_free && free_found == 0)
      tb_fail($sformatf("stimulus: no retransmission of port %0d found its port free",
                        1 - busy_port));
  end
  if (lead_busy) adv_check_lead_busy();
  end_retx_test(streams, 1'b0, 200_000);
endtask
