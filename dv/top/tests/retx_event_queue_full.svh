// ==========================================================================
// retx_event_queue_full.svh : more unrecoverable packets than queue entries
// ==========================================================================

task automatic test_retx_event_queue_full();
  int          streams[$] = '{0};
  int unsigned data;

  start_test("retx_event_queue_full");
  u_mem.read_latency = 26;

  // 100 consecutive losses that have left a four-slot ring when reported,
  // and software reading four events every 3,000 cycles
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 18, 64'h00_2800_0000, 4, 32'h1000_0000, 2, 1'b1);
  for (int unsigned n = 20; n < 120; n++) g_sink[0].u_sink.drop_data_seqs.push_back(n);
  start_retx();
  receiver.report_every = 64;
  report_delay          = 3000;
  event_gap             = 3000;
  event_batch           = 4;

  send_packets(streams, 200, 256);
  wait_written();
  wait_settled(streams, 300_000);
  finish_retx(streams);
  if (unrecoverable[0].size() != 100)
    tb_fail($sformatf("%0d unrecoverable events, expected 100", unrecoverable[0].size()));
  reg_read(RegEventStatus, data);
  if ((data & EventOverflowBit) != 0) tb_fail("event overflow bit set");
  check_retx_counters();
  check_next_seq(0);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
