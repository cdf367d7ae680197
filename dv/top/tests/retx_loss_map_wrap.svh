// ==========================================================================
// retx_loss_map_wrap.svh : losses and loss maps across the 32-bit wrap
// ==========================================================================

task automatic test_retx_loss_map_wrap();
  int streams[$] = '{2};

  start_test("retx_loss_map_wrap");
  u_mem.read_latency = 26;

  // 256-byte segments from 0xFFFFFF00. Single losses on both sides of the
  // wrap and a run of 40 across it, so that maps start before and end after.
  setup_retx_stream(2, 1, 0, 1'b0, 1'b0, 12, 64'h00_2200_0000, 4, 32'h1000_0000, 9, 1'b0,
                    32'hFFFF_FF00, 1'b1);
  g_sink[0].u_sink.drop_stream = 2;
  g_sink[0].u_sink.drop_data_seqs = '{32'hFFFF_FF10, 32'hFFFF_FF80, 32'hFFFF_FFFF, 32'h0, 32'h5,
                                      32'h90};
  for (int unsigned n = 32'hFFFF_FFEC; n != 32'h14; n++)
    g_sink[0].u_sink.drop_data_seqs.push_back(n);
  start_retx();
  receiver.report_every = 64;
  report_delay          = 600;

  send_packets(streams, 400, 256);
  end_retx_test(streams);
endtask
