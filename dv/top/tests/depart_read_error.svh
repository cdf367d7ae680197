// ==========================================================================
// depart_read_error.svh : DRAM read errors abort their frames
// ==========================================================================

task automatic test_depart_read_error();
  tlm_stream first;
  tlm_stream second;

  start_test("depart_read_error");
  u_mem.aw_ready_percent         = 80;
  u_mem.ar_ready_percent         = 80;
  u_mem.write_latency            = 10;
  u_mem.read_latency             = 12;
  u_src.gap_percent              = 10;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 75;
  g_sink[1].u_sink.ready_mode    = ReadyRandom;
  g_sink[1].u_sink.ready_percent = 85;

  // IPv4 with 802.1Q on port 0, IPv6 on port 1
  setup_departing_stream(0, 1, 0, 1'b0, 1'b1, 9, 64'h00_0E00_0000, 16, 32'h0800_0000);
  setup_departing_stream(2, 2, 1, 1'b1, 1'b0, 10, 64'h00_0E40_0000, 32, 32'h0800_0000);
  first  = model.streams[0];
  second = model.streams[2];

  // descriptor burst of packet 2, last payload burst of packet 5 on stream
  // 0, and a middle payload burst of packet 1 on stream 2
  u_mem.read_error_addr.push_back(first.slot_address(2));
  u_mem.read_error_addr.push_back(first.slot_address(5) + 64 + 960);
  u_mem.read_error_addr.push_back(second.slot_address(1) + 64 + 1100);

  for (int t = 0; t < 8; t++) send(0, 1024);
  for (int t = 0; t < 4; t++) send(2, 2048);
  wait_written();
  wait_sent('{0, 2});
  repeat (200) @(posedge clk);

  check_new_frames(0);
  check_new_frames(1);
  if (aborted_frames.size() != 3 || aborted_frames[0].seq != 2 || aborted_frames[1].seq != 5 ||
      aborted_frames[2].stream != 2 || aborted_frames[2].seq != 1)
    tb_fail($sformatf(
            "aborted frames %p, expected stream 0 seq 2 and 5, stream 2 seq 1", aborted_frames));
  model.counts[CountReadError] = 3;
  check_counters();
  check_stream_pointers(0);
  check_stream_pointers(2);
  check_pcap(0);
  check_pcap(1);
  pass_test();
endtask
