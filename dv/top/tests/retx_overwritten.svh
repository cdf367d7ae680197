// ==========================================================================
// retx_overwritten.svh : loss reported after its slot was reused
// ==========================================================================

task automatic test_retx_overwritten();
  int          streams[$] = '{3};
  int unsigned lost = 30;
  bit          passed;

  start_test("retx_overwritten");
  u_mem.read_latency = 26;

  // Four slots under backpressure and reports 4,000 cycles late, so the
  // slot of the lost packet is reused long before its loss is reported
  setup_retx_stream(3, 1, 0, 1'b0, 1'b0, 16, 64'h00_2600_0000, 4, 32'h1000_0000, 2, 1'b1);
  g_sink[0].u_sink.drop_data_seqs = '{lost};
  start_retx();
  receiver.report_every = 32;
  report_delay          = 4000;

  send_packets(streams, 120, 256);
  wait_written();
  wait_settled(streams);
  finish_retx(streams);
  if (unrecoverable[3].size() != 1 || !unrecoverable[3].exists(lost))
    tb_fail($sformatf("%0d unrecoverable events, expected one for seq %0d",
                      unrecoverable[3].size(), lost));
  passed = 1'b0;
  foreach (receiver.streams[3].released_seq[i])
    if (receiver.streams[3].released_seq[i] == lost) passed = 1'b1;
  if (!passed) tb_fail($sformatf("no release point passed seq %0d", lost));
  if (was_resent(3, lost)) tb_fail($sformatf("seq %0d was resent after its slot was reused", lost));
  check_retx_counters();
  check_next_seq(3);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
