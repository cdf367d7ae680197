// ==========================================================================
// retx_latency_both_ports.svh : 8 KB retransmissions reported on both ports at once
// ==========================================================================

bit latency_sent;

task automatic latency_sender(input int streams[$], input int packets);
  send_packets(streams, packets, 8192);
  latency_sent = 1'b1;
endtask

// Stream 0 on path 0 of port 0 and stream 1 on path 2 of port 1, both with
// 8 KB segments and payloads. Each round hands one report to each report
// port in the same cycle, so both end together, for the stream of that
// port, with ACK point and base at the round's first lost number.
//
// Idle (loaded 0): 20 packets per stream, every first departure lost, and
// the rounds start once both ports are idle. Each round marks one packet,
// and the next follows 300 to 700 cycles after the round's reports, never
// before both retransmissions have ended, so both ports are free at every
// report's end.
//
// Loaded (loaded 1): both streams send 120 packets at 19 bytes per cycle,
// so data and ingest go on past the last round's retransmissions. The path
// buckets are 256 KB deep, so that the data frames granted ahead of their
// departure do not hold a retransmission's budget check. Round r loses the
// first departures of 5 + 7r and 6 + 7r and reports them once both streams
// have sent three packets past them, 12 rounds.
task automatic test_retx_latency_both_ports(input string name, input bit loaded);
  int              streams[$] = '{0, 1};
  int              paths  [$] = '{0, 2};
  int unsigned     lost   [$];
  int unsigned     rounds;
  int unsigned     missing;
  int unsigned     packets;
  int unsigned     first;
  int              index  [NumPorts];
  int              waited;
  bit              resent;
  longint unsigned next;
  longint unsigned ended  [NumPorts];

  latency_start(name);
  rounds  = loaded ? 12 : 20;
  missing = loaded ? 2 : 1;
  packets = loaded ? 120 : 20;
  for (int unsigned r = 0; r < rounds; r++)
    for (int unsigned m = 0; m < missing; m++) lost.push_back(loaded ? 5 + 7 * r + m : r);

  // Streams and paths
  foreach (streams[p]) begin
    setup_retx_stream(p, paths[p], p, 1'b0, 1'b0, 88 + p, 64'h00_B800_0000 + 64'(p) * 64'h0100_0000,
                      128, loaded ? 32'h1300_0000 : 32'h1400_0000);
    reg_write(path_reg(paths[p], PathRetxFraction), 32'h0000_FFFF);
    if (loaded) reg_write(path_reg(paths[p], PathDepth), 32'd262_144);
  end
  g_sink[0].u_sink.drop_stream    = 0;
  g_sink[0].u_sink.drop_data_seqs = lost;
  g_sink[1].u_sink.drop_stream    = 1;
  g_sink[1].u_sink.drop_data_seqs = lost;

  // Packets
  latency_sent = 1'b0;
  fork
    latency_sender(streams, int'(packets));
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
    foreach (streams[p]) launch_report(index[p]);
    next = cycle + 64'(300 + int'($urandom % 401));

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
    if (ended[0] != ended[1])
      tb_fail($sformatf("stimulus: round %0d reports end at cycles %0d and %0d", r, ended[0],
                        ended[1]));
    while (!loaded && cycle < next) @(negedge clk);
  end

  reports_automatic = 1'b1;
  wait (latency_sent);
  wait_written();
  wait_settled(streams, 200_000);

  foreach (streams[p]) latency_collect(p, lost.size(), !loaded);
  if (loaded) latency_verdict(streams, 547, "the figure for data at 10 Gb/s on both ports");
  else latency_verdict(streams, 64 + 26, "64 cycles plus the 26-cycle read latency");
endtask
