// ==========================================================================
// dr_fetched_ahead_waiting.svh : a resend passes a fetched data frame
// ==========================================================================

task automatic test_dr_fetched_ahead_waiting();
  int streams[$] = '{0, 1};

  start_test("dr_fetched_ahead_waiting");
  u_mem.read_latency = 26;

  // Stream 1 sends 8 KB frames on port 0 every 2,000 cycles, so its next
  // frame is usually fetched and waiting. Stream 0 shares the port with
  // 256-byte packets, and its losses are reported at once.
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 30, 64'h00_3B00_0000, 4, 32'h0100_0000);
  setup_retx_stream(1, 1, 0, 1'b0, 1'b0, 31, 64'h00_3C00_0000, 128, 32'h0420_0000, 4);
  g_sink[0].u_sink.drop_stream    = 0;
  g_sink[0].u_sink.drop_data_seqs = '{5, 12, 19, 26, 33, 40, 47, 54};
  start_retx();
  receiver.report_every = 1;
  report_delay          = 2;

  for (int i = 0; i < 60; i++) begin
    send(0, 256);
    if (i % 4 == 0) send(1, 8192);
  end
  wait_written();
  wait_settled(streams, 200_000);
  finish_retx(streams);
  retx_figures(0, 90);
  check_retx_counters();
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
