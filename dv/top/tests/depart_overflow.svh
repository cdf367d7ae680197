// ==========================================================================
// depart_overflow.svh : full rings with departures slower than ingest
// ==========================================================================

task automatic test_depart_overflow();
  string error;

  start_test("depart_overflow");
  u_mem.aw_ready_percent         = 85;
  u_mem.w_ready_percent          = 90;
  u_mem.ar_ready_percent         = 85;
  u_mem.write_latency            = 12;
  u_mem.read_latency             = 20;
  u_src.gap_percent              = 10;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 90;
  g_sink[1].u_sink.ready_mode    = ReadyRandom;
  g_sink[1].u_sink.ready_percent = 90;

  // Four-slot rings of 256-byte packets sent at one byte per cycle, about
  // 330 cycles a frame. Stream 2 drops the oldest, stream 3 backpressures.
  setup_departing_stream(2, 0, 0, 1'b0, 1'b0, 60, 64'h00_4100_0000, 4, 32'h0100_0000, 2);
  setup_departing_stream(3, 1, 1, 1'b1, 1'b0, 61, 64'h00_4200_0000, 4, 32'h0100_0000, 2, 1'b1);

  // Thirty packets arrive in a few hundred cycles, so most are dropped
  for (int t = 0; t < 15; t++) send(2, 512);

  // The source stalls on the backpressured ring and follows its departures
  for (int t = 0; t < 12; t++) send(3, 256 + 64 * (t % 3));
  send(2, 256);
  wait_written();
  wait_sent('{3});
  wait_quiet(0, 3000);
  repeat (200) @(posedge clk);

  check_new_frames(0, 1'b1);
  check_new_frames(1);
  for (int s = 2; s <= 3; s++) begin
    error = model.resolve_releases(s);
    if (error != "") tb_fail(error);
    error = model.check_accounted(s);
    if (error != "") tb_fail(error);
  end
  if (model.counts[CountDropOldest] == 0) tb_fail("no packet of stream 2 was dropped");
  if (model.counts[CountEarlyReclaim] < 9) tb_fail("the backpressured ring did not turn over");
  if (stream_frames[3] != model.expected_frames(3))
    tb_fail($sformatf("stream 3 sent %0d frames of %0d", stream_frames[3], model.expected_frames(3)
            ));
  $display("NOTE %s: stream 2 sent %0d frames and dropped %0d, %0d early reclaims", current_test,
           stream_frames[2], model.counts[CountDropOldest], model.counts[CountEarlyReclaim]);
  check_counters();
  check_stream_pointers(2);
  check_stream_pointers(3);
  check_events();
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
