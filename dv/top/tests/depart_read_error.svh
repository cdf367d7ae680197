// ==========================================================================
// depart_read_error.svh : DRAM read errors abort their frames
// ==========================================================================

task automatic test_depart_read_error();
  int unsigned aborted [$];
  int unsigned packets;
  tlm_stream   st;

  if (no_departures) begin
    not_run("needs the pacing scheduler and framer in jsn_top");
    return;
  end
  start_test("depart_read_error");
  u_mem.aw_ready_percent         = 80;
  u_mem.ar_ready_percent         = 80;
  u_mem.write_latency            = 10;
  u_mem.read_latency             = 12;
  u_src.gap_percent              = 10;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 75;

  setup_departing_stream(0, 1, 0, 1'b0, 1'b1, 9, 64'h00_0E00_0000, 16, 32'h0800_0000);
  st = model.streams[0];

  // descriptor burst of packet 2, last payload burst of packet 5
  u_mem.read_error_addr.push_back(st.slot_address(2));
  u_mem.read_error_addr.push_back(st.slot_address(5) + 64 + 960);

  for (int t = 0; t < 8; t++) send(0, 1024);
  wait_written();
  packets = model.allocated_packets(0);
  wait_frames(0, packets);
  repeat (200) @(posedge clk);

  check_frames(0, 0, 1, aborted);
  if (aborted.size() != 2 || aborted[0] != 2 || aborted[1] != 5)
    tb_fail($sformatf("aborted frames %p, expected sequence numbers 2 and 5", aborted));
  model.counts[CountReadError] = 2;
  check_counters();
  check_stream_pointers(0);
  check_pcap(0);
  pass_test();
endtask
