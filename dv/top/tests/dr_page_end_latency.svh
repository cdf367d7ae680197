// ==========================================================================
// dr_page_end_latency.svh : resend latency with slots across 1 KB pages
// ==========================================================================

task automatic test_dr_page_end_latency();
  int streams[$] = '{0};

  start_test("dr_page_end_latency");
  u_mem.read_latency = 26;

  // Slots of 17 beats put the descriptor on every beat of a 1 KB page in
  // turn. The lost packets cover all 16 positions, the last beat included.
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 32, 64'h00_3D00_0000, 16, 32'h0100_0000, 8);
  g_sink[0].u_sink.drop_data_seqs = '{1, 4, 7, 10, 13, 16, 19, 22, 25, 28, 31, 34, 37, 40, 43, 46,
                                      49, 52, 55, 58};
  start_retx();
  receiver.report_every = 1;
  report_delay          = 2;

  for (int i = 0; i < 60; i++) send(0, 1024);
  wait_written();
  wait_settled(streams, 200_000);
  finish_retx(streams);
  retx_figures(0, 90);
  check_retx_counters();
  check_pcap(0);
  pass_test();
endtask
