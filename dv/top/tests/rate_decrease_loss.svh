// ==========================================================================
// rate_decrease_loss.svh : loss above LOSS_LIMIT lowers RATE_NOW
// ==========================================================================

task automatic test_rate_decrease_loss();
  int streams[$] = '{0};
  int paths  [$] = '{0};

  start_test("rate_decrease_loss");
  u_mem.read_latency = 26;

  // Stream 0 asks for 16 bytes per cycle and path 0 gives 4, so the path
  // bucket paces it. n = 2, g = 3, STEP 0.25, floor 0.5, ceiling 8.
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 30, 64'h00_4000_0000, 8, 32'h1000_0000);
  reg_write(path_reg(0, PathRate), 32'h0400_0000);
  reg_write(path_reg(0, PathDepth), 16384);
  rate_sync_paths();
  rate_law(0, 32'h0080_0000, 32'h0800_0000, 32'h0000_0800, 0, 32'h0040_0000, 32'h0000_0302);
  rate_start();

  rate_traffic_stream   = 0;
  rate_traffic_packets  = 160;
  rate_traffic_shortest = 512;
  rate_traffic_longest  = 512;
  rate_traffic_backlog  = 16;
  fork
    rate_send_random();
  join_none
  wait_frames(0, 8);

  // four reports above the limit, each after the hold-off
  for (int i = 0; i < 4; i++) begin
    rate_wait_since(0, rate_paths[0].srtt + 3000);
    rate_report(0, 0, 32'h2000, 5000, $sformatf("loss report %0d", i));
  end
  if (rate_paths[0].rate_now != 32'h0144_0000)
    tb_fail($sformatf("stimulus: model rate 0x%08h after four decreases", rate_paths[0].rate_now));
  rate_check_decreases("after the loss reports");

  // loss at the limit is no loss, then recovery by STEP
  rate_wait_since(0, rate_paths[0].srtt + 3000);
  rate_report(0, 0, 32'h0800, 5000, "loss at the limit");
  for (int i = 0; i < 4; i++) begin
    rate_wait_since(0, rate_paths[0].srtt + 3000);
    rate_report(0, 0, 0, 5000, $sformatf("loss-free report %0d", i));
  end
  if (rate_paths[0].rate_now != 32'h0284_0000)
    tb_fail($sformatf("stimulus: model rate 0x%08h after five increases", rate_paths[0].rate_now));
  rate_check_decreases("after the recovery");

  rate_finish(streams, paths);
endtask
