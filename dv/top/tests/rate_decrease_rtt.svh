// ==========================================================================
// rate_decrease_rtt.svh : rising RTT lowers RATE_NOW through SRTT
// ==========================================================================

task automatic test_rate_decrease_rtt();
  int          streams[$] = '{0};
  int          paths  [$] = '{0};
  int unsigned rtts   [$] = '{4000, 8000, 16000, 24000, 32000, 32000, 8000, 4000, 4000, 4000, 4000, 4000};
  int unsigned lowest;

  start_test("rate_decrease_rtt");
  u_mem.read_latency = 26;

  // Path 0 at 4 bytes per cycle under a 16 byte stream. n = 3, g = 2,
  // RTT_LIMIT 12 us, loss never above the limit, STEP 0.5, floor 1.
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 31, 64'h00_4100_0000, 8, 32'h1000_0000);
  reg_write(path_reg(0, PathRate), 32'h0400_0000);
  reg_write(path_reg(0, PathDepth), 16384);
  rate_sync_paths();
  rate_law(0, 32'h0100_0000, 32'h0800_0000, 32'h0000_FFFF, 12000, 32'h0080_0000, 32'h0000_0203);
  rate_start();

  rate_traffic_stream   = 0;
  rate_traffic_packets  = 160;
  rate_traffic_shortest = 256;
  rate_traffic_longest  = 512;
  rate_traffic_backlog  = 16;
  fork
    rate_send_random();
  join_none
  wait_frames(0, 8);

  lowest = rate_paths[0].rate_now;
  foreach (rtts[i]) begin
    rate_wait_since(0, rate_paths[0].srtt + 3000);
    rate_report(0, 0, 32'hFFFF, rtts[i], $sformatf("RTT %0d ns", rtts[i]));
    if (rate_paths[0].rate_now < lowest) lowest = rate_paths[0].rate_now;
  end
  if (rate_decreases == 0 || rate_paths[0].rate_now <= lowest)
    tb_fail($sformatf("stimulus: %0d decreases, model rate 0x%08h, lowest 0x%08h", rate_decreases,
                      rate_paths[0].rate_now, lowest));
  rate_check_decreases("after the RTT reports");

  rate_finish(streams, paths);
endtask
