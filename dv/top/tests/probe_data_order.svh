// ==========================================================================
// probe_data_order.svh : probes against granted data frames, with loss
// ==========================================================================

// Stream 0 sends 256-byte packets at random gaps of one to three probe
// intervals, so its probes fall due between its data grants. Stream 1
// shares port 0 with 8 KB packets, and both lose frames at random, so
// retransmissions wait at the port while a probe is due. The MAC holds
// tready low on 30% of cycles, so granted data frames wait behind the
// long frames.
task automatic test_probe_data_order();
  int streams[$] = '{0, 1};

  start_test("probe_data_order");
  u_mem.read_latency                  = 26;
  g_sink[0].u_sink.ready_mode         = ReadyRandom;
  g_sink[0].u_sink.ready_percent      = 70;
  g_sink[0].u_sink.drop_mode          = DropRandom;
  g_sink[0].u_sink.drop_per_mille     = 40;

  reg_write(RegTickDiv, 64);
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 50, 64'h00_5100_0000, 4, 32'h0400_0000, 8);
  setup_retx_stream(1, 1, 0, 1'b0, 1'b0, 51, 64'h00_5200_0000, 128, 32'h0C00_0000, 8);
  start_retx(4);
  receiver.report_every = 2;
  receiver.report_timer = 600;
  report_delay          = 60;
  order_start();

  for (int i = 0; i < 240; i++) begin
    send(0, 256);
    if (i % 2 == 0) send(1, 8192);
    repeat (256 + $urandom % 512) @(posedge clk);
  end

  wait_written();
  wait_settled(streams, 300_000);
  finish_retx(streams);
  order_stop();
  if (order_probe_count == 0) tb_fail("stimulus: no probe left");
  check_retx_counters();
  foreach (streams[i]) check_next_seq(streams[i]);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
