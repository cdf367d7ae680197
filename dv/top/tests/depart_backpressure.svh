// ==========================================================================
// depart_backpressure.svh : MAC backpressure on both egress ports
// ==========================================================================

task automatic test_depart_backpressure();
  start_test("depart_backpressure");
  u_mem.aw_ready_percent           = 90;
  u_mem.w_ready_percent            = 90;
  u_mem.ar_ready_percent           = 75;
  u_mem.write_latency              = 10;
  u_mem.read_latency               = 26;
  u_mem.reorder                    = 1'b1;
  u_src.gap_percent                = 5;

  // long stalls of up to 600 cycles on port 0, sparse random TREADY on port 1
  g_sink[0].u_sink.ready_mode      = ReadyStalls;
  g_sink[0].u_sink.ready_percent   = 80;
  g_sink[0].u_sink.stall_per_mille = 4;
  g_sink[0].u_sink.stall_max       = 600;
  g_sink[1].u_sink.ready_mode      = ReadyRandom;
  g_sink[1].u_sink.ready_percent   = 35;

  // Rates above what the sinks take, so the ports run backlogged
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 50, 64'h00_3100_0000, 32, 32'h1000_0000);
  setup_departing_stream(6, 2, 0, 1'b1, 1'b1, 51, 64'h00_3200_0000, 16, 32'h0800_0000);
  setup_departing_stream(7, 1, 1, 1'b0, 1'b1, 52, 64'h00_3300_0000, 64, 32'h1000_0000);

  for (int t = 0; t < 10; t++) begin
    send(0, 1 + int'($urandom % 5000));
    send(6, 1 + int'($urandom % 2000));
    send(7, 1 + int'($urandom % 9000));
  end
  wait_written();
  wait_sent('{0, 6, 7});
  repeat (200) @(posedge clk);

  check_new_frames(0);
  check_new_frames(1);
  if (aborted_frames.size() != 0) tb_fail($sformatf("%0d frames aborted", aborted_frames.size()));
  check_counters();
  check_stream_pointers(0);
  check_stream_pointers(6);
  check_stream_pointers(7);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
