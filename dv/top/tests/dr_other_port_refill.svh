// ==========================================================================
// dr_other_port_refill.svh : a resend read while the other port refills
// ==========================================================================

task automatic test_dr_other_port_refill();
  int streams[$] = '{0, 2, 3};

  start_test("dr_other_port_refill");
  u_mem.read_latency = 26;

  // Port 1 carries two 8 KB streams near its line rate, so its buffer is
  // refilled all the time. Losses of the small stream on idle port 0 are
  // reported at once.
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 32, 64'h00_3D00_0000, 4, 32'h0100_0000);
  setup_retx_stream(2, 2, 1, 1'b0, 1'b0, 33, 64'h00_3E00_0000, 128, 32'h0E00_0000, 4);
  setup_retx_stream(3, 3, 1, 1'b0, 1'b0, 34, 64'h00_3F00_0000, 128, 32'h0E00_0000, 4);
  g_sink[0].u_sink.drop_data_seqs = '{5, 12, 19, 26, 33, 40, 47, 54};
  start_retx();
  receiver.report_every = 1;
  report_delay          = 2;

  for (int i = 0; i < 60; i++) begin
    send(0, 256);
    send(2, 8192);
    send(3, 8192);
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
