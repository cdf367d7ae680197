// ==========================================================================
// dr_ack_reorder_two_paths.svh : a late ACK point on the second path
// ==========================================================================

task automatic test_dr_ack_reorder_two_paths();
  int          streams[$] = '{0};
  report_t     late;
  int unsigned ack;
  int unsigned retx_before;

  start_test("dr_ack_reorder_two_paths");
  u_mem.read_latency = 26;

  // 1,000 packets acknowledged on path 0, then a report on path 1 with the
  // ACK point 300 back and loss bits for delivered packets, and one with
  // an ACK point beyond the next sequence number
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 28, 64'h00_3900_0000, 4, 32'h1800_0000, 10);
  start_retx();
  receiver.report_every = 32;
  send_packets(streams, 1000, 256);
  wait_written();
  wait_settled(streams);
  reports_automatic = 1'b0;
  ack               = receiver.streams[0].ack;
  retx_before            = retx_frames[0].size();

  late         = '{default: 0};
  late.session = model.streams[0].session;
  late.stream  = 0;
  late.path    = 1;
  late.ack     = ack - 300;
  late.base    = ack - 300;
  late.map     = '1;
  late.echo    = receiver.paths[0].echo;
  void'(queue_report(1, late, 0, cycle));
  late.ack = ack + 50;
  late.map = '0;
  void'(queue_report(0, late, 2, cycle + 100));
  model.counts[CountAckRejected]++;
  repeat (3000) @(posedge clk);
  if (retx_frames[0].size() != retx_before)
    tb_fail($sformatf("%0d retransmissions after the late report", retx_frames[0].size() - retx_before));
  finish_retx(streams);
  check_retx_counters();
  check_next_seq(0);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
