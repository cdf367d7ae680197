// ==========================================================================
// depart_basic.svh : one paced stream, frames checked byte for byte
// ==========================================================================

task automatic test_depart_basic();
  int          lengths [$] = '{1, 64, 65, 1024, 1500, 3000, 8292, 777};
  int unsigned aborted [$];
  int unsigned packets;

  if (no_departures) begin
    not_run("needs the pacing scheduler and framer in jsn_top");
    return;
  end
  start_test("depart_basic");
  u_mem.aw_ready_percent         = 80;
  u_mem.w_ready_percent          = 80;
  u_mem.ar_ready_percent         = 80;
  u_mem.write_latency            = 10;
  u_mem.read_latency             = 8;
  u_src.gap_percent              = 10;
  g_sink[0].u_sink.ready_mode    = ReadyRandom;
  g_sink[0].u_sink.ready_percent = 70;

  // 8 bytes per cycle on path 0, IPv4 without a tag
  setup_departing_stream(0, 0, 0, 1'b0, 1'b0, 3, 64'h00_0D00_0040, 16, 32'h0800_0000);

  foreach (lengths[i]) send(0, lengths[i]);
  wait_written();
  packets = model.allocated_packets(0);
  wait_frames(0, packets);
  repeat (200) @(posedge clk);

  check_frames(0, 0, 0, aborted);
  if (aborted.size() != 0) tb_fail($sformatf("%0d frames aborted", aborted.size()));
  if (frames_on(0) != packets) tb_fail("extra frames on port 0");
  if (frames_on(1) != 0) tb_fail("frames on port 1");
  check_counters();
  check_stream_pointers(0);
  check_pcap(0);
  pass_test();
endtask
