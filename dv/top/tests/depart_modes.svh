// ==========================================================================
// depart_modes.svh : IPv4 and IPv6, with and without 802.1Q
// ==========================================================================

task automatic test_depart_modes();
  int lengths[$] = '{1, 2, 63, 64, 65, 127, 255, 257, 1023, 1025, 2049, 8191, 8193, 333};

  start_test("depart_modes");
  u_mem.aw_ready_percent         = 80;
  u_mem.w_ready_percent          = 90;
  u_mem.ar_ready_percent         = 80;
  u_mem.write_latency            = 12;
  u_mem.read_latency             = 16;
  u_src.gap_percent              = 10;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 85;
  g_sink[1].u_sink.ready_mode    = ReadyRandom;
  g_sink[1].u_sink.ready_percent = 85;

  // One mode per stream. Paths 0 and 2 go to port 0, paths 1 and 3 to
  // port 1, and streams 0 and 4 share path 0.
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 40, 64'h00_2100_0000, 4, 32'h0400_0000);
  setup_departing_stream(1, 1, 1, 1'b0, 1'b1, 41, 64'h00_2200_0040, 16, 32'h0400_0000);
  setup_departing_stream(2, 2, 0, 1'b1, 1'b0, 42, 64'h00_2300_0080, 128, 32'h0400_0000);
  setup_departing_stream(3, 3, 1, 1'b1, 1'b1, 43, 64'h00_2400_0000, 1, 32'h0400_0000);
  setup_departing_stream(4, 0, 0, 1'b1, 1'b1, 44, 64'h00_2500_0000, 8, 32'h0300_0000);

  // Lengths are not multiples of the segments, so transfers end in short
  // packets, many of odd length.
  foreach (lengths[i]) begin
    send(i % 5, lengths[i]);
    send((i + 2) % 5, lengths[lengths.size()-1-i] % 3000 + 1);
  end
  wait_written();
  wait_sent('{0, 1, 2, 3, 4});
  repeat (200) @(posedge clk);

  check_new_frames(0);
  check_new_frames(1);
  if (aborted_frames.size() != 0) tb_fail($sformatf("%0d frames aborted", aborted_frames.size()));
  for (int s = 0; s < 5; s++) begin
    if (stream_frames[s] != model.expected_frames(s))
      tb_fail(
          $sformatf(
          "stream %0d sent %0d frames, expected %0d", s, stream_frames[s], model.expected_frames(s)
          ));
    check_stream_pointers(s);
  end
  check_counters();
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
