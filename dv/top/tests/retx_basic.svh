// ==========================================================================
// retx_basic.svh : 2% loss on both ports, receiver reports
// ==========================================================================

task automatic test_retx_basic();
  int streams[$] = '{0, 5};

  start_test("retx_basic");
  u_mem.aw_ready_percent                  = 90;
  u_mem.w_ready_percent                   = 90;
  u_mem.write_latency                     = 10;
  u_mem.read_latency                      = 26;
  u_mem.reorder                           = 1'b1;
  u_src.gap_percent                       = 5;
  g_sink[0].u_sink.ready_mode             = ReadyRandom;
  g_sink[0].u_sink.ready_percent          = 90;
  g_sink[0].u_sink.drop_mode              = DropRandom;
  g_sink[0].u_sink.drop_per_mille         = 20;
  g_sink[1].u_sink.drop_mode              = DropRandom;
  g_sink[1].u_sink.drop_per_mille         = 20;
  g_report[0].u_report.drop_per_mille     = 20;
  g_report[1].u_report.drop_per_mille     = 20;
  g_report[1].u_report.gap_percent        = 20;

  // 1 KB segments, IPv4 on port 0 and IPv6 with 802.1Q on port 1
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 10, 64'h00_2000_0000, 16, 32'h0800_0000);
  setup_retx_stream(5, 3, 1, 1'b1, 1'b1, 11, 64'h00_2100_0000, 16, 32'h0800_0000);
  start_retx();
  receiver.alternate_ports = 1'b1;

  send_packets(streams, 300, 1024);
  end_retx_test(streams);
endtask
