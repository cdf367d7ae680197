// ==========================================================================
// rate_floor_ceiling.svh : clamps, a ceiling below the floor, saturation
// ==========================================================================

task automatic test_rate_floor_ceiling();
  int streams[$] = '{0};
  int paths  [$] = '{0};

  start_test("rate_floor_ceiling");
  u_mem.read_latency = 26;

  // n = 1, g = 0, floor 2, ceiling 6, STEP 1.5, from 4 bytes per cycle
  setup_retx_stream(0, 0, 0, 1'b0, 1'b0, 32, 64'h00_4200_0000, 8, 32'h1000_0000);
  reg_write(path_reg(0, PathRate), 32'h0400_0000);
  reg_write(path_reg(0, PathDepth), 16384);
  rate_sync_paths();
  rate_law(0, 32'h0200_0000, 32'h0600_0000, 32'h0000_1000, 0, 32'h0180_0000, 32'h0000_0001);
  rate_start();

  rate_traffic_stream   = 0;
  rate_traffic_packets  = 200;
  rate_traffic_shortest = 512;
  rate_traffic_longest  = 512;
  rate_traffic_backlog  = 16;
  fork
    rate_send_random();
  join_none
  wait_frames(0, 8);

  // down to the floor and up to the ceiling
  rate_report(0, 0, 32'h8000, 3000, "decrease to the floor");
  rate_wait_since(0, rate_paths[0].srtt + 3000);
  rate_report(0, 0, 32'h8000, 3000, "decrease below the floor");
  if (rate_paths[0].rate_now != 32'h0200_0000) tb_fail("stimulus: floor not reached");
  for (int i = 0; i < 4; i++) begin
    rate_wait_since(0, rate_paths[0].srtt + 3000);
    rate_report(0, 0, 0, 3000, $sformatf("increase %0d", i));
  end
  if (rate_paths[0].rate_now != 32'h0600_0000) tb_fail("stimulus: ceiling not reached");

  // A ceiling below the floor wins at the next change, not at the write
  rate_path_write(0, jsn_tlm_rate_pkg::RatePathCeiling, 32'h0180_0000);
  repeat (20) @(posedge clk);
  rate_check_now(0, "ceiling written below RATE_NOW");
  rate_wait_since(0, rate_paths[0].srtt + 3000);
  rate_report(0, 0, 0, 3000, "increase, ceiling below floor");
  rate_wait_since(0, rate_paths[0].srtt + 3000);
  rate_report(0, 0, 32'h8000, 3000, "decrease, ceiling below floor");
  if (rate_paths[0].rate_now != 32'h0180_0000) tb_fail("stimulus: ceiling below floor not taken");

  // RATE sets RATE_NOW unclamped, and the next change starts from it
  rate_path_write(0, PathRate, 32'h0A00_0000);
  u_path_mon.expect_rate(0, cycle, cycle, 32'h0A00_0000);
  repeat (4) @(posedge clk);
  rate_check_now(0, "RATE written above the ceiling");
  rate_path_write(0, jsn_tlm_rate_pkg::RatePathFloor,   32'h0100_0000);
  rate_path_write(0, jsn_tlm_rate_pkg::RatePathCeiling, 32'h0C00_0000);
  rate_wait_since(0, rate_paths[0].srtt + 3000);
  rate_report(0, 0, 0, 3000, "increase from the written rate");
  if (rate_paths[0].rate_now != 32'h0B80_0000) tb_fail("stimulus: increase from RATE not taken");

  // an increase past 255.99 saturates before the clamp
  rate_path_write(0, jsn_tlm_rate_pkg::RatePathCeiling, 32'hFFFF_FFFF);
  rate_path_write(0, jsn_tlm_rate_pkg::RatePathStep,    32'hF000_0000);
  rate_wait_since(0, rate_paths[0].srtt + 3000);
  rate_report(0, 0, 0, 3000, "increase near the top");
  rate_wait_since(0, rate_paths[0].srtt + 3000);
  rate_report(0, 0, 0, 3000, "increase past the top");
  if (rate_paths[0].rate_now != 32'hFFFF_FFFF) tb_fail("stimulus: saturation not reached");
  rate_path_write(0, jsn_tlm_rate_pkg::RatePathStep, 32'h0180_0000);
  rate_path_write(0, PathRate, 32'h0400_0000);
  u_path_mon.expect_rate(0, cycle, cycle, 32'h0400_0000);
  rate_check_decreases("after the clamps");

  rate_finish(streams, paths);
endtask
