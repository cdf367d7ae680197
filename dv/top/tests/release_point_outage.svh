// ==========================================================================
// release_point_outage.svh : receiver outage beyond 65,536 packets
// ==========================================================================

task automatic test_release_point_outage();
  int          streams[$] = '{5};
  int unsigned ack_before;
  int unsigned first_events;

  start_test("release_point_outage");
  u_mem.read_latency = 2;

  // 64-byte packets in a 16-slot ring. After 100 packets every frame of
  // the stream is lost for 66,000 packets, and reports stop with them.
  setup_retx_stream(5, 3, 1, 1'b0, 1'b0, 35, 64'h00_4000_0000, 1, 32'h1C00_0000, 4);
  start_retx(1024);
  receiver.report_every = 32;
  send_packets(streams, 100, 64);
  wait_written();
  wait_settled(streams);
  ack_before = receiver.streams[5].ack;

  g_sink[1].u_sink.outage_stream = 5;
  for (int t = 0; t < 66_000 / 500; t++) send(5, 500 * 64);
  wait_written(64, 2_000_000);
  wait_sent(streams, 2_000_000);
  g_sink[1].u_sink.outage_stream = -1;

  // The first frames after the outage still carry the old release point.
  // The receiver must report from its own ACK point, so the first
  // unrecoverable events start there and none is skipped.
  send_packets(streams, 200, 64);
  wait_written();
  first_events = 0;
  for (int c = 0; c < 200_000 && first_events < 256; c++) begin
    @(posedge clk);
    first_events = unrecoverable[5].size();
  end
  threads_running = 1'b0;
  for (int unsigned n = 0; n < first_events; n++)
    if (!unrecoverable[5].exists(ack_before + n))
      tb_fail($sformatf("seq %0d after the old ACK point %0d has no unrecoverable event",
                        ack_before + n, ack_before));
  if (first_events < 256)
    tb_fail($sformatf("%0d unrecoverable events after the outage, expected at least 256",
                      first_events));
  if (receiver.errors.size() != 0) tb_fail(receiver.errors[0]);
  $display("NOTE %s: ACK point %0d before the outage, %0d packets sent", current_test, ack_before,
           model.streams[5].next_seq);
  repeat (400) @(posedge clk);
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
