// ==========================================================================
// retx_inflight_two_paths.svh : reports on a second path, stale ACK points
// ==========================================================================

task automatic test_retx_inflight_two_paths();
  int streams[$] = '{1, 6};

  start_test("retx_inflight_two_paths");
  u_mem.read_latency = 26;

  // Stream 1 on path 0. Stream 6 keeps path 2 busy on the other port, so
  // the echo of path 2 is always later than any retransmission of stream 1.
  // Every report of stream 1 is copied 3,000 cycles later onto path 2,
  // carrying a stale ACK point and stale loss bits for packets already
  // recovered. Only path 0 may re-arm them.
  setup_retx_stream(1, 0, 0, 1'b0, 1'b0, 14, 64'h00_2400_0000, 8, 32'h0800_0000);
  setup_retx_stream(6, 2, 1, 1'b0, 1'b0, 15, 64'h00_2500_0000, 8, 32'h0800_0000);
  g_sink[0].u_sink.drop_stream    = 1;
  g_sink[0].u_sink.drop_data_seqs = '{5, 6, 30, 31, 32, 90, 140, 141, 200};
  start_retx();
  receiver.report_every = 8;
  report_delay          = 100;
  shadow_path           = 2;
  shadow_delay          = 3000;

  send_packets(streams, 240, 512);
  end_retx_test(streams);
endtask
