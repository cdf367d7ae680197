// ==========================================================================
// retx_8k_read90.svh : 8 KB frames and resends with read data on 90%
// ==========================================================================

task automatic test_retx_8k_read90();
  int streams[$] = '{0, 1, 2, 3};

  start_test("retx_8k_read90");
  u_mem.read_latency    = 26;
  u_mem.reorder         = 1'b1;
  u_mem.r_valid_percent = 90;

  // Two 8 KB streams per port at 10 bytes per cycle each, 2% loss
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 20, 64'h00_3000_0000, 128, 32'h0A00_0000, 4);
  setup_retx_stream(1, 1, 0, 1'b0, 1'b0, 21, 64'h00_3100_0000, 128, 32'h0A00_0000, 4);
  setup_retx_stream(2, 2, 1, 1'b1, 1'b0, 22, 64'h00_3200_0000, 128, 32'h0A00_0000, 4);
  setup_retx_stream(3, 3, 1, 1'b0, 1'b1, 23, 64'h00_3300_0000, 128, 32'h0A00_0000, 4);
  g_sink[0].u_sink.drop_mode      = DropRandom;
  g_sink[0].u_sink.drop_per_mille = 20;
  g_sink[1].u_sink.drop_mode      = DropRandom;
  g_sink[1].u_sink.drop_per_mille = 20;
  start_retx();
  receiver.report_every = 4;

  send_packets(streams, 40, 8192);
  end_retx_test(streams, 1'b0, 200_000);
endtask
