// ==========================================================================
// retx_latency_short_packets.svh : short packets of large-segment streams
// ==========================================================================

// Four streams on paths 0 to 3 of port 0 with SEGMENT 1, 128 and two drawn
// from 2 to 127, strides of SEGMENT + 1 to SEGMENT + 4 and 64 slots. Each
// sends 12 packets of 1 byte up to its segment, and every first departure
// is lost. Once the port is idle, one report at a time marks one packet
// missing, with ACK point and base at its number, streams in a drawn order
// and numbers in turn. A report follows the one before by 300 to 700
// cycles, and never before that one's retransmission has ended, so the
// port is free at every report's end.
task automatic test_retx_latency_short_packets(input string name);
  int streams [$] = '{0, 1, 2, 3};
  int segments[$];
  int order   [$];
  int stride;
  int index;
  int waited;
  int packets;
  longint unsigned launched;

  latency_start(name);
  packets  = 12;
  segments = '{1, 128, 2 + int'($urandom % 126), 2 + int'($urandom % 126)};

  // Streams and paths
  foreach (streams[i]) begin
    stride = segments[i] + 1 + int'($urandom % 4);
    setup_departing_stream(i, i, 0, 1'b0, 1'b0, 84 + i, 64'h00_B000_0000 + 64'(i) * 64'h0100_0000,
                           segments[i], 32'h0800_0000, 6, 1'b1, 1'b1, -1, 1'b0);
    reg_write(stream_reg(i, StreamRingStride), stride);
    reg_write(path_reg(i, PathRetxFraction), 32'h0000_FFFF);
    set_enable(i, 1'b1);
    $display("NOTE %s: stream %0d on path %0d, segment %0d, stride %0d", current_test, i, i,
             segments[i], stride);
  end
  g_sink[0].u_sink.drop_stream = -1;
  g_sink[0].u_sink.drop_data_seqs.delete();
  for (int n = 0; n < packets; n++) g_sink[0].u_sink.drop_data_seqs.push_back(n);

  // Packets, then an idle port
  for (int n = 0; n < packets; n++)
    foreach (streams[i]) send(i, 1 + int'($urandom % (64 * segments[i])));
  wait_written();
  waited = 0;
  foreach (streams[i]) begin
    while (stream_frames[i] != packets && waited < 400_000) begin
      @(negedge clk);
      waited++;
    end
    if (stream_frames[i] != packets)
      tb_fail($sformatf("stream %0d sent %0d of %0d packets", i, stream_frames[i], packets));
  end
  wait_quiet(0, 200);

  // One report at a time
  for (int seq = 0; seq < packets; seq++) begin
    order = streams;
    order.shuffle();
    foreach (order[k]) begin
      index = hand_report(0, order[k], order[k], 0, seq, 1);
      report_waiting.delete();
      launch_report(index);
      launched = cycle;
      for (waited = 0; waited < 5000 && !was_resent(order[k], seq); waited++) @(negedge clk);
      if (!was_resent(order[k], seq))
        tb_fail($sformatf("stream %0d seq %0d not resent within 5,000 cycles of its report",
                          order[k], seq));
      launched += 64'(300 + int'($urandom % 401));
      while (cycle < launched) @(negedge clk);
    end
  end
  wait_settled(streams, 100_000);

  foreach (streams[i]) latency_collect(i, packets, 1'b1);
  latency_verdict(streams, 64 + 26, "64 cycles plus the 26-cycle read latency");
endtask
