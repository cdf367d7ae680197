// ==========================================================================
// retx_tail_loss.svh : the last packet of a stream is lost
// ==========================================================================

task automatic test_retx_tail_loss();
  int streams[$] = '{7};

  start_test("retx_tail_loss");
  u_mem.read_latency = 26;

  // 1,000 packets, the last one lost. Only a probe tells the receiver
  // that seq 999 exists.
  setup_retx_stream(7, 3, 1, 1'b0, 1'b0, 19, 64'h00_2900_0000, 4, 32'h1000_0000, 10);
  g_sink[1].u_sink.drop_data_seqs = '{999};
  start_retx(16);
  receiver.report_every = 32;

  send_packets(streams, 1000, 256);
  wait_written();
  wait_settled(streams);
  finish_retx(streams);
  if (!delivered[7].exists(999)) tb_fail("seq 999 not delivered");
  if (model.counts[CountProbes] == 0) tb_fail("no probe sent");
  check_retx_counters();
  check_next_seq(7);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
