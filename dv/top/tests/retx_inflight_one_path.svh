// ==========================================================================
// retx_inflight_one_path.svh : repeated loss bits while a resend is in flight
// ==========================================================================

task automatic test_retx_inflight_one_path();
  int streams[$] = '{1};

  start_test("retx_inflight_one_path");
  u_mem.read_latency               = 26;
  g_sink[0].u_sink.ready_mode      = ReadyStalls;
  g_sink[0].u_sink.ready_percent   = 95;
  g_sink[0].u_sink.stall_per_mille = 20;
  g_sink[0].u_sink.stall_max       = 300;

  // A report after every frame, 20 cycles after it, so the same loss bit
  // arrives again while its retransmission waits behind a stalled port and
  // before it could have reached the receiver.
  setup_retx_stream(1, 0, 0, 1'b0, 1'b0, 13, 64'h00_2300_0000, 8, 32'h0800_0000);
  g_sink[0].u_sink.drop_data_seqs = '{3, 10, 11, 12, 40, 41, 77, 150, 151, 152, 153};
  start_retx();
  receiver.report_every = 1;
  receiver.report_timer = 100;
  report_delay          = 20;

  send_packets(streams, 200, 512);
  end_retx_test(streams);
endtask
