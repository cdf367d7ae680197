// ==========================================================================
// report_reject.svh : every rejection rule sends the frame to software
// ==========================================================================

task automatic test_report_reject();
  byte_queue_t base_v4;
  byte_queue_t base_v6;
  byte_queue_t bytes;
  report_t     report;
  int          streams[$] = '{0};

  start_test("report_reject");
  u_mem.read_latency = 26;
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 26, 64'h00_3600_0000, 4, 32'h0800_0000);
  setup_stream(3, 4, 64'h00_3700_0000, 4, 5, make_mode(1'b0, 1'b0, 26, 0), 'h33, 1'b0);
  send_packets(streams, 40, 256);
  wait_written();
  wait_sent(streams);
  repeat (300) @(posedge clk);
  check_new_frames(0);

  // The report would acknowledge 20 packets and mark five lost. None of
  // its variants below may be taken.
  report               = '{default: 0};
  report.session       = model.streams[0].session;
  report.stream        = 0;
  report.path          = 0;
  report.ack           = 20;
  report.base          = 20;
  report.map[4:0]      = 5'h1F;
  report_frame(1'b0, 1'b0, model.report_port, report, base_v4);
  report_frame(1'b1, 1'b1, model.report_port, report, base_v6);

  // tuser on the last beat
  swq_send(0, base_v4, 1'b1);
  // EtherType neither IPv4 nor IPv6
  bytes = base_v4;
  bytes[12] = 8'h88;
  bytes[13] = 8'hB5;
  swq_send(1, bytes, 1'b0);
  // IPv4 version, IHL, MF, fragment offset, protocol, header checksum
  reject_v4(base_v4, 14, 8'h55, 1'b1);
  reject_v4(base_v4, 14, 8'h46, 1'b1);
  reject_v4(base_v4, 20, 8'h60, 1'b1);
  reject_v4(base_v4, 21, 8'h01, 1'b1);
  reject_v4(base_v4, 23, 8'd6, 1'b1);
  reject_v4(base_v4, 25, base_v4[25] ^ 8'h01, 1'b0);
  // IPv4 total length and UDP length that do not match the frame
  reject_v4(base_v4, 17, base_v4[17] + 8'd1, 1'b1);
  bytes = base_v4;
  put16(bytes, 38, 73);
  bytes.push_back(8'h00);
  put16(bytes, 16, 93);
  set_checksums(bytes, 14, 1'b0);
  swq_send(0, bytes, 1'b0);
  // a byte beyond the report
  bytes = base_v6;
  bytes.push_back(8'h00);
  swq_send(1, bytes, 1'b0);
  // IPv6 version and next header
  reject_v6(base_v6, 18, 8'h70);
  reject_v6(base_v6, 24, 8'd6);
  // UDP destination port and checksum
  reject_v4(base_v4, 37, base_v4[37] ^ 8'h01, 1'b1);
  bytes = base_v6;
  bytes[65] = bytes[65] ^ 8'h01;
  swq_send(1, bytes, 1'b0);
  // a zero UDP checksum is no checksum only over IPv4
  bytes = base_v6;
  bytes[64] = 8'h00;
  bytes[65] = 8'h00;
  swq_send(1, bytes, 1'b0);
  // type byte, stream beyond the configuration, disabled stream, session
  reject_field(report, 0, 8'h31);
  reject_field(report, 2, 8'(NumStreams));
  reject_field(report, 2, 8'd3);
  reject_field(report, 1, 8'(report.session + 1));

  repeat (400) @(posedge clk);
  for (int p = 0; p < NumPorts; p++) begin
    while (model.swq[p].size() != 0) swq_read_pop(p);
  end

  // Nothing was acknowledged or resent. The next frames carry release
  // point 0, which the frame checker compares exactly.
  send_packets(streams, 4, 256);
  wait_written();
  wait_sent(streams);
  repeat (2000) @(posedge clk);
  check_new_frames(0);
  if (g_sink[0].u_sink.frame_count - g_sink[0].u_sink.reset_aborts != 44)
    tb_fail("frames other than the 44 data frames were sent");

  // the same report unchanged, with a zero UDP checksum over IPv4, is taken
  report.map = '0;
  report_frame(1'b0, 1'b0, model.report_port, report, bytes, 1'b0);
  void'(g_report[0].u_report.queue_frame(bytes, 1'b0, 1'b1));
  model.counts[CountReportsAccepted0]++;
  repeat (400) @(posedge clk);
  check_counters();
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
