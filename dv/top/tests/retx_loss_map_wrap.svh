// ==========================================================================
// retx_loss_map_wrap.svh : losses and loss maps across the 32-bit wrap
// ==========================================================================

task automatic test_retx_loss_map_wrap();
  int streams[$] = '{2};
  int straddling;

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
  wait_written();
  wait_settled(streams);
  finish_retx(streams);

  // a map with loss bits on both sides of the wrap, and retransmissions
  // of 0xFFFFFFFF and 0
  straddling = 0;
  foreach (report_log[r]) begin
    bit low_side;
    bit high_side;
    if (!report_log[r].sent || report_log[r].report.stream != 2) continue;
    low_side = 1'b0;
    high_side  = 1'b0;
    for (int i = 0; i < LossMapBits; i++) begin
      if (!report_log[r].report.map[i]) continue;
      if (report_log[r].report.base + 32'(i) >= report_log[r].report.base) low_side = 1'b1;
      else high_side = 1'b1;
    end
    if (low_side && high_side) straddling++;
  end
  $display("NOTE %s: %0d reports with loss bits on both sides of the wrap", current_test,
           straddling);
  if (straddling == 0) tb_fail("no report had loss bits on both sides of the wrap");
  if (!was_resent(2, 32'hFFFF_FFFF) || !was_resent(2, 32'h0))
    tb_fail("seq 0xFFFFFFFF or 0 was not retransmitted");
  check_retx_counters();
  check_next_seq(2);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
