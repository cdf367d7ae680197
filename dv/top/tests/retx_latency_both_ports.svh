// ==========================================================================
// retx_latency_both_ports.svh : retransmissions reported on both ports
// ==========================================================================

typedef enum int {
  PairIdle,
  PairSkew,
  PairLoaded,
  PairLargeSegment
} pair_case_e;

bit latency_sent;

// 8 KB payloads, or the drawn lengths taken by the streams in turn
task automatic latency_sender(input int streams[$], input int packets, input int lengths[$]);
  if (lengths.size() == 0) send_packets(streams, packets, 8192);
  else foreach (lengths[i]) send(streams[i % streams.size()], lengths[i]);
  latency_sent = 1'b1;
endtask

// Prints the range of a list of latencies
function automatic string latency_range(input int latency[$]);
  int sorted[$];
  if (latency.size() == 0) return "none";
  sorted = latency;
  sorted.sort();
  return $sformatf("%0d to %0d cycles (median %0d) over %0d", sorted[0], sorted[$],
                   sorted[sorted.size()/2], sorted.size());
endfunction

// Stream 0 on path 0 of port 0 and stream 1 on path 2 of port 1. Each
// round hands one report to each report port for the stream of that port,
// with ACK point and base at the round's first lost number.
//
// Idle: 8 KB segments and payloads, rings of 128 slots of 129 beats, 20
// packets per stream, every first departure lost, and the rounds start
// once both ports are idle. Each round marks one packet per port and both
// reports end in the same cycle. The next round follows 300 to 700 cycles
// after the round's first report, never before both retransmissions have
// ended, so both ports are free at every report's end.
//
// Skew: as idle, with the report of a port drawn in each round ending 74
// to 124 cycles after the other.
//
// Large segment: as idle, with SEGMENT drawn from 33 to 128 units per
// stream, a stride of SEGMENT + 1 to + 4 beats, 64 slots and payloads of 1
// byte to 2 KB, so a retransmission needs much less than its segment.
//
// Loaded: both streams send 120 packets of 8 KB at 19 bytes per cycle, so
// data and ingest go on past the last round's retransmissions. The path
// buckets are 256 KB deep, so that the data frames granted ahead of their
// departure do not hold a retransmission's budget check. Round r loses the
// first departures of 5 + 7r and 6 + 7r and reports them once both streams
// have sent three packets past them, 12 rounds. Only the retransmissions
// whose port carries no other frame from the report's end to their first
// beat are held to the bound, and the others are reported apart.
task automatic test_retx_latency_both_ports(input string name, input pair_case_e pair_case);
  int              streams [$] = '{0, 1};
  int              paths   [$] = '{0, 2};
  int              segments[$] = '{128, 128};
  int              lengths [$];
  int              early   [$];
  int              late    [$];
  int unsigned     lost    [$];
  int unsigned     rounds;
  int unsigned     missing;
  int unsigned     packets;
  int unsigned     first;
  int              index   [NumPorts];
  int              latency [NumPorts];
  int              stride;
  int              skew;
  int              leader;
  int              waited;
  bit              loaded;
  bit              resent;
  longint unsigned start   [NumPorts];
  longint unsigned next;
  longint unsigned ended   [NumPorts];

  latency_start(name);
  loaded  = pair_case == PairLoaded;
  rounds  = loaded ? 12 : 20;
  missing = loaded ? 2 : 1;
  packets = loaded ? 120 : 20;
  for (int unsigned r = 0; r < rounds; r++)
    for (int unsigned m = 0; m < missing; m++) lost.push_back(loaded ? 5 + 7 * r + m : r);

  // Streams and paths
  if (pair_case == PairLargeSegment) foreach (segments[p]) segments[p] = 33 + int'($urandom % 96);
  foreach (streams[p]) begin
    if (pair_case == PairLargeSegment) begin
      stride = segments[p] + 1 + int'($urandom % 4);
      setup_departing_stream(p, paths[p], p, 1'b0, 1'b0, 88 + p,
                             64'h00_B800_0000 + 64'(p) * 64'h0100_0000, segments[p],
                             32'h1400_0000, 6, 1'b1, 1'b1, -1, 1'b0);
      reg_write(stream_reg(p, StreamRingStride), stride);
      set_enable(p, 1'b1);
      $display("NOTE %s: stream %0d on path %0d of port %0d, segment %0d, stride %0d, 64 slots",
               current_test, p, paths[p], p, segments[p], stride);
    end else begin
      setup_retx_stream(p, paths[p], p, 1'b0, 1'b0, 88 + p,
                        64'h00_B800_0000 + 64'(p) * 64'h0100_0000, segments[p],
                        loaded ? 32'h1300_0000 : 32'h1400_0000);
    end
    reg_write(path_reg(paths[p], PathRetxFraction), 32'h0000_FFFF);
    if (loaded) reg_write(path_reg(paths[p], PathDepth), 32'd262_144);
  end
  g_sink[0].u_sink.drop_stream    = 0;
  g_sink[0].u_sink.drop_data_seqs = lost;
  g_sink[1].u_sink.drop_stream    = 1;
  g_sink[1].u_sink.drop_data_seqs = lost;

  // Packets
  if (pair_case == PairLargeSegment)
    for (int unsigned n = 0; n < packets; n++)
      foreach (streams[p]) lengths.push_back(1 + int'($urandom % 2048));
  latency_sent = 1'b0;
  fork
    latency_sender(streams, int'(packets), lengths);
  join_none
  if (!loaded) begin
    wait (latency_sent);
    wait_written();
    for (waited = 0; waited < 400_000 && (stream_frames[0] != int'(packets) ||
         stream_frames[1] != int'(packets)); waited++)
      @(negedge clk);
    if (stream_frames[0] != int'(packets) || stream_frames[1] != int'(packets))
      tb_fail($sformatf("%0d and %0d of %0d packets sent", stream_frames[0], stream_frames[1],
                        packets));
    wait_quiet(0, 200);
    wait_quiet(1, 200);
  end

  // Rounds
  for (int unsigned r = 0; r < rounds; r++) begin
    first = lost[r*missing];
    for (waited = 0; loaded && (stream_frames[0] < int'(first + missing) + 3 ||
         stream_frames[1] < int'(first + missing) + 3); waited++) begin
      @(negedge clk);
      if (waited > 100_000) tb_fail($sformatf("round %0d: seq %0d not passed on both ports", r,
                                              first + missing + 2));
    end

    foreach (streams[p]) index[p] = hand_report(p, p, paths[p], p, first, int'(missing));
    report_waiting.delete();
    next = cycle + 64'(300 + int'($urandom % 401));
    if (pair_case == PairSkew) begin
      skew   = 74 + int'($urandom % 51);
      leader = int'($urandom % 2);
      launch_report(index[leader]);
      repeat (skew) @(negedge clk);
      launch_report(index[1-leader]);
    end else begin
      skew   = 0;
      leader = 0;
      foreach (streams[p]) launch_report(index[p]);
    end

    waited = 0;
    do begin
      @(negedge clk);
      resent = 1'b1;
      foreach (streams[p])
        for (int unsigned m = 0; m < missing; m++) if (!was_resent(p, first + m)) resent = 1'b0;
      if (++waited > 20_000) tb_fail($sformatf("round %0d: seq %0d not resent on both ports", r,
                                               first));
    end while (!resent);
    foreach (streams[p]) ended[p] = report_end(index[p]);
    if (ended[1-leader] != ended[leader] + 64'(skew))
      tb_fail($sformatf("stimulus: round %0d reports end at cycles %0d and %0d, %0d apart expected",
                        r, ended[0], ended[1], skew));

    // Latency of each port's first lost number of the round
    foreach (streams[p]) begin
      start[p] = 0;
      foreach (retx_frames[p][i])
        if (retx_frames[p][i].seq == first && start[p] == 0)
          start[p] = retx_frames[p][i].first_cycle;
      latency[p] = int'(start[p] - ended[p]);
    end
    $display("NOTE %s: round %0d, seq %0d, reports end at cycles %0d and %0d, latency %0d on port 0 and %0d on port 1",
             current_test, r, first, ended[0], ended[1], latency[0], latency[1]);
    if (pair_case == PairSkew) begin
      early.push_back(latency[leader]);
      late.push_back(latency[1-leader]);
    end else if (!loaded) begin
      early.push_back(start[0] <= start[1] ? latency[0] : latency[1]);
      late.push_back(start[0] <= start[1] ? latency[1] : latency[0]);
    end
    while (!loaded && cycle < next) @(negedge clk);
  end

  reports_automatic = 1'b1;
  wait (latency_sent);
  wait_written();
  wait_settled(streams, 200_000);

  if (pair_case == PairSkew)
    $display("MEASURE %s pairs: earlier report %s, later report %s", current_test,
             latency_range(early), latency_range(late));
  else if (!loaded)
    $display("MEASURE %s pairs: first to leave %s, second %s", current_test, latency_range(early),
             latency_range(late));
  foreach (streams[p]) latency_collect(p, lost.size(), !loaded);
  latency_verdict(streams, 64 + 26, "64 cycles plus the 26-cycle read latency");
endtask
