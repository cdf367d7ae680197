// ==========================================================================
// probe_wait_late_data.svh : probes at a port whose data frames are late
// ==========================================================================

// Seven streams of 1 KB packets, three on port 0 and four on port 1, and no
// receiver reports, so every stream owes a probe whenever its data grants
// pause. The MAC of port 1 takes a beat on 40% of cycles, well below the
// 24 bytes per cycle of its streams, so its data frames leave thousands of
// cycles after their deadlines. Stream 7 alone on path 3 sends in bursts
// and pauses for many probe intervals in between, so its probes must leave
// at the next frame end past the late data frames of streams 4 to 6.
task automatic test_probe_wait_late_data();
  int streams[$] = '{0, 1, 2, 4, 5, 6, 7};
  int busy   [$] = '{0, 1, 2, 4, 5, 6};
  bit done;

  start_test("probe_wait_late_data");
  u_mem.read_latency             = 26;
  g_sink[1].u_sink.ready_mode    = ReadyRandom;
  g_sink[1].u_sink.ready_percent = 40;

  reg_write(RegTickDiv, 64);
  reg_write(RegProbeInterval, 6);
  foreach (streams[i]) begin
    int s;
    int path;
    s    = streams[i];
    path = s < 2 ? 0 : (s < 4 ? 1 : (s < 7 ? 2 : 3));
    order_rate[s] = 32'h0600_0000;
    setup_departing_stream(s, path, path / 2, 1'b0, 1'b0, 60 + s, 64'h00_5300_0000 + (64'(s) << 24),
                           16, order_rate[s], 10, 1'b1);
  end
  start_checker();

  // The probe is ready within 64 cycles plus the read latency of its
  // issue, as a retransmission is from its report. One late frame may go
  // ahead of it, the one whose start was decided as it became ready.
  order_start(1'b1, 64 + 26, 1);

  for (int round = 0; round < 160; round++) begin
    foreach (busy[j]) begin
      while (int'(model.allocated_packets(busy[j])) - stream_frames[busy[j]] >= 8) @(posedge clk);
      send(busy[j], 1024);
    end
    if ((round / 40) % 2 == 0) send(7, 1024);
  end

  wait_written();
  done = 1'b0;
  for (int c = 0; c < 400_000 && !done; c++) begin
    @(negedge clk);
    done = 1'b1;
    foreach (streams[i])
      if (stream_frames[streams[i]] != int'(model.expected_frames(streams[i]))) done = 1'b0;
  end
  if (!done) tb_fail("data frames not all sent in 400,000 cycles");

  // Probes are turned off before the last frames are checked, so the
  // counters read after hold every probe
  reg_write(RegProbeInterval, 0);
  repeat (1000) @(posedge clk);
  threads_running = 1'b0;
  @(negedge clk);
  drain_monitors();
  check_new_frames(0);
  check_new_frames(1);
  order_stop();
  if (order_probes[7].size() == 0) tb_fail("stimulus: no probe of stream 7 left");
  check_counters();
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
