// ==========================================================================
// dr_unrecoverable_then_losses.svh : losses beyond a closed packet's window
// ==========================================================================

task automatic test_dr_unrecoverable_then_losses();
  int          streams[$] = '{2};
  int unsigned q = 10;

  start_test("dr_unrecoverable_then_losses");
  u_mem.read_latency = 26;

  // Seq 10 and every retransmission of it are lost, so it leaves the
  // 64-slot ring and is closed. The losses from q + 1 + 1,024 on must
  // still be reported and recovered.
  setup_retx_stream(2, 1, 0, 1'b0, 1'b0, 27, 64'h00_3800_0000, 4, 32'h1800_0000, 6);
  g_sink[0].u_sink.drop_data_seqs = '{q, q + 1025, q + 1030, q + 1031, q + 1100};
  for (int i = 0; i < 40; i++) g_sink[0].u_sink.drop_retx_seqs.push_back(q);
  start_retx();
  receiver.report_every = 16;

  send_packets(streams, 1150, 256);
  wait_written();
  wait_settled(streams, 200_000);
  finish_retx(streams);
  if (unrecoverable[2].size() != 1 || !unrecoverable[2].exists(q))
    tb_fail($sformatf("%0d unrecoverable events, expected one for seq %0d",
                      unrecoverable[2].size(), q));
  foreach (g_sink[0].u_sink.drop_data_seqs[i]) begin
    int unsigned seq;
    seq = g_sink[0].u_sink.drop_data_seqs[i];
    if (seq != q && !delivered[2].exists(seq)) tb_fail($sformatf("seq %0d not recovered", seq));
  end
  check_retx_counters();
  check_next_seq(2);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
